[tasks]
eight
cover

[options]
eight: mode prove
eight: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
eight: read_slang -D FORMAL -F rtl/common.f -F rtl/evb/evb.f gt_evb_queue_fv.sv --top gt_evb_queue_fv -G DEPTH=8 -G WIDTH=4
cover: read_slang -D FORMAL -F rtl/common.f -F rtl/evb/evb.f gt_evb_queue_fv.sv --top gt_evb_queue_fv -G DEPTH=4 -G WIDTH=4
prep -top gt_evb_queue_fv

[files]
rtl ../../rtl
gt_evb_queue_fv.sv
