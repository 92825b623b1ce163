rtl/sva/sq_port_sel_checker.sv
rtl/sva/sq_port_sel_run_checker.sv
rtl/sva/sq_port_sel_table_checker.sv
rtl/sva/sq_sequencer_checker.sv
rtl/sva/sq_event_log_checker.sv
rtl/sva/sq_lock_detect_checker.sv
