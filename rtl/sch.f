-f rtl/common.f
rtl/sch/pfd_sch_estfrm.v
rtl/sch/pfd_sch_jobs.v
rtl/sch/pfd_sch_iter.v
rtl/sch/pfd_sch_feed.v
rtl/sch/pfd_sch_seq.v
rtl/sch/pfd_sch_spectra.v
rtl/sch/pfd_sch_ybuf.v
rtl/sch/pfd_sch_soft.v
rtl/sch/pfd_sch_buf.v
rtl/sch/pfd_sch.v
