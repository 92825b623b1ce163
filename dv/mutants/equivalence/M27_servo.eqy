[gold]
read_slang -I rtl/common --top sq_servo rtl/servo/sq_spi_dac.v rtl/servo/sq_servo_pi.v rtl/servo/sq_servo_ramp.v rtl/servo/sq_servo_time.v rtl/servo/sq_servo_freq_mem.v rtl/servo/sq_servo_codes.v rtl/servo/sq_servo.v
prep -flatten -top sq_servo

[gate]
read_slang -I rtl/common --top sq_servo rtl/servo/sq_spi_dac.v rtl/servo/sq_servo_pi.v rtl/servo/sq_servo_ramp.v rtl/servo/sq_servo_time.v rtl/servo/sq_servo_freq_mem.v rtl/servo/sq_servo_codes.v build/eqy_M27/sq_servo.v
prep -flatten -top sq_servo

[strategy sat]
use sat
depth 8
