[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --blackboxed-module pfd_ram_sp --top pfd_ilv_banks_fv +incdir+rtl/include formal/mutants/pfd_ram_sp_cut.v rtl/ilv/pfd_ilv_bank.v rtl/ilv/pfd_ilv_build.v rtl/ilv/pfd_ilv_stream.v rtl/ilv/pfd_ilv_perm.v formal/pfd_ilv_banks_fv.sv
read_verilog -formal -overwrite formal/mutants/pfd_ram_sp_cut.v
prep -top pfd_ilv_banks_fv

[files]
rtl rtl
formal/mutants/pfd_ram_sp_cut.v formal/mutants/pfd_ram_sp_cut.v
formal/pfd_ilv_banks_fv.sv formal/pfd_ilv_banks_fv.sv
