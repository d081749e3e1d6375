-f rtl/common.f
rtl/ic/pfd_ic_resid.v
rtl/ic/pfd_ic_comb.v
rtl/ic/pfd_ic_bias.v
rtl/ic/pfd_ic.v
