-f rtl/common.f
rtl/ctl/pfd_ctl_axi.v
rtl/ctl/pfd_ctl_regs.v
rtl/ctl/pfd_ctl_desc.v
rtl/ctl/pfd_ctl_queue.v
rtl/ctl/pfd_ctl_events.v
rtl/ctl/pfd_ctl.v
rtl/fft/pfd_fft_twiddle_rom.v
rtl/fft/pfd_fft_twiddle.v
rtl/fft/pfd_fft_cmul.v
rtl/fft/pfd_fft_rotator.v
rtl/fft/pfd_fft_bf.v
rtl/fft/pfd_fft_delay_flops.v
rtl/fft/pfd_fft_delay_ram.v
rtl/fft/pfd_fft_comm.v
rtl/fft/pfd_fft_round.v
rtl/fft/pfd_fft_fwd.v
rtl/fft/pfd_fft_inv.v
rtl/fft/pfd_fft_framer.v
rtl/fft/pfd_fft_binder.v
rtl/fft/pfd_fft_slots.v
rtl/fft/pfd_fft_feed.v
rtl/fft/pfd_fft.v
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
rtl/ic/pfd_ic_resid.v
rtl/ic/pfd_ic_comb.v
rtl/ic/pfd_ic_bias.v
rtl/ic/pfd_ic.v
rtl/map/pfd_map_soft_table.v
rtl/map/pfd_map_exp_table.v
rtl/map/pfd_map_qam.v
rtl/map/pfd_map_soft.v
rtl/map/pfd_map_ctx.v
rtl/map/pfd_map_llr.v
rtl/map/pfd_map.v
rtl/ilv/pfd_ilv_bank.v
rtl/ilv/pfd_ilv_build.v
rtl/ilv/pfd_ilv_stream.v
rtl/ilv/pfd_ilv_perm.v
rtl/ilv/pfd_ilv_lane.v
rtl/ilv/pfd_ilv_soft.v
rtl/ilv/pfd_ilv_gather.v
rtl/ilv/pfd_ilv.v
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
rtl/sch/pfd_sch_estfrm.v
rtl/sch/pfd_sch_jobs.v
rtl/sch/pfd_sch_iter.v
rtl/sch/pfd_sch_feed.v
rtl/sch/pfd_sch_seq.v
rtl/sch/pfd_sch_spectra.v
rtl/sch/pfd_sch_ybuf.v
rtl/sch/pfd_sch_soft.v
rtl/sch/pfd_sch_buf.v
rtl/sch/pfd_sch.v
rtl/top/pfd_top.v
