# The wrapper leaves the renumbered flag unconnected, because only the event
# checker reads it. Bit-level flops let the dead flag bits be removed.

[gold]
read_slang -F gold/rtl/common.f -F gold/rtl/l1b/l1b.f gold/dv/mutants/proofs/m21/gt_l1b_runs_proof.sv --top gt_l1b_runs_proof
prep -flatten -top gt_l1b_runs_proof
techmap
opt_clean -purge

[gate]
read_slang -F gate/rtl/common.f -F gate/rtl/l1b/l1b.f gold/dv/mutants/proofs/m21/gt_l1b_runs_proof.sv --top gt_l1b_runs_proof
prep -flatten -top gt_l1b_runs_proof
techmap
opt_clean -purge

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr

# match at the flops only, for fewer partitions
[match *]
gold-nomatch u_runs.runs_taken
gold-nomatch u_runs.runs_joined
gold-nomatch u_runs.runs_started
gold-nomatch u_runs.runs_next
