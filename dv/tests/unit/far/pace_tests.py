"""Far engine against a sink at the boxcar's pace, with and without the item buffer"""

from collections import Counter

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from far_model import FarScenario
from far_tests import Bench
from nspmodel.budget import boxcar_row_cycles, estimate, top_plan
from nsptb.svpackage import nsp_pkg

PKG = nsp_pkg()
CHANNELS = 1024
GRAINS = 5
ROW_DEPTH = 256
BLOCKED_LIMIT = 0.10
HEADER_BIT = PKG.widths["row_beat_t"] - 1


def sink_scale(plan):
    """Scale of the boxcar's row costs that gives the sink the top size's balance.

    At the top size the budget estimator gives the boxcar's rows slightly fewer cycles than the
    far engine's items. A reduced size has relatively more rows, so the costs are scaled until
    the sink's cycles per grain period stand to the far engine's as they do at the top size.
    """
    top = estimate(top_plan()).unit_cycles()
    here = estimate(plan).unit_cycles()
    return top["boxcar"] / top["far_items"] * here["far_items"] / here["boxcar"]


class BoxcarPace(Bench):
    """The far bench with a sink that queues up to 256 beats, as the boxcar's row queue does,
    and takes each row from the queue at the boxcar's scaled row cost."""

    def __init__(self, dut, scenario, scale, **options):
        super().__init__(dut, scenario, **options)
        self.scale = scale
        far = dut.u_far if hasattr(dut, "u_items") else dut
        self.far_valid = far.out_valid_o
        self.far_ready = far.out_ready_i
        self.far_room = far.out_room
        self.far_data = far.out_data_o
        self.far_level = 0
        self.by_level = Counter()
        self.first = None
        self.last = None
        self.refused = 0
        self.blocked = 0
        self.at_last = (0, 0, {})

    async def _output(self):
        dut = self.dut
        queue = []
        level = 0
        free_at = 0.0
        while True:
            await FallingEdge(dut.clk_i)
            cycle = self.clock.cycle

            # Take the queue's head once the row before it has had its cycles
            if queue and free_at <= cycle:
                beat = queue.pop(0)
                if beat["is_header"]:
                    level = beat["header"]["level"]
                    free_at = max(free_at, cycle) + 1
                else:
                    free_at = max(free_at, cycle) + boxcar_row_cycles(level) * self.scale
                if not beat["is_header"] and beat["last"]:
                    self.retired = (self.retired + 1) % (1 << PKG.constants["RetireCountW"])
            dut.out_ready_i.value = int(len(queue) < ROW_DEPTH)
            dut.boxcar_retired_i.value = self.retired
            await ReadOnly()
            if dut.out_valid_o.value == 1 and dut.out_ready_i.value == 1:
                beat = PKG.decode("row_beat_t", int(dut.out_data_o.value))
                queue.append(beat)
                self.received.append(beat)
                self.watchdog.progress("output")

            # Count the cycles in which a beat is refused, and those in which the far engine's
            # output queue is full as well, so that its final stage cannot go on. Blocked cycles
            # are kept by the level of the far engine's waiting item and the sink's item.
            if self.far_valid.value == 1:
                value = int(self.far_data.value)
                if value >> HEADER_BIT:
                    self.far_level = PKG.decode("row_beat_t", value)["header"]["level"]
                if self.far_ready.value == 1:
                    self.first = cycle if self.first is None else self.first
                    self.last = cycle
                    self.at_last = (self.refused, self.blocked, dict(self.by_level))
                elif self.first is not None:
                    self.refused += 1
                    if self.far_room.value == 0:
                        self.blocked += 1
                        self.by_level[(self.far_level, level)] += 1

    def share(self):
        """Cycles with the far engine's final stage held up, from its first beat to its last."""
        return self.at_last[1] / (self.last - self.first + 1)


async def far_pace(dut):
    scenario = FarScenario(CHANNELS, CHANNELS, beams=2, grains=GRAINS, far_shift=0x07050301,
                           seed=61)
    scale = sink_scale(scenario.plan)
    bench = BoxcarPace(dut, scenario, scale, req_ready=1.0, idle_limit=40000)
    await bench.start(0x07050301)
    dut._log.info("%d items at %d channels, D = %d, sink row costs scaled by %.3f",
                  len(scenario.items), CHANNELS, CHANNELS, scale)
    await bench.drive(scenario.items)
    expected_beats = sum(len(item["far"]) + 1 for item in scenario.items)
    await bench.watchdog.wait_for(lambda: len(bench.received) >= expected_beats, "all beats")
    bench.check(scenario.items)
    window = bench.last - bench.first + 1
    refused, blocked, by_level = bench.at_last
    dut._log.info("far engine: %d cycles from its first beat to its last, a beat refused in %d "
                  "(%.1f%%), its output queue full and refused in %d (%.1f%%)", window, refused,
                  100.0 * refused / window, blocked, 100.0 * blocked / window)
    for (far_level, sink_level), cycles in sorted(by_level.items()):
        dut._log.info("blocked with a level-%d item waiting and the sink on a level-%d item: %d "
                      "cycles (%.1f%%)", far_level, sink_level, cycles, 100.0 * cycles / window)
    return bench.share()


@cocotb.test()
async def boxcar_pace_direct(dut):
    """The far engine with only the sink's row queue after it, for reference."""
    share = await far_pace(dut)
    assert share > 0.0, "the sink never held the far engine back, so the case shows nothing"


@cocotb.test()
async def boxcar_pace_buffered(dut):
    """The far engine behind the item buffer waits for the sink in under 10% of its cycles."""
    share = await far_pace(dut)
    assert share < BLOCKED_LIMIT, f"far engine blocked in {100.0 * share:.1f}% of its cycles"
