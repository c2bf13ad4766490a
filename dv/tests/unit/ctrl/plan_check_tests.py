"""Commit checks of the final and extent plan entries"""

import cocotb

from ctrl_tests import (STATUS_BLOCKED, STATUS_PENDING, Harness, setup, start_clock,
                        write_entry)


def plan_entry(max_row, low_level1, low_level2, ratio=0x8000):
    return ratio | (max_row << 16) | (low_level1 << 29) | (low_level2 << 42)


@cocotb.test()
async def final_entry_check(dut):
    """A commit that enables a beam is refused unless the final entry holds D - 1, D/2 and D/2."""
    harness = await setup(dut)
    apb = harness.apb
    mode = await apb.reg_read("MODE")
    channels = 1 << ((mode >> 4) & 0xF)
    delay = 1 << ((mode >> 8) & 0xF)
    final = channels - 2
    dut._log.info("mode %#x: final entry %d, D = %d", mode, final, delay)

    # Commit the reset plan with no beam enabled
    await harness.commit(16)
    dut._log.info("reset plan committed with every beam off")

    # Refuse the reset plan and every wrong field once a beam is enabled
    await apb.reg_write("BEAM_ENABLE0", 1)
    wrong = [None,
             plan_entry(delay - 2, delay // 2, delay // 2),
             plan_entry(delay - 1, delay // 2 - 1, delay // 2),
             plan_entry(delay - 1, delay // 2, 0),
             plan_entry(delay - 1, 0, 0)]
    for entry in wrong:
        if entry is not None:
            await write_entry(apb, 0, final, entry)
        await apb.reg_write("CONTROL", 1, expect_error=True)
        status = await apb.reg_read("STATUS")
        assert not status & STATUS_PENDING, f"refused commit left STATUS {status:#x} pending"
        dut._log.info("commit refused with final entry %s", "of the reset plan" if entry is None
                      else f"{entry:#x}")

    # Apply the commit once the final entry is right
    await write_entry(apb, 0, final, plan_entry(delay - 1, delay // 2, delay // 2))
    await harness.commit(32)
    dut._log.info("commit applied with max_row D - 1 and low rows D/2")


# Tail words and pointer words per level of the reduced build's near history
NEAR_TAIL_WORDS = (1 << 15, 3 << 13, 3 << 13)
NEAR_POINTER_WORDS = (1 << 14, 3 << 12, 3 << 12)
EXTENT_TAIL_BITS = 22
EXTENT_POINTER_BITS = 20


def extent_entry(tail_words, pointer_words):
    fields = [(words, EXTENT_TAIL_BITS) for words in tail_words]
    fields += [(words, EXTENT_POINTER_BITS) for words in pointer_words]
    entry = 0
    position = 0
    for words, width in fields:
        entry |= words << position
        position += width
    return entry


@cocotb.test()
async def extent_check(dut):
    """A commit that enables a beam is refused when the extent entry gives any level more tail
    or pointer words than a beam's share of the near history, and taken at the shares. Two
    configured beams halve every share."""
    harness = await setup(dut)
    apb = harness.apb
    await harness.commit(16)
    await apb.reg_write("BEAM_ENABLE0", 1)
    await harness.load_final_entry()
    mode = await apb.reg_read("MODE")
    extent = (1 << ((mode >> 4) & 0xF)) - 1
    dut._log.info("mode %#x: extent entry %d", mode, extent)

    # Refuse one word above the share in each field, for one beam and for two
    for beams_log2 in (1, 0):
        await apb.reg_write("MODE", mode & ~0xF | beams_log2)
        tails = [words >> beams_log2 for words in NEAR_TAIL_WORDS]
        pointers = [words >> beams_log2 for words in NEAR_POINTER_WORDS]
        for field in range(6):
            over_tails = [words + (field == level) for level, words in enumerate(tails)]
            over_pointers = [words + (field == 3 + level) for level, words in enumerate(pointers)]
            await write_entry(apb, 0, extent, extent_entry(over_tails, over_pointers))
            await apb.reg_write("CONTROL", 1, expect_error=True)
            status = await apb.reg_read("STATUS")
            assert not status & STATUS_PENDING, \
                f"commit with extent field {field} over the share left STATUS {status:#x} pending"
        dut._log.info("%d beams: each extent field one word over its share refused",
                      1 << beams_log2)

    # Take the commit with every field at a beam's share, with two beams and then one. The
    # second commit uses plan bank 1, because bank 0 is busy once a beam runs on it.
    for grain, beams_log2, bank in ((32, 1, 0), (48, 0, 1)):
        await apb.reg_write("MODE", mode & ~0xF & ~(1 << 16) | beams_log2 | bank << 16)
        await harness.load_final_entry()
        tails = [words >> beams_log2 for words in NEAR_TAIL_WORDS]
        pointers = [words >> beams_log2 for words in NEAR_POINTER_WORDS]
        await write_entry(apb, bank, extent, extent_entry(tails, pointers))
        await harness.commit(grain, load_plan=False)
        dut._log.info("%d beams: commit applied with every extent field at its share",
                      1 << beams_log2)


BLOCKED_POLLS = 5000

# Modes of the full build as BEAMS_LOG2, CHANNELS_LOG2 and DELAY_LOG2, and whether the boxcar's
# 2^18 level-0 state records hold beams x D
FULL_BUILD_MODES = [(8, 10, 12, False), (7, 10, 12, False), (6, 12, 12, True), (6, 10, 12, True),
                    (8, 10, 10, True)]


@cocotb.test()
async def record_rule(dut):
    """On the full build a commit is refused when beams x D exceeds the boxcar's level-0 state
    records, whatever the beams enabled, and taken when it fits."""
    harness = Harness(dut)
    start_clock(dut)
    dut.rst_ni.value = 0
    await harness.reset()
    await harness.wait_init(limit=200_000)
    apb = harness.apb
    for number, (beams_log2, channels_log2, delay_log2, fits) in enumerate(FULL_BUILD_MODES):
        mode = beams_log2 | channels_log2 << 4 | delay_log2 << 8
        await apb.reg_write("MODE", mode)
        await apb.reg_write("CONTROL", 1, expect_error=not fits)
        status = await apb.reg_read("STATUS")
        assert bool(status & STATUS_PENDING) == fits, \
            f"mode {mode:#x}: STATUS {status:#x}, the records {'fit' if fits else 'do not fit'}"
        dut._log.info("%d beams, %d channels, D = %d: commit %s", 1 << beams_log2,
                      1 << channels_log2, 1 << delay_log2, "taken" if fits else "refused")
        if fits:
            # Wait for the copy of the host mask, which blocks a commit of a new channel count
            for _ in range(BLOCKED_POLLS):
                if not status & STATUS_BLOCKED:
                    break
                status = await apb.reg_read("STATUS")
            await harness.frame_tick(16 * (number + 1))
            status = await apb.reg_read("STATUS")
            assert not status & STATUS_PENDING, f"commit still pending, STATUS {status:#x}"
