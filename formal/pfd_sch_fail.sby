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
cover: smtbmc yices

[script]
read_slang -f rtl/common.f -f rtl/macros_sim.f --top pfd_sch_fail_fv rtl/sch/pfd_sch_jobs.v rtl/sch/pfd_sch_iter.v rtl/sch/pfd_sch_feed.v rtl/sch/pfd_sch_seq.v formal/pfd_sch_fail_fv.sv
prep -top pfd_sch_fail_fv

[files]
rtl rtl
formal/pfd_sch_fail_fv.sv formal/pfd_sch_fail_fv.sv
