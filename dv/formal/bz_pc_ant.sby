# Precoder antennas unit: eight beats per record, one packet of 8N beats per
# block, release markers after every earlier beat, full proof by
# property-directed reachability with N = 64 and the products and H plane
# data left free

[tasks]
packets

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -I . --top bz_pc_ant_fv bz_pc_stubs.sv bz_fifo.v bz_pc_ant.v bz_pc_ant_fv.sv
prep -top bz_pc_ant_fv
flatten
setundef -undriven -anyseq

[files]
../../rtl/pc/bz_pc_defs.vh
../../rtl/common/bz_fifo.v
../../rtl/pc/bz_pc_ant.v
bz_pc_stubs.sv
bz_pc_ant_fv.sv
