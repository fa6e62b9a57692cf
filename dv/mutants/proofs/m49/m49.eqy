# The extra pass of the stage loop writes past the last pipeline stage,
# which holds no flop, so the same registers are written as before.

[gold]
read_slang -D FORMAL -F gold/rtl/common.f -F gold/rtl/rin/rin.f --top gt_rin_zs
prep -top gt_rin_zs

[gate]
read_slang -D FORMAL -F gate/rtl/common.f -F gate/rtl/rin/rin.f --top gt_rin_zs
prep -top gt_rin_zs

# one partition per net rather than per bit
[collect *]
join *

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
