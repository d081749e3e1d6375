+incdir+dv/top
-f rtl/pfd.f
-f rtl/macros_sim.f
-f dv/checkers/common_checkers.f
dv/checkers/pfd_ctl_checker.sv
dv/checkers/pfd_sch_checker.sv
dv/checkers/pfd_ilv_checker.sv
dv/checkers/pfd_ram_flip_pkg.sv
dv/checkers/pfd_ram_flip.sv
dv/checkers/pfd_formal_props.sv
dv/checkers/pfd_sch_proof_props.sv
dv/checkers/pfd_ilv_proof_props.sv
dv/top/pfd_top_checker.sv
dv/checkers/pfd_cover_points.sv
dv/top/tb_top_taps.sv
dv/top/tb_top.sv
