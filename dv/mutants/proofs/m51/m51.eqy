# The extra pass of the slot loop names a slot past the last one, which
# holds no mask bits, so the same registers are written as before.

[gold]
read_slang -D FORMAL -F gold/rtl/common.f -F gold/rtl/rin/rin.f --top gt_rin_slots
prep -top gt_rin_slots

[gate]
read_slang -D FORMAL -F gate/rtl/common.f -F gate/rtl/rin/rin.f --top gt_rin_slots
prep -top gt_rin_slots

# one partition per net rather than per bit
[collect *]
join *

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
