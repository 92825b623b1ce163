rtl/sva/sq_ptp_port_checker.sv
rtl/sva/sq_xr_arbiter_checker.sv
