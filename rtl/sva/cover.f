rtl/sva/sq_ptp_engine_cover.sv
rtl/sva/sq_mac_cover.sv
rtl/sva/sq_tod_cover.sv
rtl/sva/sq_regs_cover.sv
rtl/sva/sq_fault_mgr_cover.sv
rtl/sva/sq_port_sel_cover.sv
rtl/sva/sq_ptp_top_cover.sv
rtl/sva/sq_esmc_cover.sv
rtl/sva/sq_tc_cover.sv
rtl/sva/sq_ptp_slave_cover.sv
