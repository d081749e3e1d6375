+incdir+dv/unit/dec
-f rtl/dec.f
-f rtl/macros_sim.f
-f dv/checkers/common_checkers.f
dv/unit/dec/pfd_dec_checker.sv
dv/unit/dec/pfd_dec_hd_checker.sv
dv/unit/dec/tb_dec_qam.sv
