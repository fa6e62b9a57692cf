[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -F rtl/common.f -F rtl/clu/clu.f gt_clu_fv.sv --top gt_clu_fv
prep -top gt_clu_fv

[files]
rtl ../../rtl
gt_clu_fv.sv
