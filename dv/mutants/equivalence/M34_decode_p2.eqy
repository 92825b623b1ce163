[gold]
read_slang -I rtl/common -I rtl/regs --top sq_regs_decode -G NUM_PORTS=2 rtl/regs/sq_regs_decode.v
prep -flatten -top sq_regs_decode
memory_map

[gate]
read_slang -I rtl/common -I rtl/regs --top sq_regs_decode -G NUM_PORTS=2 build/eqy_M34/sq_regs_decode.v
prep -flatten -top sq_regs_decode
memory_map

[strategy sat]
use sat
depth 8
