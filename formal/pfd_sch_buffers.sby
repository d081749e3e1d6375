[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --blackboxed-module pfd_ram_sp --top pfd_sch_buffers_fv +incdir+rtl/include rtl/common/pfd_fifo.v formal/mutants/pfd_ram_sp_cut.v rtl/sch/pfd_sch_spectra.v formal/pfd_sch_buffers_fv.sv
read_verilog -formal -overwrite formal/mutants/pfd_ram_sp_cut.v
prep -top pfd_sch_buffers_fv

[files]
rtl rtl
formal/mutants/pfd_ram_sp_cut.v formal/mutants/pfd_ram_sp_cut.v
formal/pfd_sch_buffers_fv.sv formal/pfd_sch_buffers_fv.sv
