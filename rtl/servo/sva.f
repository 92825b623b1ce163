rtl/sva/sq_servo_pi_checker.sv
rtl/sva/sq_servo_ramp_checker.sv
rtl/sva/sq_servo_spi_checker.sv
rtl/sva/sq_servo_checker.sv
rtl/sva/sq_servo_codes_checker.sv
rtl/sva/sq_servo_time_checker.sv
