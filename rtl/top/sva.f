rtl/sva/sq_ptp_port_checker.sv
