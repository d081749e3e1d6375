[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 45

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -f rtl/common.f -f rtl/macros_sim.f --top pfd_sch_bound_fv rtl/sch/pfd_sch_iter.v rtl/sch/pfd_sch_feed.v rtl/sch/pfd_sch_seq.v formal/pfd_sch_bound_fv.sv
prep -top pfd_sch_bound_fv
flatten
techmap
opt -fast
setundef -zero

[files]
rtl rtl
formal/pfd_sch_bound_fv.sv formal/pfd_sch_bound_fv.sv
