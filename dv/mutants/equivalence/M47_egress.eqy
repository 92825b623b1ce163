[gold]
read_slang -I rtl/common --top sq_tc_egress rtl/tc/sq_tc_correct.v rtl/tc/sq_tc_egress.v
prep -flatten -top sq_tc_egress
memory_map

[gate]
read_slang -I rtl/common --top sq_tc_egress rtl/tc/sq_tc_correct.v build/eqy_M47/sq_tc_egress.v
prep -flatten -top sq_tc_egress
memory_map

[strategy sat]
use sat
depth 8
