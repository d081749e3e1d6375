`verilator_config

// whole-file exclusions of dv/coverage_waivers.txt, left out of the coverage build
coverage_off -file "*rtl/fft/pfd_fft_twiddle_rom.v"
coverage_off -file "*rtl/map/pfd_map_exp_table.v"
coverage_off -file "*rtl/map/pfd_map_soft_table.v"
coverage_off -file "*rtl/slv/pfd_slv_recip_table.v"
