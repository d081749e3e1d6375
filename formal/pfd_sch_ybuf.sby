[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D PROVE_YBUF --blackboxed-module pfd_ram_sp --top pfd_sch_inverse_fv +incdir+rtl/include rtl/common/pfd_watchdog.v formal/mutants/pfd_ram_sp_cut.v rtl/sch/pfd_sch_iter.v rtl/sch/pfd_sch_feed.v rtl/sch/pfd_sch_seq.v rtl/sch/pfd_sch_ybuf.v rtl/sch/pfd_sch_soft.v formal/pfd_sch_inverse_fv.sv
read_verilog -formal -overwrite formal/mutants/pfd_ram_sp_cut.v
prep -top pfd_sch_inverse_fv

[files]
rtl rtl
formal/mutants/pfd_ram_sp_cut.v formal/mutants/pfd_ram_sp_cut.v
formal/pfd_sch_inverse_fv.sv formal/pfd_sch_inverse_fv.sv
