+incdir+rtl/ctrl
rtl/ctrl/sq_port_sel_compare.v
rtl/ctrl/sq_port_sel_table.v
rtl/ctrl/sq_port_sel_run.v
rtl/ctrl/sq_port_sel.v
rtl/ctrl/sq_lock_detect.v
rtl/ctrl/sq_sequencer.v
rtl/ctrl/sq_event_log.v
rtl/ctrl/sq_fault_mgr.v
