-f rtl/map.f
dv/checkers/pfd_fifo_checker.sv
dv/checkers/pfd_rst_local_checker.sv
dv/unit/map/pfd_map_checker.sv
dv/unit/map/tb_map.sv
