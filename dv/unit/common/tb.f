-f rtl/common.f
-f rtl/macros_sim.f
-f dv/checkers/common_checkers.f
dv/unit/common/tb_common.sv
