+incdir+dv/top
+incdir+rtl/include
+define+TB_TOP_NO_TAPS
-f rtl/macros_sim.f
build/synth/pfd_top.v
dv/checkers/pfd_ram_flip_pkg.sv
dv/top/tb_top.sv
