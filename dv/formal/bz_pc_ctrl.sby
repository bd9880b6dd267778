# Precoder descriptor queue, status FIFO with its overflow count, and the
# limit commit against the beta step, full proofs by property-directed
# reachability

[tasks]
queue
status
limit

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
queue: read_slang -I . -D PC_FV_QUEUE --top bz_pc_ctrl_fv bz_fifo.v bz_ctrl_counter.v bz_pc_ctrl.v bz_pc_ctrl_fv.sv
status: read_slang -I . -D PC_FV_STATUS --top bz_pc_ctrl_fv bz_fifo.v bz_ctrl_counter.v bz_pc_ctrl.v bz_pc_ctrl_fv.sv
limit: read_slang -I . -D PC_FV_LIMIT --top bz_pc_ctrl_fv bz_fifo.v bz_ctrl_counter.v bz_pc_ctrl.v bz_pc_ctrl_fv.sv
prep -top bz_pc_ctrl_fv

[files]
../../rtl/pc/bz_pc_defs.vh
../../rtl/pc/bz_pc_regs.vh
../../rtl/common/bz_fifo.v
../../rtl/ctrl/bz_ctrl_counter.v
../../rtl/pc/bz_pc_ctrl.v
bz_pc_ctrl_fv.sv
