rtl/sva/sq_esmc_checker.sv
