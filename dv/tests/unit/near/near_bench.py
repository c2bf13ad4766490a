"""Near engine bench: stream packing, plan port, reference rows."""

import random

import numpy as np
import cocotb
import cocotb.utils
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

from nspmodel.fdmt import Transform
from nspmodel.ladder import ladder_levels
from nspmodel.plan import compute_plan, plan_entries

from nsptb.svpackage import nsp_pkg

# Reduced-build layouts, read from the shared package
PACKAGE = nsp_pkg(reduced=True)
CHANNELS = PACKAGE.constants["GroupChannels"]
PLAN_INDEX_W = PACKAGE.constants["PlanIndexW"]
NUM_EPOCHS = PACKAGE.constants["NumEpochs"]
CONFIG_W = PACKAGE.widths["config_t"]
NEAR_STAGES = 6
BANKS = 8

# Cycles without a taken input beat or a new output beat that end a test as hung
QUIET_LIMIT = 50_000
TOP_FREQUENCY = 1500.0
BOTTOM_FREQUENCY = 1200.0


def struct_fields(name):
    """Return the (field, width) list of a packed struct, first field most significant."""
    return [(field, width) for field, _, _, width in PACKAGE.structs[name]]


HEADER_FIELDS = struct_fields("item_header_t")
LADDER_FIELDS = struct_fields("ladder_beat_t")
ROW_FIELDS = struct_fields("row_beat_t")
CONFIG_FIELDS = struct_fields("config_t")
ERROR_FIELDS = struct_fields("error_event_t")
ERR_UNCORRECTABLE = 9
UNIT_NEAR = 3


def pack(fields, values):
    """Pack (name, width) fields, first field most significant."""
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), (name, value)
        word = (word << width) | value
    return word


def unpack(fields, word):
    """Unpack (name, width) fields, first field most significant."""
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def pack_array(items, width):
    """Pack a list with element 0 least significant."""
    word = 0
    for index, item in enumerate(items):
        word |= (int(item) & ((1 << width) - 1)) << (index * width)
    return word


def unpack_array(word, width, count, signed=False):
    """Unpack an array with element 0 least significant."""
    items = []
    for index in range(count):
        item = (word >> (index * width)) & ((1 << width) - 1)
        if signed and item >> (width - 1):
            item -= 1 << width
        items.append(item)
    return items


class NearReference:
    """Stage-6 rows of one beam and level from the model's integer transform.

    The model returns final rows only, so this runs its stage merges 1 to 6 and
    keeps every stage-6 subband. History before the prime start is dropped by
    resetting the model when the item's grain reaches a new prime start.
    """

    def __init__(self, plan, level):
        self.plan = plan
        self.level = level
        self.transform = Transform(plan, level)
        self.prime = None

    def step(self, grain, prime_start, values, counts):
        if self.prime != prime_start and grain >= prime_start:
            self.transform.reset()
            self.prime = prime_start
        current = np.asarray(values, dtype=np.int64)[:, None, :]
        current_counts = np.asarray(counts, dtype=np.int64)[:, None]
        for stage in range(1, NEAR_STAGES + 1):
            current, current_counts = self.transform._stage(stage, current, current_counts)
        rows = []
        for subband in range(self.plan.channels >> NEAR_STAGES):
            low = int(self.plan.low_row[self.level][NEAR_STAGES][subband]) if self.level else 0
            high = int(self.plan.max_row[NEAR_STAGES][subband])
            for row in range(low, high + 1):
                rows.append((subband, row, [int(v) for v in current[subband, row]],
                             int(current_counts[subband, row])))
        return rows


def computed_row_samples(plan, level):
    """Rows that stages 1 to 6 compute for one item, times the item's samples."""
    rows = 0
    for stage in range(1, min(NEAR_STAGES, plan.stages) + 1):
        for subband in range(plan.channels >> stage):
            low = int(plan.low_row[level][stage][subband]) if level else 0
            rows += int(plan.max_row[stage][subband]) - low + 1
    return rows, rows * (8 >> level)


class NearBench:
    """Drives the near engine and checks its rows against the reference."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.plans = {}
        self.entries = {0: {}, 1: {}}
        self.configs = [0] * NUM_EPOCHS
        self.plan_ready_rate = 1.0
        self.out_ready_rate = 1.0
        self.in_valid_rate = 1.0
        self.rows_checked = 0
        self.errors = []
        self.expected = []
        self.received = []

    def configure(self, epoch, bank, channels, delay, beams_log2=2):
        """Compute a plan from the band edges and load it into one bank and epoch."""
        plan = compute_plan(channels, delay, TOP_FREQUENCY, BOTTOM_FREQUENCY)
        self.plans[epoch] = plan
        self.entries[bank] = dict(enumerate(plan_entries(plan)))
        self.configs[epoch] = pack(CONFIG_FIELDS, {
            "beams_log2": beams_log2, "channels_log2": channels.bit_length() - 1,
            "delay_log2": delay.bit_length() - 1, "plan_bank": bank})
        word = 0
        for index, config in enumerate(self.configs):
            word |= config << (index * CONFIG_W)
        self.dut.config_i.value = word
        cocotb.log.info(f"epoch {epoch}: {channels} channels, D {delay}, bank {bank}, "
                        f"near words per level {plan.near_words}")
        return plan

    async def start(self):
        """Hold reset, start the clock, release reset and initialize the history."""
        dut = self.dut
        dut.rst_ni.value = 0
        dut.clk_i.value = 0
        dut.init_i.value = 0
        dut.in_valid_i.value = 0
        dut.in_data_i.value = 0
        dut.out_ready_i.value = 0
        dut.plan_ready_i.value = 0
        dut.plan_valid_i.value = 0
        dut.plan_data_i.value = 0
        dut.error_ready_i.value = 1
        dut.scrub_req_i.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        cocotb.start_soon(self.plan_port())
        cocotb.start_soon(self.output_monitor())
        cocotb.start_soon(self.error_monitor())
        await self.release()

    async def release(self):
        """Release reset and run the history initialization."""
        dut = self.dut
        await ClockCycles(dut.clk_i, 3)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)
        dut.init_i.value = 1
        await RisingEdge(dut.clk_i)
        dut.init_i.value = 0
        cycles = 0
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            cycles += 1
            if int(dut.init_done_o.value):
                break
        await RisingEdge(dut.clk_i)
        cocotb.log.info(f"history initialized in {cycles} cycles")

    async def plan_port(self):
        """Grant plan reads at a random rate and answer 3 cycles after each grant."""
        dut = self.dut
        pipeline = [None, None, None]
        await RisingEdge(dut.clk_i)
        while True:
            answer = pipeline.pop()
            if answer is None:
                dut.plan_valid_i.value = 0
            else:
                dut.plan_valid_i.value = 1
                dut.plan_data_i.value = answer
            dut.plan_ready_i.value = int(self.rng.random() < self.plan_ready_rate)
            await ReadOnly()
            read = int(dut.plan_read_o.value)
            granted = None
            if int(dut.rst_ni.value) and (read >> (PLAN_INDEX_W + 1)) & 1 \
                    and int(dut.plan_ready_i.value):
                bank = (read >> PLAN_INDEX_W) & 1
                index = read & ((1 << PLAN_INDEX_W) - 1)
                assert index in self.entries[bank], f"plan read of bank {bank} index {index}"
                granted = self.entries[bank][index]
            pipeline.insert(0, granted)
            await RisingEdge(dut.clk_i)

    async def output_monitor(self):
        """Collect output beats under random back-pressure."""
        dut = self.dut
        while True:
            dut.out_ready_i.value = int(self.rng.random() < self.out_ready_rate)
            await ReadOnly()
            if int(dut.rst_ni.value) and int(dut.out_valid_o.value) and int(dut.out_ready_i.value):
                self.received.append((cocotb.utils.get_sim_time(unit="ns"),
                                      unpack(ROW_FIELDS, int(dut.out_data_o.value))))
            await RisingEdge(dut.clk_i)

    async def error_monitor(self):
        """Collect error events."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.rst_ni.value) and int(dut.error_valid_o.value) \
                    and int(dut.error_ready_i.value):
                self.errors.append(unpack(ERROR_FIELDS, int(dut.error_o.value)))

    def make_item(self, beam, grain, level, epoch, prime_start, levels=None):
        """Return (header, values, weights) of one random item and the ladder levels."""
        plan = self.plans[epoch]
        if levels is None:
            weights = (np.array([[self.rng.random() < 0.9 for _ in range(8)]
                                 for _ in range(plan.channels)])).astype(np.int64)
            values = np.array([[self.rng.randrange(-128, 128) for _ in range(8)]
                               for _ in range(plan.channels)], dtype=np.int64) * weights
            levels = ladder_levels(values, weights)
        header = {"beam": beam, "grain": grain, "level": level, "epoch": epoch, "state": 2,
                  "prime_start": prime_start, "flush": 0}
        return header, levels

    async def send(self, header, level_values=None, level_weights=None):
        """Drive one item: header, then every group's level samples in order."""
        dut = self.dut
        beats = [pack(LADDER_FIELDS, {"is_header": 1, "header": pack(HEADER_FIELDS, header),
                                      "last": int(level_values is None)})]
        if level_values is not None:
            groups = level_values.shape[0] // CHANNELS
            samples = level_values.shape[1]
            for group in range(groups):
                for sample in range(samples):
                    lanes = slice(group * CHANNELS, (group + 1) * CHANNELS)
                    beats.append(pack(LADDER_FIELDS, {
                        "group": group, "sample": sample,
                        "weight": pack_array(level_weights[lanes, sample], 3),
                        "value": pack_array(level_values[lanes, sample], 10),
                        "last": int(group == groups - 1 and sample == samples - 1)}))
        for beat in beats:
            while self.rng.random() >= self.in_valid_rate:
                dut.in_valid_i.value = 0
                await RisingEdge(dut.clk_i)
            dut.in_valid_i.value = 1
            dut.in_data_i.value = beat
            waited = 0
            while True:
                await ReadOnly()
                accepted = int(dut.in_ready_o.value) and int(dut.rst_ni.value)
                await RisingEdge(dut.clk_i)
                if accepted:
                    break
                waited += 1
                assert waited < QUIET_LIMIT, f"input beat not taken for {waited} cycles"
        dut.in_valid_i.value = 0

    def expect(self, header, rows):
        """Queue the beats one item must produce."""
        beats = [{"is_header": 1, "header": pack(HEADER_FIELDS, header), "subband": 0, "row": 0,
                  "sample": 0, "count": 0, "last": int(rows is None)}]
        if rows:
            for position, (subband, row, values, count) in enumerate(rows):
                beats.append({"is_header": 0, "header": 0, "subband": subband, "row": row,
                              "sample": pack_array(values + [0] * (8 - len(values)), 16),
                              "count": count, "last": int(position == len(rows) - 1)})
        self.expected.extend(beats)

    async def wait_done(self, limit=5_000_000, quiet_limit=QUIET_LIMIT):
        """Wait until every expected beat has arrived, then compare.

        The watchdog fails the test when no beat arrives for quiet_limit cycles, which is far
        longer than any item's pipeline fill, so a hang is found without running to limit.
        """
        dut = self.dut
        cycles = 0
        quiet = 0
        seen = len(self.received)
        while len(self.received) < len(self.expected):
            await RisingEdge(dut.clk_i)
            cycles += 1
            quiet = 0 if len(self.received) != seen else quiet + 1
            seen = len(self.received)
            assert cycles < limit, f"timeout: {len(self.received)} of {len(self.expected)} beats"
            assert quiet < quiet_limit, \
                f"no beat for {quiet} cycles: {len(self.received)} of {len(self.expected)} beats"
        await ClockCycles(dut.clk_i, 20)
        assert len(self.received) == len(self.expected), \
            f"{len(self.received)} beats received, {len(self.expected)} expected"
        self.compare()

    def item_finish_times(self):
        """Return the arrival time in ns of every item's last beat."""
        return [time for time, beat in self.received if beat["last"]]

    def compare(self, allow=None):
        """Compare received beats with the expected ones, field by field."""
        self.rows_checked = 0
        for position, ((_, got), want) in enumerate(zip(self.received, self.expected)):
            if allow is not None and allow(position, got, want):
                continue
            if got != want:
                got_samples = unpack_array(got["sample"], 16, 8, signed=True)
                want_samples = unpack_array(want["sample"], 16, 8, signed=True)
                raise AssertionError(f"beat {position}: got {got} samples {got_samples}, "
                                     f"expected {want} samples {want_samples}")
            if not want["is_header"]:
                self.rows_checked += 1
        cocotb.log.info(f"{len(self.expected)} beats match, {self.rows_checked} rows")
