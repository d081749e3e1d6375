+incdir+rtl/include
-f rtl/common.f
rtl/ilv/pfd_ilv_bank.v
rtl/ilv/pfd_ilv_build.v
rtl/ilv/pfd_ilv_stream.v
rtl/ilv/pfd_ilv_perm.v
rtl/ilv/pfd_ilv_lane.v
rtl/ilv/pfd_ilv_soft.v
rtl/ilv/pfd_ilv_gather.v
rtl/ilv/pfd_ilv.v
