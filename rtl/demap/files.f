+incdir+rtl/demap
rtl/demap/bz_demap_rndsat.v
rtl/demap/bz_demap_tanh_table.v
rtl/demap/bz_demap_dim.v
rtl/demap/bz_demap_pack.v
rtl/demap/bz_demap_fifo.v
rtl/demap/bz_demap_rho.v
rtl/demap/bz_demap.v
