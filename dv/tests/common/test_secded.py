"""SECDED encoder/decoder against the code definition in secded_ref."""

import random

import cocotb
from cocotb.triggers import Timer

from secded_ref import COLS, encode
from tb_util import harness_ports, iterations

N_WORDS = iterations(full=40, ci=10)
N_DOUBLE = iterations(full=600, ci=200)


async def settle():
    await Timer(1, unit="ns")


@cocotb.test()
async def test_secded(dut):
    dut = harness_ports(dut, "comb")
    rng = random.Random(1234)
    words = [0, (1 << 64) - 1, 0x5555_5555_5555_5555] + [
        rng.getrandbits(64) for _ in range(N_WORDS)
    ]

    for w in words:
        # encoder
        dut.enc_data_i.value = w
        await settle()
        assert int(dut.enc_check_o.value) == encode(w), f"check bits of {w:#x}"

        code = (encode(w) << 64) | w
        # clean word: no report, data unchanged
        dut.dec_data_i.value = w
        dut.dec_check_i.value = encode(w)
        await settle()
        assert int(dut.dec_data_o.value) == w
        assert int(dut.dec_ce_o.value) == 0 and int(dut.dec_ue_o.value) == 0
        assert int(dut.dec_syndrome_o.value) == 0

        # every single-bit error of the 72-bit code word is corrected
        for b in range(72):
            bad = code ^ (1 << b)
            dut.dec_data_i.value = bad & ((1 << 64) - 1)
            dut.dec_check_i.value = bad >> 64
            await settle()
            exp_syn = COLS[b] if b < 64 else 1 << (b - 64)
            assert int(dut.dec_syndrome_o.value) == exp_syn, f"syndrome bit {b}"
            assert int(dut.dec_data_o.value) == w, f"word {w:#x} bit {b} not corrected"
            assert int(dut.dec_ce_o.value) == 1, f"bit {b}: ce not set"
            assert int(dut.dec_ue_o.value) == 0, f"bit {b}: ue set"

    # a sample of double-bit errors is detected and never miscorrected as single
    for _ in range(N_DOUBLE):
        w = rng.getrandbits(64)
        b1, b2 = rng.sample(range(72), 2)
        bad = ((encode(w) << 64) | w) ^ (1 << b1) ^ (1 << b2)
        dut.dec_data_i.value = bad & ((1 << 64) - 1)
        dut.dec_check_i.value = bad >> 64
        await settle()
        assert int(dut.dec_ue_o.value) == 1, f"double error {b1},{b2} not detected"
        assert int(dut.dec_ce_o.value) == 0, f"double error {b1},{b2} reported as corrected"
