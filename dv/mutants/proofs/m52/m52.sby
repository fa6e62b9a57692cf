# The mutated builder is written by mutant_copy.py from its row of the
# mutant table onto a copy in the run folder, never onto the product. The
# out-of-range read of the mutant is an unknown value, which setundef makes
# free in every cycle rather than zero.
#
# prove is the proof. bmc looks for a counterexample from reset on the
# outputs alone, and is run only when prove does not pass.

[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 16

[engines]
smtbmc --nomem bitwuzla

[script]
exec -expect-return 0 -- python3 mutant_copy.py mutants.tsv m52 rtl gt_evb_build_m52.sv
prove: read_slang -D FORMAL -F rtl/common.f -F rtl/evb/evb.f gt_evb_build_m52.sv gt_evb_build_m52_fv.sv --top gt_evb_build_m52_fv
bmc: read_slang -D FORMAL -F rtl/common.f -F rtl/evb/evb.f gt_evb_build_m52.sv gt_evb_build_m52_fv.sv --top gt_evb_build_m52_fv -G CHECK_STATE=0
setundef -anyseq
prep -top gt_evb_build_m52_fv

[files]
rtl ../../../../rtl
mutants.tsv ../../mutants.tsv
run.py ../../run.py
slots.py ../../../slots.py
mutant_copy.py ../../../../formal/slots/mutant_copy.py
gt_evb_build_m52_fv.sv
