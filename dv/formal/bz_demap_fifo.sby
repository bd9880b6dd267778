# Demapper LLR FIFO, full proofs by k-induction (depth 6). The order task adds
# a tracked beat, and both use the one-address RAM model in bz_ram_sp_fv.sv.

[tasks]
control
order

[options]
mode prove
depth 6
timeout 900

[engines]
smtbmc yices

[script]
control: read_slang -I . --top bz_demap_fifo_fv bz_ram_sp_fv.sv bz_demap_fifo.v bz_demap_fifo_fv.sv
order: read_slang -I . -D TRACK_BEAT --top bz_demap_fifo_fv bz_ram_sp_fv.sv bz_demap_fifo.v bz_demap_fifo_fv.sv
prep -top bz_demap_fifo_fv
flatten
# The beat select of the output word leaves undefined bits for shifts past the
# word, which the AIGER writer refuses, so map it here and make them free
techmap -map +/techmap.v t:$shiftx
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/include/bz_defs.vh
../../rtl/demap/bz_demap.vh
../../rtl/demap/bz_demap_fifo.v
bz_ram_sp_fv.sv
bz_demap_fifo_fv.sv
