# the extra pass of the tile loop writes the south halo row, which the
# halo loop then writes again in full

[gold]
read_slang -D FORMAL -F gold/rtl/common.f -F gold/rtl/srp/srp.f --top gt_srp_flags
prep -top gt_srp_flags

[gate]
read_slang -D FORMAL -F gate/rtl/common.f -F gate/rtl/srp/srp.f --top gt_srp_flags
prep -top gt_srp_flags

[collect *]
group *

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
