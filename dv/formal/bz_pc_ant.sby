# Precoder antennas unit: eight beats per record, one packet of 8N beats per
# block with TLAST on its last beat, release markers after every earlier
# beat, and the block's tag and index on every beat (headers), with N = 64
# and the products and H plane data left free. Full proofs by k-induction at
# depth 4 with helper assertions, in Bitwuzla, which takes the headers task
# in under a minute where Yices took about 450 s.

[tasks]
packets
headers

[options]
mode prove
depth 4
timeout 900

[engines]
smtbmc bitwuzla

[script]
packets: read_slang -I . -D PC_FV_NO_TUSER --top bz_pc_ant_fv bz_pc_stubs.sv bz_fifo.v bz_pc_ant.v bz_pc_ant_fv.sv
headers: read_slang -I . --top bz_pc_ant_fv bz_pc_stubs.sv bz_fifo.v bz_pc_ant.v bz_pc_ant_fv.sv
prep -top bz_pc_ant_fv
flatten
setundef -undriven -anyseq

[files]
../../rtl/pc/bz_pc_defs.vh
../../rtl/common/bz_fifo.v
../../rtl/pc/bz_pc_ant.v
bz_pc_stubs.sv
bz_pc_ant_fv.sv
