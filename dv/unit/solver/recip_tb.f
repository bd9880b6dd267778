+incdir+rtl/common
rtl/common/bz_recip_table.v
rtl/common/bz_recip.v
dv/unit/solver/bz_recip_tb.sv
