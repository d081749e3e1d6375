rtl/sch/pfd_sch_spectra.v
