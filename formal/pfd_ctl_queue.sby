[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I rtl/include --top pfd_ctl_queue_fv rtl/ctl/pfd_ctl_queue.v formal/pfd_ctl_queue_fv.sv
prep -top pfd_ctl_queue_fv
memory_map
opt -fast

[files]
rtl rtl
formal/pfd_ctl_queue_fv.sv formal/pfd_ctl_queue_fv.sv
