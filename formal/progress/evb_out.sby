[tasks]
pop
bound
length
cover

[options]
pop: mode prove
bound: mode prove
length: mode prove
length: depth 2
cover: mode cover
cover: depth 32

[engines]
pop: abc pdr
bound: abc pdr
length: smtbmc yices
cover: smtbmc bitwuzla

[script]
pop: read_slang -D FORMAL -F rtl/common.f -F rtl/evb/evb.f gt_evb_out_fv.sv --top gt_evb_out_fv -G CHECK=0
bound: read_slang -D FORMAL -F rtl/common.f -F rtl/evb/evb.f gt_evb_out_fv.sv --top gt_evb_out_fv -G CHECK=1
length: read_slang -D FORMAL -F rtl/common.f -F rtl/evb/evb.f gt_evb_out_fv.sv --top gt_evb_out_fv -G CHECK=2
cover: read_slang -D FORMAL -F rtl/common.f -F rtl/evb/evb.f gt_evb_out_fv.sv --top gt_evb_out_fv -G CHECK=3
prep -top gt_evb_out_fv

[files]
rtl ../../rtl
gt_evb_out_fv.sv
