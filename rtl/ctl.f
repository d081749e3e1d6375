+incdir+rtl/include
-f rtl/common.f
rtl/ctl/pfd_ctl_axi.v
rtl/ctl/pfd_ctl_regs.v
rtl/ctl/pfd_ctl_desc.v
rtl/ctl/pfd_ctl_queue.v
rtl/ctl/pfd_ctl_events.v
rtl/ctl/pfd_ctl.v
