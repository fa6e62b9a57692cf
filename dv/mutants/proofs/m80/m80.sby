# The mutated unit is written by mutant_copy.py from its row of the mutant
# table onto a copy in the run folder, and placed beside the product with
# the same inputs. The unit is built as the package sizes it, with two
# 256-word macros in each buffer. The proof cuts their read data, which
# the miter then ties together while the two copies access them alike.
#
# prove is the proof. bmc looks for a counterexample from reset on the
# outputs alone, with the macros as they are, and is run only when prove
# does not pass.

[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 16

[engines]
prove: smtbmc --nomem bitwuzla
bmc: smtbmc bitwuzla

[script]
exec -expect-return 0 -- python3 mutant_copy.py mutants.tsv m80 rtl gt_ldq_m80.sv
prove: read_slang -D FORMAL -F rtl/common.f -F rtl/macros/macros.f -F rtl/ldq/ldq.f gt_ldq_m80.sv gt_ldq_m80_fv.sv --top gt_ldq_m80_fv
bmc: read_slang -D FORMAL -F rtl/common.f -F rtl/macros/macros.f -F rtl/ldq/ldq.f gt_ldq_m80.sv gt_ldq_m80_fv.sv --top gt_ldq_m80_fv -G CHECK_STATE=0 -G RAM_CUT=0
prove: cutpoint gt_ldq_m80_fv/w:u_product.u_ram.*.u_macro.rd_out
prove: cutpoint gt_ldq_m80_fv/w:u_mutant.u_ram.*.u_macro.rd_out
prep -top gt_ldq_m80_fv

[files]
rtl ../../../../rtl
mutants.tsv ../../mutants.tsv
run.py ../../run.py
slots.py ../../../slots.py
mutant_copy.py ../../../../formal/slots/mutant_copy.py
gt_ldq_m80_fv.sv
