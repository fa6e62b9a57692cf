[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
# FORMAL gives the RAM wrapper's read data only in the cycle after a read
read_slang -D FORMAL -F rtl/common.f -F rtl/ldq/ldq.f gt_ldq_fv.sv --top gt_ldq_fv
prep -top gt_ldq_fv

[files]
rtl ../../rtl
gt_ldq_fv.sv
