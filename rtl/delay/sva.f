rtl/sva/sq_delay_engine_checker.sv
rtl/sva/sq_delay_div_checker.sv
