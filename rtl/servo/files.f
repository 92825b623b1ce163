rtl/servo/sq_spi_dac.v
rtl/servo/sq_servo_pi.v
rtl/servo/sq_servo_ramp.v
rtl/servo/sq_servo_time.v
rtl/servo/sq_servo_freq_mem.v
rtl/servo/sq_servo_codes.v
rtl/servo/sq_servo.v
