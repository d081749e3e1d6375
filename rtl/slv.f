+incdir+rtl/include
-f rtl/common.f
rtl/slv/pfd_slv_recip_table.v
rtl/slv/pfd_slv_recip.v
rtl/slv/pfd_slv_sat.v
rtl/slv/pfd_slv_round.v
rtl/slv/pfd_slv_chain.v
rtl/slv/pfd_slv_pipe.v
rtl/slv/pfd_slv_gram.v
rtl/slv/pfd_slv_pivot.v
rtl/slv/pfd_slv_lunit.v
rtl/slv/pfd_slv_ldl_pivots.v
rtl/slv/pfd_slv_ldl_columns.v
rtl/slv/pfd_slv_ldl.v
rtl/slv/pfd_slv_fwd_row.v
rtl/slv/pfd_slv_diag.v
rtl/slv/pfd_slv_back_row.v
rtl/slv/pfd_slv_gain.v
rtl/slv/pfd_slv_solve.v
rtl/slv/pfd_slv_lane.v
rtl/slv/pfd_slv.v
