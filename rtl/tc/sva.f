rtl/sva/sq_tc_ingress_checker.sv
rtl/sva/sq_tc_checker.sv
