"""Model self-tests: the pure-Python checks and the plant testbench, with no RTL."""

LOOP = ["dv/tb/sq_tb_spi_dac.sv", "dv/tb/sq_tb_plant.sv", "dv/tb/sq_tb_serdes.sv",
        "dv/tb/sq_tb_loop.sv"]
ARGS = ["--timing", "-Wno-ZERODLY", "-Wno-BLKSEQ"]

TESTS = [
    dict(name="model_plant", toplevel="sq_tb_loop",
         sources=LOOP, test_module="test_plant", extra_args=ARGS, seed=4242),
    # the transparent clock checks need no RTL, the plant bench only hosts them
    dict(name="model_tc", toplevel="sq_tb_loop", sources=LOOP, test_module="test_tc",
         extra_args=ARGS, testcase=["tc_model_checks"], seed=4243),
]
