[tasks]
record
pulse
counters
cover

[options]
record: mode prove
record: depth 12
pulse: mode prove
pulse: depth 12
counters: mode prove
cover: mode cover
cover: depth 40

[engines]
record: smtbmc yices
pulse: smtbmc yices
counters: abc pdr
cover: smtbmc yices

[script]
record: read_slang -D FORMAL -F rtl/common.f -F rtl/tcd/tcd.f -F rtl/cal/cal.f gt_cal_fv.sv --top gt_cal_fv -G CHECK=0
pulse: read_slang -D FORMAL -F rtl/common.f -F rtl/tcd/tcd.f -F rtl/cal/cal.f gt_cal_fv.sv --top gt_cal_fv -G CHECK=1
counters: read_slang -D FORMAL -F rtl/common.f -F rtl/tcd/tcd.f -F rtl/cal/cal.f gt_cal_fv.sv --top gt_cal_fv -G CHECK=2
cover: read_slang -D FORMAL -F rtl/common.f -F rtl/tcd/tcd.f -F rtl/cal/cal.f gt_cal_fv.sv --top gt_cal_fv -G CHECK=3
prep -top gt_cal_fv

[files]
rtl ../../rtl
gt_cal_fv.sv
