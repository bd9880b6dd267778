+incdir+rtl/seq
+incdir+rtl/common
rtl/seq/bz_seq_scal_lane.v
rtl/seq/bz_seq_scal.v
rtl/seq/bz_seq_bufs.v
rtl/seq/bz_seq.v
