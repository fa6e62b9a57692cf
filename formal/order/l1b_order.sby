[tasks]
order
classes
cover

[options]
order: mode bmc
order: depth 14
classes: mode prove
classes: depth 3
cover: mode cover
cover: depth 14

[engines]
order: smtbmc bitwuzla
classes: smtbmc yices
cover: smtbmc bitwuzla

[script]
order: read_slang -F rtl/common.f -F rtl/macros/macros.f -F rtl/tcd/tcd.f -F rtl/l1b/l1b.f gt_l1b_order_fv.sv --top gt_l1b_order_fv -G CHECK=0 -G FIFO_DEPTH=2 -G RUN_QUEUE_DEPTH=2
cover: read_slang -F rtl/common.f -F rtl/macros/macros.f -F rtl/tcd/tcd.f -F rtl/l1b/l1b.f gt_l1b_order_fv.sv --top gt_l1b_order_fv -G CHECK=0 -G FIFO_DEPTH=2 -G RUN_QUEUE_DEPTH=2
classes: read_slang -F rtl/common.f -F rtl/macros/macros.f -F rtl/tcd/tcd.f -F rtl/l1b/l1b.f gt_l1b_order_fv.sv --top gt_l1b_order_fv -G CHECK=1
order: cutpoint gt_l1b_order_fv/w:lookup gt_l1b_order_fv/w:lookup_valid gt_l1b_order_fv/w:lookup_new
cover: cutpoint gt_l1b_order_fv/w:lookup gt_l1b_order_fv/w:lookup_valid gt_l1b_order_fv/w:lookup_new
cutpoint gt_l1b_order_fv/w:u_lbuf.prim_rdata
cutpoint gt_l1b_order_fv/w:u_lbuf.flag_rdata
cutpoint gt_l1b_order_fv/w:u_lbuf.cand_rdata
cutpoint gt_l1b_order_fv/w:u_events.fifo_rdata
prep -top gt_l1b_order_fv

[files]
rtl ../../rtl
gt_l1b_order_fv.sv
