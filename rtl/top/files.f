rtl/top/sq_xr_arbiter.v
rtl/top/sq_ptp_port.v
rtl/top/sq_ptp_top.v
