[gold]
read_slang -I rtl/common -G NUM_PORTS=1 --top sq_port_sel rtl/ctrl/sq_port_sel_compare.v rtl/ctrl/sq_port_sel_table.v rtl/ctrl/sq_port_sel_run.v rtl/ctrl/sq_port_sel.v
prep -flatten -top sq_port_sel

[gate]
read_slang -Wno-error=index-oob -Wno-error=range-oob -I rtl/common -G NUM_PORTS=1 --top sq_port_sel rtl/ctrl/sq_port_sel_compare.v rtl/ctrl/sq_port_sel_table.v rtl/ctrl/sq_port_sel_run.v build/eqy_M11/sq_port_sel.v
prep -flatten -top sq_port_sel
setundef -zero

[strategy sat]
use sat
depth 8
