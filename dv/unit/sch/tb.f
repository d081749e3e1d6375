-f rtl/common.f
-f rtl/macros_sim.f
rtl/sch/pfd_sch_spectra.v
-f dv/checkers/common_checkers.f
dv/checkers/pfd_sch_checker.sv
dv/unit/sch/tb_sch_spectra.sv
