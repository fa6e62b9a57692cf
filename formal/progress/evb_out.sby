[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 32

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -F rtl/common.f -F rtl/evb/evb.f gt_evb_out_fv.sv --top gt_evb_out_fv
prep -top gt_evb_out_fv

[files]
rtl ../../rtl
gt_evb_out_fv.sv
