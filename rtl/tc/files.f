rtl/tc/sq_tc_ingress.v
