[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I rtl/include --top pfd_fft_binder_fv rtl/common/pfd_age_min.v rtl/fft/pfd_fft_binder.v formal/pfd_fft_binder_fv.sv
prep -top pfd_fft_binder_fv

[files]
rtl rtl
formal/pfd_fft_binder_fv.sv formal/pfd_fft_binder_fv.sv
