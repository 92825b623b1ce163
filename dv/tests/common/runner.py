"""Common library tests."""

import os

# The macro build fails, rather than skips, when the PDK is missing.
SRAM_MODELS = os.path.join(os.environ.get("PDK_ROOT", ""), "ihp-sg13g2", "libs.ref", "sg13g2_sram", "verilog")

TESTS = [
    dict(
        name="common_wrappers",
        toplevel="sq_common_harness",
        sources=["dv/tests/common/sq_common_harness.v"],
        filelists=["rtl/common/files.f", "rtl/common/sva.f"],
        test_module="test_common",
        seed=1588,
    ),
    dict(
        name="common_reset_orders",
        toplevel="sq_common_harness",
        sources=["dv/tests/common/sq_common_harness.v"],
        filelists=["rtl/common/files.f", "rtl/common/sva.f"],
        test_module="test_common_resets",
        seed=1588,
    ),
    dict(
        name="common_ram_macros",
        toplevel="sq_ram_macro_harness",
        sources=[
            os.path.join(SRAM_MODELS, "RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v"),
            os.path.join(SRAM_MODELS, "RM_IHPSG13_2P_1024x16_c2_bm_bist.v"),
            os.path.join(SRAM_MODELS, "RM_IHPSG13_2P_1024x32_c2_bm_bist.v"),
            "rtl/common/sq_ram_2p.v",
            "rtl/sva/sq_ram_2p_checker.sv",
            "dv/tests/common/sq_ram_macro_harness.v",
        ],
        test_module="test_ram_macros",
        extra_args=["+define+SQ_SRAM_MACROS", "+define+FUNCTIONAL"],
        seed=1588,
    ),
    dict(
        name="common_ram_macros_1024x16",
        toplevel="sq_ram_macro_harness",
        sources=[
            os.path.join(SRAM_MODELS, "RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v"),
            os.path.join(SRAM_MODELS, "RM_IHPSG13_2P_1024x16_c2_bm_bist.v"),
            os.path.join(SRAM_MODELS, "RM_IHPSG13_2P_1024x32_c2_bm_bist.v"),
            "rtl/common/sq_ram_2p.v",
            "rtl/sva/sq_ram_2p_checker.sv",
            "dv/tests/common/sq_ram_macro_harness.v",
        ],
        parameters={"SINGLE_WIDTH": 16},
        test_module="test_ram_macros",
        extra_args=["+define+SQ_SRAM_MACROS", "+define+FUNCTIONAL"],
        seed=1588,
    ),
]
