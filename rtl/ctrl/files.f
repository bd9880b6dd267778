+incdir+rtl/ctrl
rtl/ctrl/bz_ctrl_counter.v
rtl/ctrl/bz_ctrl_queue.v
rtl/ctrl/bz_ctrl.v
