# Estimator DFT phase: tap RAM and output RAM ownership and the tap RAM port,
# full proof by k-induction (depth 4), with the RAMs free and the transform
# lanes reduced to their framing

[tasks]
prove

[options]
mode prove
depth 4
timeout 900

[engines]
smtbmc yices

[script]
read_slang -I . --top bz_ce_dft_fv bz_ce_stubs.sv bz_ce_dft.v bz_ce_dft_fv.sv
prep -top bz_ce_dft_fv
flatten
setundef -undriven -anyseq

[files]
../../rtl/ce/bz_ce_defs.vh
../../rtl/ce/bz_ce_dft.v
bz_ce_stubs.sv
bz_ce_dft_fv.sv
