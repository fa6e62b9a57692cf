# The mutated slot ring is written by mutant_copy.py from its row of the
# mutant table onto a copy in the run folder, and placed beside the product
# ring with the same inputs. The proof takes the lemmas of l1b_flags with
# the product, whose latency buffer RAM outputs are left free.
#
# prove is the proof. bmc looks for a counterexample from reset on the
# outputs alone, and is run only when prove does not pass.

[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 24

[engines]
smtbmc bitwuzla

[script]
exec -expect-return 0 -- python3 mutant_copy.py mutants.tsv m31 rtl gt_l1b_slots_m31.sv
prove: read_slang -D FORMAL -F rtl/common.f -F rtl/macros/macros.f -F rtl/tcd/tcd.f -F rtl/l1b/l1b.f gt_l1b_slots_m31.sv gt_l1b_flags_fv.sv gt_l1b_m31_fv.sv --top gt_l1b_m31_fv
bmc: read_slang -D FORMAL -F rtl/common.f -F rtl/macros/macros.f -F rtl/tcd/tcd.f -F rtl/l1b/l1b.f gt_l1b_slots_m31.sv gt_l1b_flags_fv.sv gt_l1b_m31_fv.sv --top gt_l1b_m31_fv -G CHECK_STATE=0
cutpoint gt_l1b_m31_fv/w:u_product.u_l1b.u_lbuf.prim_rdata
cutpoint gt_l1b_m31_fv/w:u_product.u_l1b.u_lbuf.flag_rdata
cutpoint gt_l1b_m31_fv/w:u_product.u_l1b.u_events.fifo_rdata
prep -top gt_l1b_m31_fv

[files]
rtl ../../../../rtl
mutants.tsv ../../mutants.tsv
run.py ../../run.py
slots.py ../../../slots.py
mutant_copy.py ../../../../formal/slots/mutant_copy.py
gt_l1b_flags_fv.sv ../../../../formal/slots/gt_l1b_flags_fv.sv
gt_l1b_m31_fv.sv
