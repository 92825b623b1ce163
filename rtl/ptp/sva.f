rtl/sva/sq_ptp_rx_checker.sv
rtl/sva/sq_ptp_tx_checker.sv
rtl/sva/sq_ptp_engine_checker.sv
rtl/sva/sq_ptp_slave_checker.sv
