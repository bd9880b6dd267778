# Flop FIFO at a depth that is a power of two and one that is not, full proofs
# by property-directed reachability

[tasks]
depth3
depth4

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
depth3: read_slang --top bz_fifo_fv -G DEPTH=3 bz_fifo.v bz_fifo_fv.sv
depth4: read_slang --top bz_fifo_fv -G DEPTH=4 bz_fifo.v bz_fifo_fv.sv
prep -top bz_fifo_fv

[files]
../../rtl/common/bz_fifo.v
bz_fifo_fv.sv
