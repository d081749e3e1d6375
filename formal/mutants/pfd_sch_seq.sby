[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top pfd_sch_seq_fv +incdir+rtl/include rtl/common/pfd_watchdog.v -f formal/mutants/pfd_sch_seq.f mutant.v formal/mutants/pfd_sch_seq_fv.sv
prep -top pfd_sch_seq_fv
# out-of-range bits of indexed selects are x after mapping, and both copies get 0 for them
flatten
techmap
opt -fast
setundef -zero

[files]
rtl rtl
formal/mutants formal/mutants
mutant.v ${MUTANT_RTL}
