# =============================================================================
# tb_ecc.py
# Cocotb tests of the SEC-DED encoders, decoders and match
# =============================================================================

import random
from itertools import combinations

import cocotb
from cocotb.triggers import Timer

from ecc_model import SB_ADDR, SB_LANE, SECDED72, addr_match

SETTLE_NS = 1

# Model, encoder ports and decoder ports of each code
CODES = {
    "secded72": (
        SECDED72,
        ("enc72_data_i", "enc72_code_o"),
        ("dec72_code_i", "dec72_data_o", "dec72_code_o", "dec72_single_o", "dec72_double_o"),
    ),
    "sb_lane": (
        SB_LANE,
        ("lane_enc_data_i", "lane_enc_code_o"),
        (
            "lane_dec_code_i",
            "lane_dec_data_o",
            "lane_dec_code_o",
            "lane_dec_single_o",
            "lane_dec_double_o",
        ),
    ),
    "sb_addr": (
        SB_ADDR,
        ("addr_enc_addr_i", "addr_enc_code_o"),
        (
            "addr_dec_code_i",
            "addr_dec_addr_o",
            "addr_dec_code_o",
            "addr_dec_single_o",
            "addr_dec_double_o",
        ),
    ),
}


async def encode(dut, name, data):
    _, (data_in, code_out), _ = CODES[name]
    getattr(dut, data_in).value = data
    await Timer(SETTLE_NS, unit="ns")
    return int(getattr(dut, code_out).value)


async def decode(dut, name, code):
    _, _, (code_in, data_out, code_out, single_out, double_out) = CODES[name]
    getattr(dut, code_in).value = code
    await Timer(SETTLE_NS, unit="ns")
    return (
        int(getattr(dut, data_out).value),
        int(getattr(dut, code_out).value),
        bool(getattr(dut, single_out).value),
        bool(getattr(dut, double_out).value),
    )


async def check_decode(dut, name, code, label):
    model = CODES[name][0]
    got = await decode(dut, name, code)
    expected = model.decode(code)
    assert got == expected, f"{name} {label}: code {code:x} gave {got}, model {expected}"
    return got


def sample_words(rng, model, count):
    width = model.data_w
    words = [0, (1 << width) - 1]
    if width <= 8:
        return list(range(1 << width))
    return words + [rng.getrandbits(width) for _ in range(count)]


@cocotb.test()
async def encode_and_clean_decode(dut):
    """Encoder output and clean decode against the model on random words."""
    rng = random.Random(1)
    for name, (model, _, _) in CODES.items():
        for data in sample_words(rng, model, 400):
            code = await encode(dut, name, data)
            assert code == model.encode(data), f"{name}: data {data:x} encoded as {code:x}"
            got = await check_decode(dut, name, code, "clean")
            assert got == (data, code, False, False)


@cocotb.test()
async def every_single_error_corrected(dut):
    """Every single-bit error position is corrected and flagged."""
    rng = random.Random(2)
    for name, (model, _, _) in CODES.items():
        for data in sample_words(rng, model, 6)[:8]:
            code = model.encode(data)
            for position in range(model.code_w):
                bad = code ^ (1 << position)
                got = await check_decode(dut, name, bad, f"bit {position}")
                assert got == (data, code, True, False), f"{name} bit {position} not corrected"


@cocotb.test()
async def every_double_error_detected(dut):
    """Every pair of flipped bits is detected and left uncorrected."""
    rng = random.Random(3)
    for name, (model, _, _) in CODES.items():
        data = rng.getrandbits(model.data_w)
        code = model.encode(data)
        for first, second in combinations(range(model.code_w), 2):
            bad = code ^ (1 << first) ^ (1 << second)
            got = await check_decode(dut, name, bad, f"bits {first} {second}")
            assert got[1:] == (bad, False, True), f"{name} bits {first} {second} not detected"


@cocotb.test()
async def triple_errors_follow_model(dut):
    """Three flipped bits decode as the model says, whatever the outcome."""
    rng = random.Random(4)
    for name, (model, _, _) in CODES.items():
        for _ in range(300):
            code = model.encode(rng.getrandbits(model.data_w))
            for position in rng.sample(range(model.code_w), 3):
                code ^= 1 << position
            await check_decode(dut, name, code, "triple")


async def match(dut, stored, probe):
    dut.match_stored_i.value = stored
    dut.match_probe_i.value = probe
    await Timer(SETTLE_NS, unit="ns")
    return bool(dut.match_hit_o.value), bool(dut.match_uncorrectable_o.value)


@cocotb.test()
async def address_match_distance(dut):
    """Stored words at distance 0 to 6 from an encoded probe address."""
    rng = random.Random(5)
    width = SB_ADDR.code_w
    counts = {0: 0, 1: 0, 2: 0, 3: 0}
    for _ in range(60):
        address = rng.getrandbits(SB_ADDR.data_w)
        probe = await encode(dut, "sb_addr", address)
        stored_clean = SB_ADDR.encode(address)
        assert probe == stored_clean

        # Every single upset, and a sample of larger ones
        patterns = [0] + [1 << position for position in range(width)]
        for distance in range(2, 7):
            for _ in range(8):
                pattern = 0
                for position in rng.sample(range(width), distance):
                    pattern |= 1 << position
                patterns.append(pattern)

        for pattern in patterns:
            stored = stored_clean ^ pattern
            got = await match(dut, stored, probe)
            expected = addr_match(stored, probe)
            assert got == expected, f"stored {stored:x} probe {probe:x}: {got}, model {expected}"
            distance = min(bin(pattern).count("1"), 3)
            counts[distance] += 1

        # A different address, clean or with one upset, never hits
        other = rng.getrandbits(SB_ADDR.data_w)
        if other != address:
            stored = SB_ADDR.encode(other) ^ (1 << rng.randrange(width))
            got = await match(dut, stored, probe)
            assert got == addr_match(stored, probe)
            assert not got[0], f"address {other:x} hit probe {address:x}"

    assert all(counts.values()), f"distance classes not all reached: {counts}"
