-f rtl/common.f
rtl/dec/pfd_dec_acs.v
rtl/dec/pfd_dec_bm.v
rtl/dec/pfd_dec_maxtree.v
rtl/dec/pfd_dec_out.v
rtl/dec/pfd_dec_lane.v
rtl/dec/pfd_dec_trellis.v
rtl/dec/pfd_dec_crc.v
rtl/dec/pfd_dec_hd.v
rtl/dec/pfd_dec_bits.v
rtl/dec/pfd_dec.v
