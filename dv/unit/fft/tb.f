-f rtl/macros_sim.f
-f rtl/fft.f
-f dv/checkers/common_checkers.f
dv/unit/fft/pfd_fft_comm_checker.sv
dv/unit/fft/pfd_fft_rotator_checker.sv
dv/unit/fft/pfd_fft_delay_ram_checker.sv
dv/unit/fft/pfd_fft_feed_checker.sv
dv/unit/fft/pfd_fft_binder_checker.sv
dv/unit/fft/pfd_fft_slots_checker.sv
dv/unit/fft/pfd_fft_checker.sv
dv/checkers/pfd_formal_props.sv
dv/unit/fft/tb_fft.sv
