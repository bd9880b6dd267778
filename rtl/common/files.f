rtl/common/bz_rst_sync.v
rtl/common/bz_ram_sp.v
rtl/common/bz_ram_dp.v
rtl/common/bz_fifo.v
rtl/common/bz_recip_table.v
rtl/common/bz_recip.v
