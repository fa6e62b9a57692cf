# Live differs after reset until the first header, so it is not matched.
# It is read only while active is set, and a header sets both.

[gold]
read_slang -D FORMAL -F gold/rtl/common.f -F gold/rtl/rin/rin.f --top gt_rin_parse
prep -top gt_rin_parse

[gate]
read_slang -D FORMAL -F gate/rtl/common.f -F gate/rtl/rin/rin.f --top gt_rin_parse
prep -top gt_rin_parse

[match *]
gold-nomatch live_q
gold-nomatch live_d
gold-nomatch token_d

[collect *]
group *

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
