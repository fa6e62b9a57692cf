[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -F rtl/common.f -F rtl/evb/evb.f gt_evb_slots_fv.sv --top gt_evb_slots_fv
prep -top gt_evb_slots_fv

[files]
rtl ../../rtl
gt_evb_slots_fv.sv
