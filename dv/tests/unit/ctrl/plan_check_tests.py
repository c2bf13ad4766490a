"""Commit check of the final plan entry"""

import cocotb

from ctrl_tests import STATUS_PENDING, setup, write_entry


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
