+incdir+rtl/include
rtl/common/pfd_rst_sync.v
rtl/common/pfd_rst_local.v
rtl/common/pfd_parity.v
rtl/common/pfd_ram_rowmux.v
rtl/common/pfd_ram_sp.v
rtl/common/pfd_ram_tp.v
rtl/common/pfd_skid.v
rtl/common/pfd_skid_age.v
rtl/common/pfd_age_min.v
rtl/common/pfd_fifo.v
rtl/common/pfd_watchdog.v
