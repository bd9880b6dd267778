# Estimator descriptor queue and status FIFO, and the field limits of queued
# descriptors under the APB rules, full proofs by property-directed
# reachability

[tasks]
queue
status
range

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
queue: read_slang -I . -D CE_FV_QUEUE --top bz_ce_ctrl_fv bz_fifo.v bz_ctrl_counter.v bz_ce_ctrl.v bz_ce_ctrl_fv.sv
range: read_slang -I . -D CE_FV_RANGE --top bz_ce_ctrl_fv bz_fifo.v bz_ctrl_counter.v bz_ce_ctrl.v bz_ce_ctrl_fv.sv
status: read_slang -I . -D CE_FV_STATUS --top bz_ce_ctrl_fv bz_fifo.v bz_ctrl_counter.v bz_ce_ctrl.v bz_ce_ctrl_fv.sv
prep -top bz_ce_ctrl_fv

[files]
../../rtl/ce/bz_ce_defs.vh
../../rtl/ce/bz_ce_regs.vh
../../rtl/common/bz_fifo.v
../../rtl/ctrl/bz_ctrl_counter.v
../../rtl/ce/bz_ce_ctrl.v
bz_ce_ctrl_fv.sv
