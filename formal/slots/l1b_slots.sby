[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -F rtl/common.f -F rtl/l1b/l1b.f gt_l1b_slots_fv.sv --top gt_l1b_slots_fv
prep -top gt_l1b_slots_fv

[files]
rtl ../../rtl
gt_l1b_slots_fv.sv
