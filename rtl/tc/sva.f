rtl/sva/sq_tc_ingress_checker.sv
