"""SECDED (72,64) codec and memory beat codec against the reference model."""


import cocotb
from cocotb.triggers import Timer

import secded_model as model
from common_bench import bench_random, run_bench, value


def check_model():
    """Check that the model itself corrects every single error and flags sampled doubles."""
    rng = bench_random(5)
    assert len(set(model.COLUMNS)) == 64
    assert all(bin(column).count("1") in (3, 5) for column in model.COLUMNS)
    for _ in range(20):
        data = rng.getrandbits(64)
        code = model.encode(data)
        for position in range(72):
            fixed, _, corrected, bad = model.decode(code ^ (1 << position))
            assert fixed == data and corrected and not bad
        for _ in range(50):
            first, second = rng.sample(range(72), 2)
            _, _, corrected, bad = model.decode(code ^ (1 << first) ^ (1 << second))
            assert bad and not corrected


@cocotb.test()
async def secded_encode(dut):
    """Encoder output matches the model for walking ones and random words."""
    check_model()
    rng = bench_random(1)
    words = [0, (1 << 64) - 1] + [1 << bit for bit in range(64)]
    words += [rng.getrandbits(64) for _ in range(2000)]
    for count, data in enumerate(words):
        dut.data_i.value = data
        await Timer(1, unit="ns")
        got = value(dut.code_o)
        assert got == model.encode(data), f"code {got:#x} for data {data:#x}"
        if count % 500 == 0:
            dut._log.info("encoded %d of %d words", count, len(words))
    dut._log.info("encoder matched %d words", len(words))


@cocotb.test()
async def secded_decode(dut):
    """Every single-bit error is corrected and a sample of double errors is flagged."""
    rng = bench_random(2)
    singles = 0
    doubles = 0
    for trial in range(40):
        data = rng.getrandbits(64)
        code = model.encode(data)
        patterns = [0] + [1 << position for position in range(72)]
        patterns += [(1 << a) | (1 << b) for a, b in (rng.sample(range(72), 2) for _ in range(60))]
        for pattern in patterns:
            received = code ^ pattern
            dut.code_i.value = received
            await Timer(1, unit="ns")
            want_data, want_syndrome, want_corrected, want_bad = model.decode(received)
            got = (value(dut.data_o), value(dut.syndrome_o), value(dut.corrected_o),
                   value(dut.uncorrectable_o))
            assert got == (want_data, want_syndrome, int(want_corrected), int(want_bad)), \
                f"word {received:#x}: got {got}"
            weight = bin(pattern).count("1")
            if weight == 1:
                assert got[0] == data and got[2] == 1 and got[3] == 0, \
                    f"single error at {pattern:#x}"
                singles += 1
            elif weight == 2:
                assert got[2] == 0 and got[3] == 1, f"double error {pattern:#x} not flagged"
                doubles += 1
            else:
                assert got == (data, 0, 0, 0), "clean word reported an error"
        if trial % 10 == 0:
            dut._log.info("trial %d: %d single and %d double errors checked",
                          trial, singles, doubles)
    dut._log.info("decoder: %d single and %d double errors checked", singles, doubles)


@cocotb.test()
async def beat_encode(dut):
    """Beat encoder places the check bytes of all seven granules and zeroes the top byte."""
    rng = bench_random(3)
    for count in range(1000):
        data = rng.getrandbits(448)
        dut.data_i.value = data
        await Timer(1, unit="ns")
        got = value(dut.beat_o)
        assert got == model.encode_beat(data), f"beat {count} differs"
        assert got >> 504 == 0
    dut._log.info("beat encoder matched 1000 beats")


@cocotb.test()
async def beat_decode(dut):
    """Every granule takes single errors at every bit and double errors, alone and together."""
    rng = bench_random(4)
    checked = 0

    async def apply(beat, data, bad_mask):
        nonlocal checked
        dut.beat_i.value = beat
        await Timer(1, unit="ns")
        want = model.decode_beat(beat)
        got = (value(dut.data_o), value(dut.corrected_o), value(dut.uncorrectable_o),
               value(dut.granule_error_o))
        assert got == (want[0], int(want[1]), int(want[2]), want[3]), f"beat {beat:#x}: got {got}"
        assert got[3] == bad_mask, f"granule mask {got[3]:#x}, injected {bad_mask:#x}"
        if bad_mask == 0:
            assert got[0] == data, "corrected data differs from the written data"
        checked += 1

    def code_bits(granule):
        data_bits = list(range(64 * granule, 64 * granule + 64))
        return data_bits + list(range(448 + 8 * granule, 456 + 8 * granule))

    for granule in range(model.GRANULES):
        data = rng.getrandbits(448)
        beat = model.encode_beat(data)
        for position in code_bits(granule):
            await apply(beat ^ (1 << position), data, 0)
        for _ in range(40):
            first, second = rng.sample(code_bits(granule), 2)
            await apply(beat ^ (1 << first) ^ (1 << second), data, 1 << granule)
        dut._log.info("granule %d: single and double errors checked", granule)

    # Errors in several granules at once, and a flipped spare byte that must be ignored
    for _ in range(300):
        data = rng.getrandbits(448)
        beat = model.encode_beat(data)
        bad_mask = 0
        for granule in range(model.GRANULES):
            kind = rng.randrange(3)
            bits = rng.sample(code_bits(granule), kind)
            for position in bits:
                beat ^= 1 << position
            if kind == 2:
                bad_mask |= 1 << granule
        beat ^= rng.getrandbits(8) << 504
        await apply(beat, data, bad_mask)
    dut._log.info("beat decoder checked %d beats", checked)


def test_secded_encoder():
    run_bench("secded_enc", "nsp_secded_72_64_enc", "test_secded", testcase="secded_encode")


def test_secded_decoder():
    run_bench("secded_dec", "nsp_secded_72_64_dec", "test_secded", testcase="secded_decode")


def test_beat_encoder():
    run_bench("beat_enc", "nsp_beat_encode", "test_secded", testcase="beat_encode")


def test_beat_decoder():
    run_bench("beat_dec", "nsp_beat_decode", "test_secded", testcase="beat_decode")
