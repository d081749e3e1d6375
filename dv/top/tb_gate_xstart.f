-f rtl/macros_sim.f
build/synth/pfd_top.v
dv/top/tb_gate_xstart.sv
