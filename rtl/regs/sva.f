rtl/sva/sq_regs_checker.sv
rtl/sva/sq_regs_file_checker.sv
