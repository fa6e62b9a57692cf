# The mutated sequencer is written by mutant_copy.py from its row of the
# mutant table onto a copy in the run folder. Both sequencers take the
# broadcast of one timing unit driven by free fast commands.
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
bmc: depth 24

[engines]
smtbmc yices

[script]
exec -expect-return 0 -- python3 mutant_copy.py mutants.tsv m60 rtl gt_cal_mutant.sv gt_cal_mutant
prove: read_slang -D FORMAL -F rtl/common.f -F rtl/tcd/tcd.f -F rtl/cal/cal.f gt_cal_mutant.sv gt_cal_miter_fv.sv --top gt_cal_miter_fv -G ROW=60
bmc: read_slang -D FORMAL -F rtl/common.f -F rtl/tcd/tcd.f -F rtl/cal/cal.f gt_cal_mutant.sv gt_cal_miter_fv.sv --top gt_cal_miter_fv -G ROW=60 -G CHECK_STATE=0
prep -top gt_cal_miter_fv

[files]
rtl ../../../../rtl
mutants.tsv ../../mutants.tsv
run.py ../../run.py
slots.py ../../../slots.py
mutant_copy.py ../../../../formal/slots/mutant_copy.py
gt_cal_miter_fv.sv ../cal/gt_cal_miter_fv.sv
