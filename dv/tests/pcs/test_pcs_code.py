"""Encoder and decoder against the Clause 36 table.

The encoder sees all 256 data and 12 special groups in both columns, and the
decoder every 10-bit pattern.
"""

import itertools
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sqmodel import code8b10b as m  # noqa: E402

# full code groups typed from Tables 36-1 and 36-2, independent of the
# sub-block construction in the model
SPOT = {
    (0x00, False, 0): "1001110100", (0x00, False, 1): "0110001011",
    (0xB5, False, 0): "1010101010", (0xB5, False, 1): "1010101010",
    (0x50, False, 0): "0110110101", (0x50, False, 1): "1001000101",
    (0xC5, False, 0): "1010010110", (0xC5, False, 1): "1010010110",
    (0x42, False, 0): "1011010101", (0x42, False, 1): "0100100101",
    (0x63, False, 0): "1100011100", (0x63, False, 1): "1100010011",
    (0xE7, False, 0): "1110001110", (0xE7, False, 1): "0001110001",
    (0xF1, False, 0): "1000110111", (0xF1, False, 1): "1000110001",
    (0xEB, False, 0): "1101001110", (0xEB, False, 1): "1101001000",
    (0xFF, False, 0): "1010110001", (0xFF, False, 1): "0101001110",
    (0xBC, True, 0): "0011111010", (0xBC, True, 1): "1100000101",
    (0x3C, True, 0): "0011111001", (0x3C, True, 1): "1100000110",
    (0xFC, True, 0): "0011111000", (0xFC, True, 1): "1100000111",
    (0xF7, True, 0): "1110101000", (0xF7, True, 1): "0001010111",
    (0xFB, True, 0): "1101101000", (0xFB, True, 1): "0010010111",
    (0xFD, True, 0): "1011101000", (0xFD, True, 1): "0100010111",
    (0xFE, True, 0): "0111101000", (0xFE, True, 1): "1000010111",
}


def test_model_table():
    """Properties of the typed-in table that any 8b/10b table must have."""
    assert len(m.TABLE) == 2 * (256 + 12)
    for key, code in SPOT.items():
        assert m.TABLE[key][0] == code, f"model table differs at {key}"
    for (octet, is_k, rd), (code, rd_out) in m.TABLE.items():
        d = m.disparity(code)
        assert d in (0, 2, -2)
        if d == 2:
            assert rd == 0 and rd_out == 1
        if d == -2:
            assert rd == 1 and rd_out == 0
        if d == 0:
            assert rd_out == rd
        assert max(len(list(run)) for _, run in itertools.groupby(code)) <= 5
        comma = code[:7] in ("0011111", "1100000")
        assert comma == (is_k and octet in (0x3C, 0xBC, 0xFC)), hex(octet)
    # no code group is in both tables under different meanings
    seen = {}
    for (octet, is_k, rd), (code, _) in m.TABLE.items():
        assert seen.setdefault(code, (octet, is_k)) == (octet, is_k)


@cocotb.test()
async def encoder_full_table(dut):
    test_model_table()
    checked = 0
    for rd in (0, 1):
        for is_k in (False, True):
            for octet in range(256):
                dut.enc_octet.value = octet
                dut.enc_is_k.value = int(is_k)
                dut.enc_rd_in.value = rd
                await Timer(1, "ns")
                key = (octet, is_k, rd)
                if key in m.TABLE:
                    code, rd_out = m.TABLE[key]
                    got = m.int_to_code(int(dut.enc_code.value))
                    assert got == code, f"{key}: got {got}, want {code}"
                    assert int(dut.enc_rd_out.value) == rd_out, f"{key}: rd_out"
                    assert int(dut.enc_k_invalid.value) == 0
                    checked += 1
                else:
                    assert int(dut.enc_k_invalid.value) == 1, f"{key}: not flagged"
    assert checked == 536


K28_5_FORMS = (m.code_to_int("0011111010"), m.code_to_int("1100000101"))


@cocotb.test()
async def decoder_all_codes(dut):
    valid_count = [0, 0]
    for value in range(1024):
        dut.dec_code.value = value
        await Timer(1, "ns")
        code = m.int_to_code(value)
        for rd, name in ((0, "valid_neg"), (1, "valid_pos")):
            want = (code, rd) in m.DECODE_CODES
            got = int(getattr(dut, "dec_" + name).value)
            assert got == int(want), f"{code} {name}: got {got}"
            if want:
                valid_count[rd] += 1
                octet, is_k = m.DECODE_CODES[(code, rd)]
                assert int(dut.dec_octet.value) == octet, f"{code}: octet"
                assert int(dut.dec_is_k.value) == int(is_k), f"{code}: is_k"
        # running disparity after the group, from either starting value
        forced = int(dut.dec_rd_forced.value)
        value_out = int(dut.dec_rd_forced_value.value)
        for rd in (0, 1):
            got = value_out if forced else rd
            assert got == m.rd_after(value, rd), f"{code}: rd from {rd}"
        assert int(dut.dec_comma.value) == int(m.is_comma(value)), f"{code}: comma"
        for form, name in zip(K28_5_FORMS, ("near_k28_5_neg", "near_k28_5_pos")):
            near = bin(value ^ form).count("1") <= 1
            assert int(getattr(dut, "dec_" + name).value) == int(near), f"{code}: {name}"
    assert valid_count == [268, 268]
