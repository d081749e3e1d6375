rtl/sch/pfd_sch_seq.v
rtl/sch/pfd_sch_iter.v
rtl/sch/pfd_sch_feed.v
