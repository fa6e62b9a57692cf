[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -F rtl/common.f -F rtl/macros/macros.f -F rtl/evb/evb.f gt_evb_fifo_fv.sv --top gt_evb_fifo_fv
cutpoint gt_evb_fifo_fv/w:u_fifo.ram_rdata
prep -top gt_evb_fifo_fv

[files]
rtl ../../rtl
gt_evb_fifo_fv.sv
