-f rtl/slv.f
dv/unit/slv/pfd_slv_checker.sv
dv/unit/slv/tb_slv.sv
