# A neighbour after a tower in tower order is never tower 0, so the test
# against 0 gives the same result as the test against -1 for every tower.

[gold]
read_slang -D FORMAL -F gold/rtl/common.f -F gold/rtl/clu/clu.f --top gt_clu
prep -top gt_clu

[gate]
read_slang -D FORMAL -F gate/rtl/common.f -F gate/rtl/clu/clu.f --top gt_clu
prep -top gt_clu

# one partition per net rather than per bit
[collect *]
join *

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
