rtl/tc/sq_tc_ingress.v
rtl/tc/sq_tc_correct.v
rtl/tc/sq_tc_egress.v
rtl/tc/sq_tc_path.v
rtl/tc/sq_tc.v
