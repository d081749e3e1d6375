[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -f rtl/common.f -f rtl/macros_sim.f --top pfd_sch_slots_fv rtl/sch/pfd_sch_estfrm.v rtl/sch/pfd_sch_jobs.v formal/pfd_sch_slots_fv.sv
prep -top pfd_sch_slots_fv

[files]
rtl rtl
formal/pfd_sch_slots_fv.sv formal/pfd_sch_slots_fv.sv
