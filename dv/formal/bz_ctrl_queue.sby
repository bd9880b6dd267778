# Descriptor queue, full proof by property-directed reachability

[tasks]
prove

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -I . --top bz_ctrl_queue_fv bz_ctrl_queue.v bz_ctrl_queue_fv.sv
prep -top bz_ctrl_queue_fv

[files]
../../rtl/include/bz_defs.vh
../../rtl/ctrl/bz_ctrl.vh
../../rtl/ctrl/bz_ctrl_queue.v
bz_ctrl_queue_fv.sv
