# Estimator output unit: output RAM ownership and port, skid FIFO room and the
# stable channel stream, full proof by property-directed reachability with the
# output RAM left free

[tasks]
prove

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -I . --top bz_ce_out_fv bz_ce_stubs.sv bz_fifo.v bz_ce_out.v bz_ce_out_fv.sv
prep -top bz_ce_out_fv
flatten
setundef -undriven -anyseq

[files]
../../rtl/ce/bz_ce_defs.vh
../../rtl/common/bz_fifo.v
../../rtl/ce/bz_ce_out.v
bz_ce_stubs.sv
bz_ce_out_fv.sv
