[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -F rtl/common.f -F rtl/rin/rin.f gt_rin_slots_fv.sv --top gt_rin_slots_fv
prep -top gt_rin_slots_fv

[files]
rtl ../../rtl
gt_rin_slots_fv.sv
