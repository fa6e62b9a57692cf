[tasks]
hold
cause
cover

[options]
hold: mode prove
cause: mode prove
cover: mode cover
cover: depth 12

[engines]
hold: abc pdr
cause: abc pdr
cover: smtbmc yices

[script]
hold: read_slang -D FORMAL -F rtl/common.f -F rtl/tcd/tcd.f gt_tcd_throttle_fv.sv --top gt_tcd_throttle_fv -G CHECK=0
cause: read_slang -D FORMAL -F rtl/common.f -F rtl/tcd/tcd.f gt_tcd_throttle_fv.sv --top gt_tcd_throttle_fv -G CHECK=1
cover: read_slang -D FORMAL -F rtl/common.f -F rtl/tcd/tcd.f gt_tcd_throttle_fv.sv --top gt_tcd_throttle_fv -G CHECK=2
prep -top gt_tcd_throttle_fv

[files]
rtl ../../rtl
gt_tcd_throttle_fv.sv
