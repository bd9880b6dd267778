# Sequencer buffer ownership, block order, N switches and IDFT credit, full proof
# by k-induction (depth 6) with the scalar unit and the buffer RAMs left free

[tasks]
prove

[options]
mode prove
depth 6
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top bz_seq_fv bz_seq_stubs.sv bz_seq_pool.v bz_seq.v bz_seq_fv.sv
prep -top bz_seq_fv

[files]
../../rtl/include/bz_defs.vh
../../rtl/seq/bz_seq_defs.vh
../../rtl/seq/bz_seq_pool.v
../../rtl/seq/bz_seq.v
bz_seq_stubs.sv
bz_seq_fv.sv
