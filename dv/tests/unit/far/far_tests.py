"""nsp_fdmt_far unit tests"""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from far_model import NEAR_STAGES, FarScenario
from nspmodel.budget import FAR_SHAPES, far_traffic
from nspmodel.errlog import far_word_span, pair_word_span, window_span
from nspmodel.plan import compute_plan, plan_entries, replace_ratios
from nsptb.clocking import ClockReset, Watchdog, value_of
from nsptb.ramfault import WrapperWord
from nsptb.svpackage import nsp_pkg, nsp_reg_pkg

PKG = nsp_pkg()
REG = nsp_reg_pkg()
BEAM_RUN = PKG.constants["BeamRun"]
COUNT_SATURATED = REG.constants["CountSaturated"]
POISON = PKG.constants["MemPoison"]
OKAY = PKG.constants["MemOkay"]
CONFIG_W = PKG.widths["config_t"]
DATA_MASK = (1 << 448) - 1


class MemoryClient:
    """The far client side of nsp_mem: sparse beats, in-order reads and write responses."""

    def __init__(self, bench, seed, poison_writes=(), fail_writes=(), read_latency=None,
                 poison_reads=None):
        self.bench = bench
        self.rng = random.Random(seed)
        self.read_latency = read_latency
        self.store = {}
        self.poisoned = set()
        self.poison_writes = set(poison_writes)
        self.poison_reads = poison_reads or (lambda request, address: False)
        self.fail_writes = set(fail_writes)
        self.failed = set()
        self.failed_responses = 0
        self.failed_reads = 0
        self.pending_writes = []
        self.unanswered = {}
        self.reads = []
        self.stats = {}
        self.barrier_faults = 0

    def item_stats(self, request):
        key = (request["beam"], request["level"], request["grain"])
        return self.stats.setdefault(key, {"read_beats": 0, "reads": 0, "write_beats": 0,
                                           "stale_beats": 0, "poisoned_beats": 0})

    def accept(self, request, cycle):
        stats = self.item_stats(request)
        if request["write"]:
            self.pending_writes.append(request)
            stats["write_beats"] += request["beats"]
        else:
            stats["reads"] += 1
            stats["read_beats"] += request["beats"]
            for beat in range(request["beats"]):
                address = request["beat_addr"] + beat
                if self.unanswered.get(address, 0) and not request["stale"]:
                    self.barrier_faults += 1
            delay = self.read_latency or self.rng.randrange(50, 301)
            ready_at = max(cycle + delay, self.reads[-1][0] if self.reads else 0)
            beats = []
            for beat in range(request["beats"]):
                address = request["beat_addr"] + beat
                if request["stale"]:
                    data = self.rng.getrandbits(448)
                    status = OKAY
                    stats["stale_beats"] += 1
                else:
                    data = self.store.get(address)
                    poisoned = address in self.poisoned or self.poison_reads(request, address)
                    status = POISON if poisoned else OKAY
                    stats["poisoned_beats"] += int(status == POISON)
                    if data is None and address in self.failed:
                        data = self.rng.getrandbits(448)
                        self.failed_reads += 1
                    elif data is None:
                        data = self.rng.getrandbits(448)
                        self.bench.unwritten_reads += 1
                        self.bench.dut._log.warning("read of never-written beat %#x by %s",
                                                    address, request)
                beats.append((data, status, int(beat == request["beats"] - 1)))
            self.reads.append((ready_at, beats))

    def reset(self):
        """Forget every request in flight, as nsp_mem does in reset."""
        self.pending_writes.clear()
        self.unanswered.clear()
        self.reads.clear()
        self.bench.responses.clear()

    def write_data(self, data, cycle):
        request = self.pending_writes.pop(0)
        address = request["beat_addr"]
        self.unanswered[address] = self.unanswered.get(address, 0) + 1
        self.bench.responses.append((cycle + self.rng.randrange(20, 120), address,
                                     data & DATA_MASK, request))


class Bench:
    def __init__(self, dut, scenario, seed=1, out_ready=1.0, req_ready=0.8, poison_writes=(),
                 fail_writes=(), error_ready=1.0, idle_limit=4000, read_latency=None,
                 throttle=1.0, poison_reads=None):
        self.dut = dut
        self.scenario = scenario
        self.rng = random.Random(seed)
        self.clock = ClockReset(dut)
        self.watchdog = Watchdog(self.clock, idle_limit=idle_limit, cycle_limit=3_000_000)
        self.memory = MemoryClient(self, seed, poison_writes, fail_writes, read_latency,
                                   poison_reads)
        self.throttle = throttle
        self.error_ready = error_ready
        self.header_cycles = []
        self.row_spans = []
        self.out_ready = out_ready
        self.req_ready = req_ready
        self.received = []
        self.retired = 0
        self.errors = []
        self.responses = []
        self.unwritten_reads = 0
        self.waiting_request = None
        self.entries = plan_entries(scenario.plan)

    def config(self):
        plan = self.scenario.plan
        stride = ((plan.region_beats * 64 + 4095) // 4096) * 4096
        fields = {"beams_log2": 2, "channels_log2": plan.channels.bit_length() - 1,
                  "delay_log2": plan.delay.bit_length() - 1, "plan_bank": 1,
                  "far_shift": self.far_shift, "beam_stride": stride}
        word = PKG.encode("config_t", fields)
        return sum(word << (CONFIG_W * epoch) for epoch in range(4))

    async def start(self, far_shift=0, first_beat=None):
        dut = self.dut
        self.far_shift = far_shift
        for name in ("in_valid_i", "in_data_i", "out_ready_i", "plan_ready_i", "plan_data_i",
                     "req_ready_i", "write_ready_i", "read_valid_i", "read_i",
                     "response_valid_i", "response_i", "counter_read_i", "error_ready_i",
                     "init_i", "scrub_req_i", "boxcar_retired_i"):
            getattr(dut, name).value = 0
        dut.config_i.value = self.config()
        self.clock.start()
        self.watchdog.start()
        await self.clock.cycles(5)
        await self.clock.release_reset()
        if first_beat is not None:
            dut.in_valid_i.value = 1
            dut.in_data_i.value = PKG.encode("row_beat_t", first_beat)
        await self.initialize()
        for task in (self._plan, self._memory, self._output, self._errors):
            cocotb.start_soon(task())

    # Pulse init_i and hold off every port until the stage buffers are written
    async def initialize(self):
        dut = self.dut
        await self.clock.falling()
        dut.init_i.value = 1
        await self.clock.falling()
        dut.init_i.value = 0
        while True:
            await ReadOnly()
            if value_of(dut.init_done_o) == 1:
                break
            assert dut.in_ready_o.value == 0, "input accepted before the stage buffers are ready"
            await FallingEdge(dut.clk_i)
        self.first_taken = dut.in_valid_i.value == 1 and dut.in_ready_o.value == 1
        self.watchdog.progress("init")
        dut._log.info("stage buffers initialized at cycle %d", self.clock.cycle)

    async def _plan(self):
        dut = self.dut
        due = []
        while True:
            await FallingEdge(dut.clk_i)
            dut.plan_ready_i.value = 1
            due = [(count - 1, index) for count, index in due]
            for count, index in due:
                if count == 0:
                    dut.plan_data_i.value = self.entries[index]
            due = [(count, index) for count, index in due if count > 0]
            await ReadOnly()
            raw = int(dut.plan_read_o.value)
            valid = raw >> (REG.widths["plan_read_t"] - 1)
            index = raw & ((1 << PKG.constants["PlanIndexW"]) - 1)
            bank = (raw >> PKG.constants["PlanIndexW"]) & 1
            if valid:
                assert bank == 1, "plan read from the wrong bank"
                due.append((3, index))

    async def _memory(self):
        dut = self.dut
        memory = self.memory
        while True:
            await FallingEdge(dut.clk_i)
            cycle = self.clock.cycle
            dut.req_ready_i.value = int(self.rng.random() < self.req_ready)
            dut.write_ready_i.value = int(self.rng.random() < self.req_ready)
            dut.response_valid_i.value = 0
            if self.responses and self.responses[0][0] <= cycle:
                _, address, data, request = self.responses.pop(0)
                key = (request["beam"], request["level"], request["grain"], address)
                okay = int(key not in memory.fail_writes)
                if okay:
                    memory.store[address] = data
                else:
                    memory.failed.add(address)
                    memory.failed_responses += 1
                    self.dut._log.info("write of beat %#x of grain %d fails", address,
                                       request["grain"])
                memory.unanswered[address] -= 1
                if key in memory.poison_writes:
                    memory.poisoned.add(address)
                    self.dut._log.info("poisoned beat %#x of grain %d", address,
                                       request["grain"])
                else:
                    memory.poisoned.discard(address)
                dut.response_valid_i.value = 1
                dut.response_i.value = okay
            # Let a throttled port move one beat with probability throttle, a read before a write
            throttled = self.throttle < 1.0
            port_free = not throttled or self.rng.random() < self.throttle
            if not port_free:
                dut.write_ready_i.value = 0
            offer = None
            if port_free and memory.reads and memory.reads[0][0] <= cycle:
                if throttled:
                    dut.write_ready_i.value = 0
                offer = memory.reads[0][1][0]
                data, status, last = offer
                dut.read_valid_i.value = 1
                dut.read_i.value = PKG.encode("mem_read_t", {"data": data, "status": status,
                                                             "last": last})
            else:
                dut.read_valid_i.value = 0
            await ReadOnly()
            if offer is not None and dut.read_ready_o.value == 1:
                memory.reads[0][1].pop(0)
                if not memory.reads[0][1]:
                    memory.reads.pop(0)
            # Check that a request waiting for req_ready_i stays valid and unchanged
            offered = int(dut.req_o.value) if dut.req_valid_o.value == 1 else None
            if self.waiting_request is not None:
                assert offered == self.waiting_request, (
                    f"cycle {cycle}: request {PKG.decode('mem_request_t', self.waiting_request)} "
                    f"changed or dropped before req_ready_i")
            self.waiting_request = offered if dut.req_ready_i.value == 0 else None
            if dut.req_valid_o.value == 1 and dut.req_ready_i.value == 1:
                request = PKG.decode("mem_request_t", int(dut.req_o.value))
                assert request["client"] == 0 and request["search"] == 1
                memory.accept(request, cycle)
            if dut.write_valid_o.value == 1 and dut.write_ready_i.value == 1:
                beat = PKG.decode("mem_write_t", int(dut.write_o.value))
                assert beat["last"] == 1
                memory.write_data(beat["data"], cycle)

    async def _output(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            dut.out_ready_i.value = int(self.rng.random() < self.out_ready)
            if self.clock.in_reset:
                self.retired = 0
            dut.boxcar_retired_i.value = self.retired
            await ReadOnly()
            if dut.out_valid_o.value == 1 and dut.out_ready_i.value == 1:
                beat = PKG.decode("row_beat_t", int(dut.out_data_o.value))
                if beat["is_header"]:
                    self.header_cycles.append(self.clock.cycle)
                elif self.received and self.received[-1]["is_header"]:
                    self.row_spans.append([self.clock.cycle, self.clock.cycle])
                elif self.row_spans:
                    self.row_spans[-1][1] = self.clock.cycle
                self.received.append(beat)
                self.watchdog.progress("output")

                # Retire each item at its last row, as a boxcar with no memory traffic would
                if not beat["is_header"] and beat["last"]:
                    self.retired = (self.retired + 1) % (1 << PKG.constants["RetireCountW"])

    async def _errors(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            dut.error_ready_i.value = int(self.rng.random() < self.error_ready)
            await ReadOnly()
            if dut.error_valid_o.value == 1 and dut.error_ready_i.value == 1:
                event = PKG.decode("error_event_t", int(dut.error_o.value))
                event["span"] = int(dut.error_span_o.value)
                self.errors.append(event)

    async def drive(self, items, skip_header=False):
        dut = self.dut
        for index, item in enumerate(items):
            header = {"beam": item["beam"], "grain": item["grain"], "level": item["level"],
                      "epoch": 0, "state": BEAM_RUN, "prime_start": item["prime_start"],
                      "flush": 0}
            beats = [{"is_header": 1, "header": header}] + item["near"]
            if index == 0 and skip_header:
                beats = item["near"]
            for beat in beats:
                await FallingEdge(dut.clk_i)
                dut.in_valid_i.value = 1
                dut.in_data_i.value = PKG.encode("row_beat_t", beat)
                while True:
                    await ReadOnly()
                    if dut.in_ready_o.value == 1:
                        break
                    await FallingEdge(dut.clk_i)
            self.watchdog.progress("input item")
        await FallingEdge(dut.clk_i)
        dut.in_valid_i.value = 0

    async def read_counter(self, beam):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.counter_read_i.value = (1 << (REG.widths["counter_read_t"] - 1)) \
            | (beam << 8) | COUNT_SATURATED
        await FallingEdge(dut.clk_i)
        dut.counter_read_i.value = 0
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        return int(dut.counter_data_o.value)

    def check(self, items, received=None, exact=lambda item: True):
        """Compare the output stream item by item with the model.

        Items for which exact() is false are checked for their header and beat count only.
        """
        received = self.received if received is None else received
        groups = []
        for beat in received:
            if beat["is_header"]:
                groups.append([])
            assert groups, f"row beat {beat} before any header"
            groups[-1].append(PKG.encode("row_beat_t", beat))
        assert len(groups) == len(items), f"{len(groups)} items received, {len(items)} expected"
        matched = 0
        for got, item in zip(groups, items):
            header = {"beam": item["beam"], "grain": item["grain"], "level": item["level"],
                      "epoch": 0, "state": BEAM_RUN, "prime_start": item["prime_start"],
                      "flush": 0}
            want = [PKG.encode("row_beat_t", {"is_header": 1, "header": header})]
            want += [PKG.encode("row_beat_t", beat) for beat in item["far"]]
            where = f"beam {item['beam']} level {item['level']} grain {item['grain']}"
            assert len(got) == len(want), f"{where}: {len(got)} beats, {len(want)} expected"
            assert got[0] == want[0], f"{where}: header {PKG.decode('row_beat_t', got[0])}"
            if not exact(item):
                continue
            for index, (beat, expected) in enumerate(zip(got, want)):
                assert beat == expected, (f"{where} beat {index}: got "
                                          f"{PKG.decode('row_beat_t', beat)}, expected "
                                          f"{PKG.decode('row_beat_t', expected)}")
            matched += len(want)
        self.dut._log.info("%d beats match the model", matched)
        return matched

    def report(self):
        for key, stats in sorted(self.memory.stats.items()):
            self.dut._log.info("beam %d level %d grain %d: %d read beats in %d reads, "
                               "%d write beats, %d stale and %d poisoned beats read", *key,
                               stats["read_beats"], stats["reads"], stats["write_beats"],
                               stats["stale_beats"], stats["poisoned_beats"])

    def total(self, field, beam=None, grains=range(1 << 32)):
        return sum(stats[field] for (item_beam, _, grain), stats in self.memory.stats.items()
                   if beam in (None, item_beam) and grain in grains)


async def run_scenario(dut, scenario, far_shift=0, check_saturation=False,
                       exact=lambda item: True, **options):
    bench = Bench(dut, scenario, **options)
    await bench.start(far_shift)
    dut._log.info("driving %d items", len(scenario.items))
    await bench.drive(scenario.items)
    expected_beats = sum(len(item["far"]) + 1 for item in scenario.items)
    await bench.watchdog.wait_for(lambda: len(bench.received) >= expected_beats, "all beats")
    await bench.clock.cycles(400)
    bench.report()
    dut._log.info("%d barrier faults, %d reads of never-written beats",
                  bench.memory.barrier_faults, bench.unwritten_reads)
    bench.check(scenario.items, exact=exact)
    assert bench.memory.barrier_faults == 0, "history read before the previous write's response"
    assert bench.unwritten_reads == 0, f"{bench.unwritten_reads} reads of never-written beats"
    assert not bench.errors, f"unexpected error events {bench.errors}"
    for beam, count in enumerate(scenario.saturated):
        if not all(exact(item) for item in scenario.items if item["beam"] == beam):
            continue
        got = await bench.read_counter(beam)
        dut._log.info("beam %d saturations: %d, model %d", beam, got, count)
        assert got == count
    if check_saturation:
        assert any(scenario.saturated), "scenario forced no saturation"
    return bench


@cocotb.test()
async def pass_through_64(dut):
    """64 channels: stage-6 rows pass through at every level."""
    scenario = FarScenario(64, 64, beams=2, grains=3, seed=1)
    await run_scenario(dut, scenario)


@cocotb.test()
async def one_stage_level0(dut):
    """128 channels, one far stage at level 0 over enough grains to read history."""
    scenario = FarScenario(128, 128, beams=2, grains=12, levels=(0,), seed=2)
    await run_scenario(dut, scenario)


@cocotb.test()
async def two_stages_shift_saturation(dut):
    """256 channels, two far stages, level 0 shifted, level 1 unshifted and saturating."""
    loud = {(0, 1, grain): 255 for grain in range(24)}
    loud.update({(1, 1, grain): -256 for grain in range(4, 24)})
    scenario = FarScenario(256, 256, beams=2, grains=24, levels=(0, 1), far_shift=0x3, seed=3,
                           loud=loud)
    dut._log.info("model saturations per beam: %s", scenario.saturated)
    await run_scenario(dut, scenario, far_shift=0x3, out_ready=0.6, check_saturation=True)


@cocotb.test()
async def all_levels_prime_poison(dut):
    """256 channels at three levels with pruning, a prime start mid-run and a poisoned beat."""
    scenario = FarScenario(256, 256, beams=2, grains=20, far_shift=0x010201, seed=4,
                           prime={1: 9}, poison={(0, 0, 6): (7, 0, 1)})
    plan = scenario.plan
    base = int(plan.base[0][7][0])
    depth = 1 << int(plan.depth_log2[7][0])
    address = base + 1 * depth + (6 % depth)
    bench = await run_scenario(dut, scenario, far_shift=0x010201, out_ready=0.7,
                               poison_writes={(0, 0, 6, address)})
    poisoned = bench.total("poisoned_beats")
    stale_after_prime = bench.total("stale_beats", beam=1, grains=range(9, 20))
    dut._log.info("%d poisoned beats read, %d stale beats read by beam 1 after its prime start",
                  poisoned, stale_after_prime)
    assert poisoned > 0, "the poisoned beat was never read"
    assert stale_after_prime > 0, "no read reached back before the prime start"


@cocotb.test()
async def beatless_groups_pass_waiting_segment(dut):
    """512 channels, D = 128, f^-2 shares with the two stage-8 ratios raised.

    The stage-8 merge of subband 1 starts with groups that need no history beats while a
    segment of the subband-0 merge still waits for the fetch. The rows, compared with the model,
    show whether the beatless groups pass the waiting segment without disturbing it.
    """
    shares = compute_plan(512, 128, 1500.0, 1200.0, fit=False)
    plan = replace_ratios(shares, {(8, 0): 48662, (8, 1): 60512})
    dut._log.info("stage-8 ratios %s, largest rows %s, depths %s",
                  [int(ratio) for ratio in plan.ratio[8]],
                  [int(row) for row in plan.max_row[8]],
                  [int(depth) for depth in plan.depth_log2[8]])
    scenario = FarScenario(512, 128, beams=1, grains=5, seed=22, plan=plan)
    await run_scenario(dut, scenario)


@cocotb.test()
async def prime_across_grain_wrap(dut):
    """History across the wrap of the grain index, and a prime start just after it.

    Beam 0 is primed 8 grains before the grain index wraps, so its history after the wrap lies
    after its prime start. Beam 1 is primed again at grain 1 after the wrap, so its reads of
    grains before it, on both sides of the wrap, lie before its prime start.
    """
    scenario = FarScenario(256, 256, beams=2, grains=20, far_shift=0x010201, seed=5,
                           prime={1: 9}, first_grain=0xFFFF_FFF8)
    bench = await run_scenario(dut, scenario, far_shift=0x010201, out_ready=0.7)
    stale_after_prime = bench.total("stale_beats", beam=1, grains=range(1, 12))
    dut._log.info("%d stale beats read by beam 1 after its prime start", stale_after_prime)
    assert stale_after_prime > 0, "no read reached back before the prime start"


MACRO_DEPTH = {"gen_2048x39": 2048, "gen_256x256": 256, "gen_64x256": 64, "gen_256x32": 256,
               "gen_128x64": 128}
STATE_CONFIG = 1
STATE_INPUT = 4
PAIR_ODD = 2
PAIR_AHEAD_DEPTH = 8
UNIT_FAR = PKG.constants["UnitFar"]
ERR_CORRECTABLE = PKG.constants["ErrCorrectable"]
ERR_UNCORRECTABLE = PKG.constants["ErrUncorrectable"]


def stored_word(ecc_ram, address):
    """Handle of the RAM model word holding one address of an ECC RAM, data bits lowest."""
    ram = ecc_ram.u_ram
    if hasattr(ram, "gen_flops"):
        return ram.gen_flops.mem_q[address]
    for name, depth in MACRO_DEPTH.items():
        if hasattr(ram.gen_macro.gen_row[0].gen_column[0], name):
            column = ram.gen_macro.gen_row[address // depth].gen_column[0]
            return getattr(column, name).u_macro.mem[address % depth]
    raise AssertionError("no RAM model found under the ECC RAM")


@cocotb.test()
async def three_stages_backpressure(dut):
    """512 channels, three far stages at three levels, a prime start and every port throttled."""
    scenario = FarScenario(512, 512, beams=2, grains=6, far_shift=0x050302, seed=21, prime={0: 3})
    await run_scenario(dut, scenario, far_shift=0x050302, out_ready=0.5, req_ready=0.5,
                       error_ready=0.5, idle_limit=20000)


def report_traffic(dut, bench, scenario, grains):
    """Log beats, requests and rows per cycle per level and check the beats against the estimator.

    Write beats must equal the estimate and read beats lie within 5% of it. A level-2 beat holds
    two items, so the grains must cover whole pairs.
    """
    plan = scenario.plan
    headers = bench.header_cycles
    cycles = [later - earlier for earlier, later in zip(headers, headers[1:])]
    for level in sorted({item["level"] for item in scenario.items}):
        estimate = far_traffic(plan, level, FAR_SHAPES[level])
        keys = [key for key in bench.memory.stats if key[1] == level and key[2] in grains]
        stats = [bench.memory.stats[key] for key in keys]
        read_beats = sum(entry["read_beats"] for entry in stats) / len(stats)
        writes = sum(entry["write_beats"] for entry in stats) / len(stats)
        reads = sum(entry["reads"] for entry in stats) / len(stats)
        level_cycles = [cycles[index] for index, item in enumerate(scenario.items[:-1])
                        if item["level"] == level and item["grain"] in grains]
        mean_cycles = sum(level_cycles) / len(level_cycles)
        rows = estimate["rows"]
        dut._log.info("level %d per item: %.1f write beats (estimate %.0f), %.1f read beats "
                      "(estimate %.1f), %.1f read requests (estimate %.1f), %d far rows in "
                      "%.0f cycles (%.2f rows a cycle)", level, writes, estimate["write"],
                      read_beats, estimate["read"], reads, estimate["requests"], rows,
                      mean_cycles, rows / mean_cycles)
        spans = [last - first + 1 for (first, last), item in zip(bench.row_spans, scenario.items)
                 if item["level"] == level and item["grain"] in grains]
        final_rows = plan.delay - (plan.level_low_row(level) if level else 0)
        final_cycles = sum(spans) / len(spans)
        dut._log.info("level %d final stage: %d rows in %.0f cycles (%.2f rows a cycle)", level,
                      final_rows, final_cycles, final_rows / final_cycles)
        assert writes == estimate["write"], f"level {level}: write beats differ from the layout"
        assert abs(read_beats - estimate["read"]) <= 0.05 * estimate["read"], \
            f"level {level}: read beats {read_beats:.1f} differ from the estimate by over 5%"


@cocotb.test()
async def traffic_per_item(dut):
    """Beats, read requests and rows per cycle at three levels, against the budget estimator."""
    scenario = FarScenario(256, 256, beams=1, grains=12, seed=5)
    bench = await run_scenario(dut, scenario, req_ready=1.0)
    report_traffic(dut, bench, scenario, grains=range(2, 12))


@cocotb.test()
async def throttled_memory(dut):
    """512 channels at three levels behind a 300-cycle, 50% memory port with stalls and faults.

    The run has a prime start, a poisoned history beat, a failed history write and random
    back-pressure on the output. It prints rows per cycle and beats per item against the budget
    estimator.
    """
    scenario = FarScenario(512, 512, beams=2, grains=10, far_shift=0x050302, seed=41,
                           prime={1: 5}, poison={(0, 0, 4): (7, 0, 1)})
    plan = scenario.plan
    base = int(plan.base[0][7][0])
    depth = 1 << int(plan.depth_log2[7][0])
    poisoned = base + 1 * depth + (4 % depth)
    stride = ((plan.region_beats * 64 + 4095) // 4096) * 4096 // 64
    failed = stride + base + 2 % depth
    bench = await run_scenario(dut, scenario, far_shift=0x050302, out_ready=0.8, req_ready=0.9,
                               read_latency=300, throttle=0.5, idle_limit=40000,
                               poison_writes={(0, 0, 4, poisoned)},
                               fail_writes={(1, 0, 2, failed)},
                               exact=lambda item: item["beam"] == 0 or item["grain"] <= 2)
    dut._log.info("%d poisoned beats read, %d failed write responses",
                  bench.total("poisoned_beats"), bench.memory.failed_responses)
    assert bench.total("poisoned_beats") > 0, "the poisoned beat was never read"
    assert bench.memory.failed_responses == 1, "the failing write was never answered"
    report_traffic(dut, bench, scenario, grains=range(2, 10))


@cocotb.test()
async def reset_mid_item(dut):
    """Reset alone in the middle of an item, then a fresh run from the first cycle after it."""
    before = FarScenario(256, 256, beams=2, grains=3, seed=6)
    after = FarScenario(256, 256, beams=2, grains=4, seed=7)
    bench = Bench(dut, before, out_ready=0.8)
    await bench.start()
    dut._log.info("driving %d items before the reset", len(before.items))
    driver = cocotb.start_soon(bench.drive(before.items))
    first_item = len(before.items[0]["far"]) + 1
    await bench.watchdog.wait_for(lambda: len(bench.received) > first_item + 40, "mid item")
    driver.cancel()
    await bench.clock.assert_reset()
    dut.in_valid_i.value = 0
    bench.memory.reset()
    for _ in range(8):
        await ReadOnly()
        for name in ("out_valid_o", "in_ready_o", "req_valid_o", "write_valid_o",
                     "error_valid_o", "init_done_o"):
            assert getattr(dut, name).value == 0, f"{name} high in reset"
        await FallingEdge(dut.clk_i)
    await bench.clock.release_reset()
    await bench.initialize()
    received = len(bench.received)
    dut._log.info("%d beats left before the reset, driving %d items after it", received,
                  len(after.items))
    await bench.drive(after.items)
    expected = sum(len(item["far"]) + 1 for item in after.items)
    await bench.watchdog.wait_for(lambda: len(bench.received) >= received + expected, "all beats")
    await bench.clock.cycles(400)
    bench.check(after.items, received=bench.received[received:])
    assert bench.memory.barrier_faults == 0, "history read before the previous write's response"
    assert not bench.errors, f"unexpected error events {bench.errors}"


@cocotb.test()
async def beat_after_reset(dut):
    """A header offered in the first cycle after reset waits for the stage buffers."""
    scenario = FarScenario(128, 128, beams=1, grains=3, levels=(0,), seed=8)
    item = scenario.items[0]
    header = {"beam": item["beam"], "grain": item["grain"], "level": item["level"], "epoch": 0,
              "state": BEAM_RUN, "prime_start": item["prime_start"], "flush": 0}
    bench = Bench(dut, scenario)
    await bench.start(first_beat={"is_header": 1, "header": header})
    dut._log.info("header offered from the first cycle after reset, taken at cycle %d",
                  bench.clock.cycle)
    assert bench.first_taken, "header not taken when the stage buffers became ready"
    await bench.drive(scenario.items, skip_header=True)
    expected = sum(len(item["far"]) + 1 for item in scenario.items)
    await bench.watchdog.wait_for(lambda: len(bench.received) >= expected, "all beats")
    bench.check(scenario.items)


@cocotb.test()
async def stage_buffer_ecc(dut):
    """A single-bit and a double-bit error in one stage-buffer word, with a slow event port.

    The poisoned word is read by several rows of one merge and reported once, with the span of a
    row that one far stage follows."""
    row = 2
    scenario = FarScenario(256, 256, beams=2, grains=5, levels=(0,), seed=9,
                           buffer_poison={(1, 0, 3): (NEAR_STAGES + 1, 0, row)})
    reads = scenario.reads_of_high_row(0, 0, row)
    dut._log.info("row %d of the first high half is read %d times per item", row, reads)
    bench = Bench(dut, scenario, error_ready=0.3)
    await bench.start()

    # Flip stored bits once the first block pair of the item is in the stage buffer, which is
    # before the item's first merge reads it
    async def inject(beam, grain, mask):
        while True:
            await FallingEdge(dut.clk_i)
            header = PKG.decode("item_header_t", int(dut.header_q.value))
            if (header["beam"], header["grain"]) == (beam, grain) \
                    and int(dut.state_q.value) == STATE_INPUT \
                    and int(dut.first_row_q.value) == 0 and int(dut.block_q.value) >= 2:
                break
        word = stored_word(dut.u_buffers.gen_buffer[0].gen_bank[0].u_ram.u_low, row)
        word.value = int(word.value) ^ mask
        dut._log.info("flipped stored bits %#x of beam %d grain %d at cycle %d", mask, beam,
                      grain, bench.clock.cycle)

    async def injections():
        await inject(0, 2, 0b1)
        await inject(1, 3, 0b11)

    cocotb.start_soon(injections())
    await bench.drive(scenario.items)
    expected = sum(len(item["far"]) + 1 for item in scenario.items)
    await bench.watchdog.wait_for(lambda: len(bench.received) >= expected, "all beats")
    await bench.clock.cycles(400)
    bench.check(scenario.items)
    corrected = [event for event in bench.errors if event["kind"] == ERR_CORRECTABLE]
    lost = [event for event in bench.errors if event["kind"] == ERR_UNCORRECTABLE]
    dut._log.info("%d correctable and %d uncorrectable events", len(corrected), len(lost))
    assert len(corrected) + len(lost) == len(bench.errors), f"other events {bench.errors}"
    assert reads > 1, "the poisoned word is read once, so a repeated event cannot show"
    assert 1 <= len(corrected) <= reads
    assert len(lost) == 1
    span = far_word_span(0, scenario.delay, scenario.plan.stages - NEAR_STAGES - 1)
    for events, beam, grain, want_span in ((corrected, 0, 2, 0), (lost, 1, 3, span)):
        for event in events:
            assert (event["unit"], event["beam"], event["grain"], event["detail"],
                    event["span"]) == (UNIT_FAR, beam, grain, row, want_span), f"event {event}"


def changed_items(scenario, clean):
    """(beam, level, grain) of the items whose rows differ between two scenarios."""
    return [(item["beam"], item["level"], item["grain"])
            for item, other in zip(scenario.items, clean.items) if item["far"] != other["far"]]


@cocotb.test()
async def stage_buffer_spans(dut):
    """Poisoned stage-buffer words at the first far stage and at the final stage.

    A low-half row of stage 6 is lost in the stage-7 merge of beam 1, so the changed stage-7 rows
    reach later items through far history, and a low-half row of stage 7 is lost in the final
    merge of beam 0, so only the boxcar's windows reach further. Each word gives one
    uncorrectable event with the item's beam and grain and the span of its stage and level, and
    every item that the model shows changed lies inside the span's history part.
    """
    stage6_row = 9
    stage7_row = 30
    grains = 6
    kwargs = {"beams": 2, "grains": grains, "levels": (0, 1), "seed": 17}
    clean = FarScenario(256, 256, **kwargs)
    plan = clean.plan
    poison = {(1, 0, 2): (NEAR_STAGES + 1, 1, stage6_row),
              (0, 0, 3): (NEAR_STAGES + 2, 1, stage7_row)}
    scenario = FarScenario(256, 256, buffer_poison=poison, **kwargs)
    changed = changed_items(scenario, clean)
    dut._log.info("the lost rows change items %s of the model", changed)
    later = plan.stages - NEAR_STAGES - 1
    spans = {(1, 0, 2): far_word_span(0, scenario.delay, later),
             (0, 0, 3): far_word_span(0, scenario.delay, 0)}
    assert spans[(0, 0, 3)] == window_span(0)
    for (beam, level, grain), span in spans.items():
        reach = span - window_span(level)
        mine = [key for key in changed if key[:2] == (beam, level)]
        assert mine, f"the row lost in item {(beam, level, grain)} changes no item"
        assert all(grain <= key[2] <= grain + reach for key in mine), \
            f"items {mine} changed outside grains {grain} to {grain + reach}"
    assert any(key[:2] == (1, 0) and key[2] > 2 for key in changed), \
        "the stage-7 rows of beam 1 reach no later item, so the history part is not shown"

    bench = Bench(dut, scenario, error_ready=0.5)
    await bench.start()

    # Plant each double-bit error once the item's word is written and before its merge reads it
    def bank_word(buffer, address):
        ram = dut.u_buffers.gen_buffer[buffer].gen_bank[1].u_ram.u_low.u_ram
        return WrapperWord(ram, address)

    async def wait_item(beam, level, grain):
        while True:
            await FallingEdge(dut.clk_i)
            header = PKG.decode("item_header_t", int(dut.header_q.value))
            if (header["beam"], header["level"], header["grain"]) == (beam, level, grain) \
                    and int(dut.state_q.value) == STATE_INPUT:
                return int(dut.input_buffer_q.value)

    async def inject_stage6():
        buffer = await wait_item(1, 0, 2)
        while int(dut.first_row_q.value) == 1 or int(dut.block_q.value) < 2:
            await FallingEdge(dut.clk_i)
        bank_word(buffer, stage6_row).flip((0, 1))
        dut._log.info("flipped two bits of stage-6 row %d of beam 1 grain 2 in buffer %d at "
                      "cycle %d", stage6_row, buffer, bench.clock.cycle)

    async def inject_stage7():
        buffer = 1 - await wait_item(0, 0, 3)
        port = buffer * 2 + 1
        addr_width = len(dut.ram_addr.value) // 4
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            writing = (int(dut.ram_req.value) & int(dut.ram_write.value)) >> port & 1
            address = int(dut.ram_addr.value) >> (port * addr_width) & ((1 << addr_width) - 1)
            if writing and address == stage7_row:
                break
        await bench.clock.cycles(4)
        bank_word(buffer, stage7_row).flip((0, 1))
        dut._log.info("flipped two bits of stage-7 row %d of beam 0 grain 3 in buffer %d at "
                      "cycle %d", stage7_row, buffer, bench.clock.cycle)

    async def injections():
        await inject_stage6()
        await inject_stage7()

    cocotb.start_soon(injections())
    await bench.drive(scenario.items)
    expected = sum(len(item["far"]) + 1 for item in scenario.items)
    await bench.watchdog.wait_for(lambda: len(bench.received) >= expected, "all beats")
    await bench.clock.cycles(400)
    bench.check(scenario.items)
    got = [(event["kind"], event["unit"], event["beam"], event["grain"], event["detail"],
            event["span"]) for event in bench.errors]
    dut._log.info("events (kind, unit, beam, grain, detail, span): %s", got)
    bank_bit = 1 << 15
    want = [(ERR_UNCORRECTABLE, UNIT_FAR, 1, 2, bank_bit | stage6_row, spans[(1, 0, 2)]),
            (ERR_UNCORRECTABLE, UNIT_FAR, 0, 3, bank_bit | stage7_row, spans[(0, 0, 3)])]
    assert got == want, f"events {got}, expected {want}"


@cocotb.test()
async def write_error_isolated(dut):
    """A failed history write of one beam raises no far event and leaves the other beam exact."""
    scenario = FarScenario(256, 256, beams=2, grains=6, levels=(0,), seed=10)
    plan = scenario.plan
    stride = ((plan.region_beats * 64 + 4095) // 4096) * 4096 // 64
    depth = 1 << int(plan.depth_log2[NEAR_STAGES + 1][0])
    address = stride + int(plan.base[0][NEAR_STAGES + 1][0]) + 2 % depth
    bench = await run_scenario(dut, scenario, fail_writes={(1, 0, 2, address)},
                               exact=lambda item: item["beam"] == 0 or item["grain"] <= 2)
    dut._log.info("%d failed write responses, %d reads of the failed beat",
                  bench.memory.failed_responses, bench.memory.failed_reads)
    assert bench.memory.failed_responses == 1, "the failing write was never answered"


@cocotb.test()
async def slow_memory_count_beats(dut):
    """Levels 1 and 2 with a slow memory port, so history writes wait on the port."""
    scenario = FarScenario(256, 256, beams=1, grains=14, levels=(1, 2), seed=31)
    await run_scenario(dut, scenario, req_ready=0.06, idle_limit=40000)



def differing_items(bench, items):
    """Keys of the items whose rows differ from the model. A row above the model's count fails,
    because a poisoned window can only take count away."""
    groups = []
    for beat in bench.received:
        if beat["is_header"]:
            groups.append([])
        else:
            groups[-1].append(beat)
    assert len(groups) == len(items), f"{len(groups)} items received, {len(items)} expected"
    differ = []
    for got, item in zip(groups, items):
        key = (item["beam"], item["level"], item["grain"])
        raised = [beat["row"] for beat, want in zip(got, item["far"])
                  if beat["count"] > want["count"]]
        assert not raised, f"item {key}: rows {raised} above the model's count"
        same = [PKG.encode("row_beat_t", beat) for beat in got] \
            == [PKG.encode("row_beat_t", beat) for beat in item["far"]]
        if not same:
            lowered = sum(beat["count"] < want["count"] for beat, want in zip(got, item["far"]))
            bench.dut._log.info("item %s differs, %d rows lowered in count", key, lowered)
            differ.append(key)
    return differ


def far_area(plan, beam, stage, level=0):
    """Beat addresses of one far stage's history at one level, subband 0, in a beam's region."""
    stride = ((plan.region_beats * 64 + 4095) // 4096) * 4096 // 64
    base = stride * beam + int(plan.base[level][stage][0])
    high_max = int(plan.max_row[stage - 1][0])
    groups = -(-(high_max + 1) // 3)
    return range(base, base + groups * (1 << int(plan.depth_log2[stage][0])))


async def run_poisoned_reads(dut, scenario, poison):
    bench = Bench(dut, scenario, read_latency=300, throttle=0.5, poison_reads=poison,
                  idle_limit=40000)
    await bench.start()
    dut._log.info("driving %d items", len(scenario.items))
    await bench.drive(scenario.items)
    expected = sum(len(item["far"]) + 1 for item in scenario.items)
    await bench.watchdog.wait_for(lambda: len(bench.received) >= expected, "all beats")
    await bench.clock.cycles(400)
    poisoned = bench.total("poisoned_beats")
    dut._log.info("%d poisoned history beats read", poisoned)
    assert poisoned > 0, "no history read was poisoned"
    return differing_items(bench, scenario.items)


TAG = (1, 0, 4)


def tag_scenario():
    return FarScenario(256, 256, beams=2, grains=7, levels=(0,), seed=12)


def tagged(request):
    return (request["beam"], request["level"], request["grain"]) == TAG


@cocotb.test()
async def history_read_tag_final(dut):
    """Poison the final-stage history reads tagged with one item. A final-stage window feeds
    only the item that read it, so that item alone changes."""
    scenario = tag_scenario()
    final = far_area(scenario.plan, TAG[0], scenario.plan.stages)
    dut._log.info("poisoning final-stage reads tagged %s", TAG)
    differ = await run_poisoned_reads(dut, scenario,
                                      lambda request, address: tagged(request)
                                      and address in final)
    assert differ == [TAG], f"items {differ} differ from the model, only {TAG} may"


@cocotb.test()
async def history_read_tag_stored(dut):
    """Poison every history read tagged with one item. An earlier stage's rows are stored as
    history, so its poisoned windows may also reach later items of the same beam and level,
    but never an earlier item or another beam."""
    scenario = tag_scenario()
    dut._log.info("poisoning every read tagged %s", TAG)
    differ = await run_poisoned_reads(dut, scenario, lambda request, address: tagged(request))
    assert TAG in differ, f"item {TAG} kept every count"
    outside = [key for key in differ if key[:2] != TAG[:2] or key[2] < TAG[2]]
    assert not outside, f"items {outside} changed by reads tagged {TAG}"


def scenario_grains(scenario):
    return max(item["grain"] for item in scenario.items) + 1


STREAM_TARGET = 0.9
STREAM_CHANNELS = 1024


async def measure_streaming(dut, **options):
    """Drive items back to back at three levels and measure far rows a cycle.

    The boxcar side is always ready. Rows a cycle counts every far-stage row of the items from
    the second grain on, over the cycles from each item's header to the next item's header.
    Beats per item must equal the budget estimator's.
    """
    scenario = FarScenario(STREAM_CHANNELS, STREAM_CHANNELS, beams=2, grains=5,
                           far_shift=0x07050301, seed=51)
    bench = await run_scenario(dut, scenario, far_shift=0x07050301, out_ready=1.0, req_ready=1.0,
                               idle_limit=40000, **options)
    plan = scenario.plan
    headers = bench.header_cycles
    rows_total = 0
    cycles_total = 0
    for level in range(3):
        shape = FAR_SHAPES[level]
        estimate = far_traffic(plan, level, shape)
        rows = estimate["rows"]

        # Compare whole beats: one item, or at level 2 the two items of a pair together
        for beam in range(2):
            for first in range(1, scenario_grains(scenario) - shape.items + 1):
                if first % shape.items:
                    continue
                keys = [(beam, level, grain) for grain in range(first, first + shape.items)]
                empty = {"read_beats": 0, "write_beats": 0}
                stats = [bench.memory.stats.get(key, empty) for key in keys]
                beats = (sum(entry["read_beats"] for entry in stats),
                         sum(entry["write_beats"] for entry in stats))
                want = (estimate["read"] * shape.items, estimate["write"] * shape.items)
                assert beats == want, \
                    f"beam {beam} level {level} grains {keys}: beats {beats} against {want}"
        spans = [later - earlier for earlier, later, item
                 in zip(headers, headers[1:], scenario.items) if item["level"] == level
                 and item["grain"] >= 1]
        rows_total += rows * len(spans)
        cycles_total += sum(spans)
        dut._log.info("level %d: %d far rows an item in %.0f cycles (%.3f rows a cycle)", level,
                      rows, sum(spans) / len(spans), rows * len(spans) / sum(spans))
    rate = rows_total / cycles_total
    dut._log.info("%d channels, all levels: %d far rows in %d cycles (%.3f rows a cycle, "
                  "target %.1f)", STREAM_CHANNELS, rows_total, cycles_total, rate, STREAM_TARGET)
    assert rate >= STREAM_TARGET, f"far engine streams {rate:.3f} rows a cycle"
    return bench


@cocotb.test()
async def streaming_rate_ready(dut):
    """Items back to back with the memory port always ready and reads of 50 to 300 cycles."""
    await measure_streaming(dut)


@cocotb.test()
async def streaming_rate_throttled(dut):
    """Items back to back with 300-cycle reads and the port throttled to 50%."""
    await measure_streaming(dut, read_latency=300, throttle=0.5)


def pair_word(dut, beam, row):
    """Handle of the pair buffer's stored word for one stored row of a beam, with 4 beams."""
    depth = 2 * PKG.constants["MaxBeamChannels"]
    return stored_word(dut.u_pair.u_ram, beam * (depth >> 2) + row)


async def flip_pair_word(dut, bench, beam, grain, row, mask):
    """Flip stored bits of a pair word once the odd item that reads it has taken its header."""
    while True:
        await FallingEdge(dut.clk_i)
        header = PKG.decode("item_header_t", int(dut.header_q.value))
        if (header["beam"], header["level"], header["grain"]) == (beam, 2, grain) \
                and int(dut.state_q.value) == STATE_CONFIG:
            break
    word = pair_word(dut, beam, row)
    word.value = int(word.value) ^ mask
    dut._log.info("flipped pair word bits %#x of beam %d row %d before grain %d at cycle %d",
                  mask, beam, row, grain, bench.clock.cycle)


@cocotb.test()
async def pair_buffer_words(dut):
    """Level-2 items back to back through the pair buffer, with a corrected and a poisoned word.

    The poisoned word's row reads its previous item as value 0 and count 0 in the odd item and in
    every later item, and its event names the item with the span of a lost stage-6 row of the
    item before.
    Level-2 lags at 128 channels are about 20 items, so the run is long enough for a later item
    to read the lost item. The read-ahead queue must both fill and run empty.
    """
    pair_row = 3
    grains = 32
    plan_channels = 128
    clean = FarScenario(plan_channels, plan_channels, beams=2, grains=grains, levels=(2,), seed=14)
    low = clean.low_row(2, NEAR_STAGES, 0)
    poison = {(1, 2, 5): (NEAR_STAGES + 1, 0, low + pair_row)}
    scenario = FarScenario(plan_channels, plan_channels, beams=2, grains=grains, levels=(2,),
                           seed=14, pair_poison=poison)
    changed = [(item["beam"], item["grain"]) for item, other in zip(scenario.items, clean.items)
               if item["far"] != other["far"]]
    dut._log.info("the poisoned word changes items %s of the model", changed)
    assert changed, "the poisoned word changes nothing, so the test cannot fail"
    assert all(beam == 1 and grain > 5 for beam, grain in changed)
    bench = Bench(dut, scenario, read_latency=300, throttle=0.5, out_ready=0.7,
                  idle_limit=40000)
    await bench.start()

    # Watch the read-ahead queue
    watched = {"full": 0, "empty": 0}

    async def watch():
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            pair = dut.u_pair
            if int(pair.mode_q.value) == PAIR_ODD:
                level = int(pair.ahead_level.value)
                watched["full"] += int(level == PAIR_AHEAD_DEPTH)
                watched["empty"] += int(level == 0)

    async def injections():
        await flip_pair_word(dut, bench, 0, 3, pair_row, 0b1)
        await flip_pair_word(dut, bench, 1, 5, pair_row, 0b11)

    cocotb.start_soon(watch())
    cocotb.start_soon(injections())
    await bench.drive(scenario.items)
    expected = sum(len(item["far"]) + 1 for item in scenario.items)
    await bench.watchdog.wait_for(lambda: len(bench.received) >= expected, "all beats")
    await bench.clock.cycles(400)
    bench.check(scenario.items)
    dut._log.info("read-ahead queue full in %d cycles and empty in %d cycles of odd items",
                  watched["full"], watched["empty"])
    assert watched["full"] > 0, "the read-ahead queue never filled"
    assert watched["empty"] > 0, "the read-ahead queue never ran empty"
    span = pair_word_span(plan_channels, plan_channels)
    assert all(grain <= 5 + span for _, grain in changed), f"items {changed} past the span {span}"
    want = [(ERR_CORRECTABLE, 0, 3, 0), (ERR_UNCORRECTABLE, 1, 5, span)]
    got = [(event["kind"], event["beam"], event["grain"], event["span"]) for event in bench.errors]
    dut._log.info("events (kind, beam, grain, span): %s", got)
    assert got == want, f"events {got}, expected {want}"
    assert all(event["unit"] == UNIT_FAR and event["detail"] == pair_row for event in bench.errors)


@cocotb.test()
async def reset_mid_pair(dut):
    """Reset alone while an odd level-2 item reads the pair buffer ahead, then a fresh run from
    the first cycle after it."""
    before = FarScenario(256, 256, beams=2, grains=4, levels=(2,), seed=15)
    after = FarScenario(256, 256, beams=2, grains=4, levels=(2,), seed=16)
    bench = Bench(dut, before, out_ready=0.8)
    await bench.start()
    dut._log.info("driving %d level-2 items before the reset", len(before.items))
    driver = cocotb.start_soon(bench.drive(before.items))
    while True:
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        if int(dut.u_pair.mode_q.value) == PAIR_ODD and int(dut.u_pair.ahead_level.value) > 0:
            break
    dut._log.info("odd item holds %d words read ahead at cycle %d",
                  int(dut.u_pair.ahead_level.value), bench.clock.cycle)
    await FallingEdge(dut.clk_i)
    driver.cancel()
    await bench.clock.assert_reset()
    dut.in_valid_i.value = 0
    bench.memory.reset()
    await bench.clock.cycles(4)
    await bench.clock.release_reset()
    await bench.initialize()
    received = len(bench.received)
    dut._log.info("driving %d items after the reset", len(after.items))
    await bench.drive(after.items)
    expected = sum(len(item["far"]) + 1 for item in after.items)
    await bench.watchdog.wait_for(lambda: len(bench.received) >= received + expected, "all beats")
    await bench.clock.cycles(400)
    bench.check(after.items, received=bench.received[received:])
    assert bench.memory.barrier_faults == 0, "history read before the previous write's response"
    assert not bench.errors, f"unexpected error events {bench.errors}"
