# The submodules are the same on both sides, so they are boxed and their
# outputs become shared inputs. The flat netlist crashes the partitioner.

[gold]
read_slang -D FORMAL -F gold/rtl/common.f -F gold/rtl/macros/macros.f -F gold/rtl/evb/evb.f --top gt_evb_core --keep-hierarchy
hierarchy -top gt_evb_core
blackbox =* gt_evb_core %d
prep -top gt_evb_core

[gate]
read_slang -D FORMAL -F gate/rtl/common.f -F gate/rtl/macros/macros.f -F gate/rtl/evb/evb.f --top gt_evb_core --keep-hierarchy
hierarchy -top gt_evb_core
blackbox =* gt_evb_core %d
prep -top gt_evb_core

[collect *]
group *

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
