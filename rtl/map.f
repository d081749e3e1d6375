-f rtl/common.f
rtl/slv/pfd_slv_recip_table.v
rtl/slv/pfd_slv_recip.v
rtl/map/pfd_map_soft_table.v
rtl/map/pfd_map_exp_table.v
rtl/map/pfd_map_qam.v
rtl/map/pfd_map_soft.v
rtl/map/pfd_map_ctx.v
rtl/map/pfd_map_llr.v
rtl/map/pfd_map.v
