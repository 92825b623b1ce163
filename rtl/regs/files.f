+incdir+rtl/regs
rtl/regs/sq_regs_decode.v
rtl/regs/sq_regs_file.v
rtl/regs/sq_regs_read.v
rtl/regs/sq_regs.v
