-f rtl/slv.f
dv/checkers/pfd_rst_local_checker.sv
dv/unit/slv/pfd_slv_checker.sv
dv/unit/slv/tb_slv.sv
