[gold]
read_slang -I rtl/common -G NUM_PORTS=1 --top sq_port_sel rtl/ctrl/sq_port_sel_compare.v rtl/ctrl/sq_port_sel_table.v rtl/ctrl/sq_port_sel_run.v rtl/ctrl/sq_port_sel.v
prep -flatten -top sq_port_sel

[gate]
read_slang -Wno-error=index-oob -Wno-error=range-oob -I rtl/common -G NUM_PORTS=1 --top sq_port_sel rtl/ctrl/sq_port_sel_compare.v rtl/ctrl/sq_port_sel_table.v rtl/ctrl/sq_port_sel_run.v build/eqy_M11/sq_port_sel.v
prep -flatten -top sq_port_sel
setundef -zero

# At one port the Ebest nets of the gold are aliases of the Erbest nets, so
# matching them by name would cut the gate at a net that the gold computes.
[match *]
gold-nomatch *ebest*
gate-nomatch *ebest*
gold-match *

[strategy sat]
use sat
depth 8
