# The mutant's module is written by mutant_copy.py from its row of the
# mutant table onto a copy in this run's folder, never onto the product.

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
exec -expect-return 0 -- python3 mutant_copy.py mutants.tsv m31 rtl gt_l1b_slots_m31.sv
read_slang -F rtl/common.f -F rtl/macros/macros.f -F rtl/tcd/tcd.f -F rtl/l1b/l1b.f gt_l1b_slots_m31.sv gt_l1b_flags_fv.sv gt_l1b_m31_fv.sv --top gt_l1b_m31_fv
cutpoint gt_l1b_m31_fv/w:u_product.u_l1b.u_lbuf.prim_rdata
cutpoint gt_l1b_m31_fv/w:u_product.u_l1b.u_lbuf.flag_rdata
cutpoint gt_l1b_m31_fv/w:u_product.u_l1b.u_events.fifo_rdata
prep -top gt_l1b_m31_fv

[files]
rtl ../../rtl
mutants.tsv ../../dv/mutants/mutants.tsv
run.py ../../dv/mutants/run.py
mutant_copy.py
gt_l1b_flags_fv.sv
gt_l1b_m31_fv.sv
