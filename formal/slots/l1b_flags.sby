# The latency-buffer parts and the 64-entry L1A FIFO take the macro form,
# too large for the proof, so their read data is cut to a value that is free
# in every cycle, and the properties are proved for any value of it.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -F rtl/common.f -F rtl/macros/macros.f -F rtl/tcd/tcd.f -F rtl/l1b/l1b.f gt_l1b_flags_fv.sv --top gt_l1b_flags_fv -G CHECK=0
cover: read_slang -D FORMAL -F rtl/common.f -F rtl/macros/macros.f -F rtl/tcd/tcd.f -F rtl/l1b/l1b.f gt_l1b_flags_fv.sv --top gt_l1b_flags_fv -G CHECK=1
cutpoint gt_l1b_flags_fv/w:u_l1b.u_lbuf.prim_rdata
cutpoint gt_l1b_flags_fv/w:u_l1b.u_lbuf.flag_rdata
cutpoint gt_l1b_flags_fv/w:u_l1b.u_events.fifo_rdata
prep -top gt_l1b_flags_fv

[files]
rtl ../../rtl
gt_l1b_flags_fv.sv
