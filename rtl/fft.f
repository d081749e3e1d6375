-f rtl/common.f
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
