+incdir+rtl/include
-f rtl/common.f
rtl/ctl/pfd_ctl_axi.v
rtl/ctl/pfd_ctl_queue.v
rtl/ctl/pfd_ctl.v
