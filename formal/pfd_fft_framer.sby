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
read_slang -I rtl/include --top pfd_fft_framer_fv rtl/fft/pfd_fft_framer.v formal/pfd_fft_framer_fv.sv
prep -top pfd_fft_framer_fv

[files]
rtl rtl
formal/pfd_fft_framer_fv.sv formal/pfd_fft_framer_fv.sv
