# Estimator IDFT phase: tap RAM and pilot RAM ownership, status room in the
# cycle before the start and the held token, and with the noise unit beside it
# (status task) no status push into a full FIFO. Full proofs by k-induction (depth 4), with
# the transform lanes reduced to their framing.

[tasks]
prove
status

[options]
mode prove
depth 4
timeout 900

[engines]
smtbmc yices

[script]
prove: read_slang -I . --top bz_ce_idft_fv bz_ce_stubs.sv bz_ce_idft.v bz_ce_idft_fv.sv
status: read_slang -I . -D CE_FV_NOISE --top bz_ce_idft_fv bz_ce_stubs.sv bz_ce_idft.v bz_ce_noise.v bz_ce_idft_fv.sv
prep -top bz_ce_idft_fv
flatten
setundef -undriven -anyseq

[files]
../../rtl/ce/bz_ce_defs.vh
../../rtl/ce/bz_ce_idft.v
../../rtl/ce/bz_ce_noise.v
bz_ce_stubs.sv
bz_ce_idft_fv.sv
