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
# The front end defines SYNTHESIS, which would give the RAM wrapper's register
# read data in every cycle, so it is undefined for the wrapper's proof form.
read_slang -U SYNTHESIS -D FORMAL -F rtl/common.f -F rtl/ldq/ldq.f gt_ldq_fv.sv --top gt_ldq_fv
prep -top gt_ldq_fv

[files]
rtl ../../rtl
gt_ldq_fv.sv
