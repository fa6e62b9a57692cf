# The latency-buffer parts are 1,024 words deep and take the macro form, so
# their read data is cut to a value that is free in every cycle, to keep them
# out of the proof.
#
# The order check and its covers read the two-entry L1A FIFO in the flop form
# of the RAM, whose read data is free in every cycle but the one after a
# read. The class check has the 64-entry FIFO, which takes the macro form and
# whose 64 words of 858 bits would make the induction too large, so its read data is cut and the harness gives the
# event number and type of the word read in the cycle after a read only.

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
order: read_slang -D FORMAL -F rtl/common.f -F rtl/macros/macros.f -F rtl/tcd/tcd.f -F rtl/l1b/l1b.f gt_l1b_order_fv.sv --top gt_l1b_order_fv -G CHECK=0 -G FIFO_DEPTH=2 -G RUN_QUEUE_DEPTH=2
cover: read_slang -D FORMAL -F rtl/common.f -F rtl/macros/macros.f -F rtl/tcd/tcd.f -F rtl/l1b/l1b.f gt_l1b_order_fv.sv --top gt_l1b_order_fv -G CHECK=0 -G FIFO_DEPTH=2 -G RUN_QUEUE_DEPTH=2
classes: read_slang -D FORMAL -F rtl/common.f -F rtl/macros/macros.f -F rtl/tcd/tcd.f -F rtl/l1b/l1b.f gt_l1b_order_fv.sv --top gt_l1b_order_fv -G CHECK=1
order: cutpoint gt_l1b_order_fv/w:lookup gt_l1b_order_fv/w:lookup_valid gt_l1b_order_fv/w:lookup_new
cover: cutpoint gt_l1b_order_fv/w:lookup gt_l1b_order_fv/w:lookup_valid gt_l1b_order_fv/w:lookup_new
cutpoint gt_l1b_order_fv/w:u_lbuf.prim_rdata
cutpoint gt_l1b_order_fv/w:u_lbuf.flag_rdata
cutpoint gt_l1b_order_fv/w:u_lbuf.cand_rdata
classes: cutpoint gt_l1b_order_fv/w:u_events.fifo_rdata
prep -top gt_l1b_order_fv

[files]
rtl ../../rtl
gt_l1b_order_fv.sv
