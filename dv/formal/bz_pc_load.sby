# Precoder loader: plane pair ownership, slot tokens and the H plane bank
# ports, with N = 64 and the Gram engine, normalization and RAM banks left
# free. Full proofs: use and tokens by k-induction at depth 4 with helper
# assertions, banks by property-directed reachability.

[tasks]
use
tokens
banks

[options]
mode prove
use: depth 4
tokens: depth 4
timeout 900

[engines]
use: smtbmc yices
tokens: smtbmc yices
banks: abc pdr

[script]
use: read_slang -I . -D PC_FV_USE --top bz_pc_load_fv bz_pc_stubs.sv bz_fifo.v bz_pc_load_hram.v bz_pc_load.v bz_pc_load_fv.sv
tokens: read_slang -I . -D PC_FV_TOKENS --top bz_pc_load_fv bz_pc_stubs.sv bz_fifo.v bz_pc_load_hram.v bz_pc_load.v bz_pc_load_fv.sv
banks: read_slang -I . -D PC_FV_BANKS --top bz_pc_load_fv bz_pc_stubs.sv bz_fifo.v bz_pc_load_hram.v bz_pc_load.v bz_pc_load_fv.sv
prep -top bz_pc_load_fv
flatten
setundef -undriven -anyseq

[files]
../../rtl/pc/bz_pc_defs.vh
../../rtl/common/bz_fifo.v
../../rtl/pc/bz_pc_load_hram.v
../../rtl/pc/bz_pc_load.v
bz_pc_stubs.sv
bz_pc_load_fv.sv
