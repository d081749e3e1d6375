-f rtl/common.f
rtl/sch/pfd_sch_estfrm.v
rtl/sch/pfd_sch_jobs.v
rtl/sch/pfd_sch_seq.v
rtl/sch/pfd_sch_buf.v
rtl/sch/pfd_sch.v
