# Estimator ingress: pilot RAM ownership and port and the held token, full
# proof by k-induction (depth 8), with the RAMs, lanes and sequence table free

[tasks]
prove

[options]
mode prove
depth 8
timeout 900

[engines]
smtbmc yices

[script]
read_slang -I . --top bz_ce_in_fv bz_ce_stubs.sv bz_fifo.v bz_ce_in.v bz_ce_in_fv.sv
prep -top bz_ce_in_fv
flatten
setundef -undriven -anyseq

[files]
../../rtl/ce/bz_ce_defs.vh
../../rtl/common/bz_fifo.v
../../rtl/ce/bz_ce_in.v
bz_ce_stubs.sv
bz_ce_in_fv.sv
