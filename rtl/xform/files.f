+incdir+rtl/xform
rtl/xform/bz_xf_twiddle_rom.v
rtl/xform/bz_xf_csadd.v
rtl/xform/bz_xf_sdf.v
rtl/xform/bz_xf_pprod.v
rtl/xform/bz_xf_post.v
rtl/xform/bz_xf_pipe.v
rtl/xform/bz_xf_ibuf.v
rtl/xform/bz_xform.v
