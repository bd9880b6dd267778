# Precoder inverse: A buffer ports, writes only for subcarriers held, and the
# closing token of a slot leaving last, with the engines' latency and every
# data word left free. Full proof by k-induction at depth 1 with helper
# assertions, in Bitwuzla, where Yices did not finish the step in 600 s.

[tasks]
abuf

[options]
mode prove
depth 1
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top bz_pc_inv_fv bz_pc_stubs.sv bz_fifo.v bz_pc_inv_front.v bz_pc_inv.v bz_pc_inv_fv.sv
prep -top bz_pc_inv_fv
flatten
setundef -undriven -anyseq

[files]
../../rtl/pc/bz_pc_defs.vh
../../rtl/common/bz_fifo.v
../../rtl/pc/bz_pc_inv_front.v
../../rtl/pc/bz_pc_inv.v
bz_pc_stubs.sv
bz_pc_inv_fv.sv
