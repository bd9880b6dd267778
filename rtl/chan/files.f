+incdir+rtl/chan
rtl/chan/bz_chan_gram.v
rtl/chan/bz_chan_norm.v
rtl/chan/bz_chan.v
