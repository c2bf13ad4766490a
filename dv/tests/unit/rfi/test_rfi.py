"""RFI unit test: cleaned spans against the model's cleaner with zero-DM subtraction."""

import pathlib
import random
import types

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

import nsp_sim
from nspmodel import rfi
from nsptb import svpackage
from nsptb.rfi_intake import GRAIN_SAMPLES, RfiIntake

HERE = pathlib.Path(__file__).resolve().parent
PACKAGE = svpackage.nsp_pkg()
REGISTERS = svpackage.nsp_reg_pkg()
STATE_RUN = 2
SPAN_CODES = {8: 0, 16: 1, 32: 2}

# Span buffer geometry of the reduced build and the planted errors
SPAN_CODE_BITS = 5 * 72
LANES = 32
STATE_WORDS = 128
SPAN_WORDS = 1024
SCRUB_WORDS = LANES * STATE_WORDS + 2 * SPAN_WORDS
SINGLE_WORD = 901
SINGLE_BIT = 77
DOUBLE_WORD = 517
DOUBLE_BITS = [2 * 72 + 3, 2 * 72 + 40]
RACE_WORD = 5 * 32 + 7
BANK_FLIGHT = 4
BANK_W = 3
GROUP_W = 5
DONE_W = 6


def settings_for(rng):
    """Draw cleaning settings that let noise pass and outliers be excised."""
    return types.SimpleNamespace(clip_threshold=rng.choice([64, 100]), mean_shift=rng.choice([2, 4]),
                                 spread_shift=rng.choice([3, 5]), spread_low=0,
                                 spread_high=rng.choice([400, 65535]),
                                 excision_limit=rng.choice([1, 3]), mask_hold=rng.choice([2, 6]),
                                 rfi_settle=rng.choice([0, 1, 2]))


class Bench:
    """Drives nsp_rfi, answers its host-mask reads and collects its output."""

    def __init__(self, dut, rng, channels, span, settings, host_mask):
        self.dut = dut
        self.rng = rng
        self.channels = channels
        self.groups = channels // 32
        self.span = span
        self.settings = settings
        self.host_mask = host_mask
        self.output = []
        self.responder = None
        self.clock = None

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.clk_i.value = 0
        dut.in_valid_i.value = 0
        dut.out_ready_i.value = 0
        dut.init_i.value = 0
        dut.mask_valid_i.value = 0
        dut.counter_read_i.value = 0
        dut.error_ready_i.value = 1
        dut.scrub_req_i.value = 0
        config = PACKAGE.encode("config_t", {
            "channels_log2": self.channels.bit_length() - 1, "span": SPAN_CODES[self.span],
            "clip_threshold": self.settings.clip_threshold,
            "mean_shift": self.settings.mean_shift, "spread_shift": self.settings.spread_shift,
            "spread_low": self.settings.spread_low, "spread_high": self.settings.spread_high,
            "excision_limit": self.settings.excision_limit,
            "mask_hold": self.settings.mask_hold, "rfi_settle": self.settings.rfi_settle})
        for epoch in range(4):
            dut.config_i[epoch].value = config
        if self.clock is None:
            await Timer(1, unit="ns")
            self.clock = cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        await ClockCycles(dut.clk_i, 3)
        dut.rst_ni.value = 1
        dut.in_valid_i.value = 1
        dut.in_data_i.value = PACKAGE.encode("tile_beat_t", {"is_header": 1, "last": 1})
        for cycle in range(10):
            await ReadOnly()
            assert not int(dut.in_ready_o.value), f"input taken {cycle} cycles after reset"
            await RisingEdge(dut.clk_i)
            if cycle == 0:
                dut.init_i.value = 1
            else:
                dut.init_i.value = 0
        dut.in_valid_i.value = 0
        cycles = 10
        while not int(dut.init_done_o.value):
            await RisingEdge(dut.clk_i)
            cycles += 1
            assert cycles < 20000, "initialization did not finish"
        dut._log.info("initialization took %d cycles", cycles)
        if self.responder is None:
            self.responder = cocotb.start_soon(self.mask_responder())

    async def mask_responder(self):
        """Answer host-mask reads three cycles later, as the control unit does."""
        dut = self.dut
        pipeline = [None, None, None]
        while True:
            await ReadOnly()
            request = REGISTERS.decode("mask_read_t", int(dut.mask_read_o.value))
            await RisingEdge(dut.clk_i)
            answer = pipeline.pop(0)
            pipeline.append(request["word"] if request["valid"] else None)
            if answer is None:
                dut.mask_valid_i.value = 0
            else:
                bits = self.host_mask[answer * 32:(answer + 1) * 32]
                dut.mask_valid_i.value = 1
                dut.mask_data_i.value = sum(int(bit) << k for k, bit in enumerate(bits))

    async def drive(self, spans, valid_rate):
        """Send every span as a header and group-major tile beats."""
        dut = self.dut
        for header, power, present in spans:
            beats = [PACKAGE.encode("tile_beat_t", {"is_header": 1, "header": header,
                                                    "last": int(power is None)})]
            for group in range(self.groups if power is not None else 0):
                for sample in range(self.span):
                    beats.append(PACKAGE.encode("tile_beat_t", {
                        "header": header, "group": group, "sample": sample,
                        "present": int(present[sample]),
                        "power": [int(p) for p in power[group * 32:(group + 1) * 32, sample]],
                        "last_group": int(group == self.groups - 1),
                        "last": int(group == self.groups - 1 and sample == self.span - 1)}))
            for beat in beats:
                while self.rng.random() > valid_rate:
                    dut.in_valid_i.value = 0
                    await RisingEdge(dut.clk_i)
                dut.in_valid_i.value = 1
                dut.in_data_i.value = beat
                while True:
                    await ReadOnly()
                    accepted = int(dut.in_ready_o.value)
                    await RisingEdge(dut.clk_i)
                    if accepted:
                        break
            dut.in_valid_i.value = 0

    async def collect(self, count, ready_rate):
        """Collect `count` output beats under random back-pressure."""
        dut = self.dut
        idle = 0
        while len(self.output) < count:
            dut.out_ready_i.value = int(self.rng.random() < ready_rate)
            await ReadOnly()
            if int(dut.out_valid_o.value) and int(dut.out_ready_i.value):
                self.output.append(PACKAGE.decode("clean_beat_t", int(dut.out_data_o.value)))
                idle = 0
            idle += 1
            assert idle < 50000, f"no output for 50000 cycles after {len(self.output)} of {count}"
            await RisingEdge(dut.clk_i)
        dut.out_ready_i.value = 0

    async def read_counter(self, beam, name):
        """Read one counter through the counter port."""
        dut = self.dut
        index = REGISTERS.enums["counter_e"][name]
        dut.counter_read_i.value = REGISTERS.encode("counter_read_t",
                                                    {"valid": 1, "beam": beam, "index": index})
        await RisingEdge(dut.clk_i)
        dut.counter_read_i.value = 0
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        value = int(dut.counter_data_o.value)
        await RisingEdge(dut.clk_i)
        return value


def make_spans(rng, beams, channels, span, count, prime_start):
    """Draw spans in work order with noise, outliers, dropouts and a flagged beat."""
    spans = []
    levels = rng.integers(2000, 40000, size=(beams, channels))
    sigmas = rng.integers(50, 900, size=(beams, channels))
    for index in range(count):
        for beam in range(beams):
            grain = index * (span // 8)
            power = rng.normal(levels[beam][:, None], sigmas[beam][:, None], size=(channels, span))
            if rng.random() < 0.5:
                power[rng.integers(channels), rng.integers(span)] += 60 * sigmas[beam].max()
            power = np.clip(power, 0, 65535).astype(np.int64)
            present = rng.random(span) > 0.1
            header = {"beam": beam, "grain": grain, "level": 0, "epoch": 0, "state": STATE_RUN,
                      "prime_start": prime_start, "flush": int(grain == prime_start)}
            spans.append((header, power, present))
            if rng.random() < 0.2:
                spans.append((dict(header, flush=1), None, None))
    return spans


def expected_beats(spans, cleaners, host_mask, span, groups):
    """Model every output beat of the spans."""
    beats = []
    for header, power, present in spans:
        if power is None:
            beats.append(("header_only", header))
            continue
        cleaner = cleaners[header["beam"]]
        present_grid = np.broadcast_to(present[None, :], power.shape)
        values, weights = rfi.clean_span(cleaner, power, present_grid, host_mask,
                                         restart=header["grain"] == header["prime_start"])
        for grain in range(span // 8):
            item = dict(header, grain=header["grain"] + grain,
                        flush=header["flush"] if grain == 0 else 0)
            beats.append(("header", item))
            for group in range(groups):
                for sample in range(8):
                    time = grain * 8 + sample
                    rows = slice(group * 32, (group + 1) * 32)
                    beats.append(("beat", group, time,
                                  [int(v) & 0xFF for v in values[rows, time]],
                                  [int(w) for w in weights[rows, time]]))
    return beats


def check(dut, output, expected):
    """Compare collected beats with the model, beat by beat."""
    assert len(output) == len(expected)
    for index, (got, want) in enumerate(zip(output, expected)):
        if want[0] == "header_only":
            assert got["is_header"] == 1 and got["last"] == 1, f"beat {index} header-only item"
            assert got["header"] == want[1], f"beat {index} header {got['header']} != {want[1]}"
            continue
        if want[0] == "header":
            assert got["is_header"] == 1, f"beat {index} should be a header"
            assert got["header"] == want[1], f"beat {index} header {got['header']} != {want[1]}"
            continue
        _, group, time, values, weights = want
        assert got["is_header"] == 0, f"beat {index} should carry samples"
        assert (got["group"], got["sample"]) == (group, time), f"beat {index} position"
        got_weights = [(got["weight"] >> channel) & 1 for channel in range(32)]
        assert got_weights == weights, f"beat {index} group {group} sample {time} weights"
        assert got["value"] == values, f"beat {index} group {group} sample {time} values"
    dut._log.info("%d output beats match the model", len(output))


async def run_case(dut, seed, channels, span, beams, count, valid_rate, ready_rate, clock=None):
    """Clean random spans and compare with the model, then check the counters."""
    rng = np.random.default_rng(seed)
    pyrng = random.Random(seed)
    settings = settings_for(pyrng)
    host_mask = rng.random(channels) < 0.05
    bench = Bench(dut, pyrng, channels, span, settings, host_mask)
    bench.clock = clock
    await bench.start()
    spans = make_spans(rng, beams, channels, span, count, prime_start=0)
    cleaners = [rfi.Cleaner(settings, channels) for _ in range(beams)]
    expected = expected_beats(spans, cleaners, host_mask, span, channels // 32)
    driver = cocotb.start_soon(bench.drive(spans, valid_rate))
    await bench.collect(len(expected), ready_rate)
    await driver
    check(dut, bench.output, expected)
    for beam in range(beams):
        for name in ("CountExcised", "CountMasked"):
            got = await bench.read_counter(beam, name)
            assert got == cleaners[beam].counters[name], \
                f"beam {beam} {name} {got} != {cleaners[beam].counters[name]}"
        dut._log.info("beam %d counters match: %s", beam, dict(cleaners[beam].counters))


@cocotb.test()
async def rfi_spans_of_8(dut):
    """Two beams of 256 channels with spans of 8 samples and back-pressure."""
    await run_case(dut, 31, 256, 8, 2, 6, 0.9, 0.8)


@cocotb.test()
async def rfi_reset_mid_span(dut):
    """Reset in the middle of a span; fresh spans after it are cleaned as from a fresh start."""
    pyrng = random.Random(34)
    rng = np.random.default_rng(34)
    settings = settings_for(pyrng)
    bench = Bench(dut, pyrng, 256, 8, settings, np.zeros(256, dtype=bool))
    await bench.start()
    spans = make_spans(rng, 2, 256, 8, 2, prime_start=0)
    driver = cocotb.start_soon(bench.drive(spans, 1.0))
    dut.out_ready_i.value = 1
    await ClockCycles(dut.clk_i, 150)
    driver.cancel()
    dut._log.info("resetting in mid-span")
    bench.responder.cancel()
    await run_case(dut, 35, 256, 8, 2, 3, 1.0, 0.9, clock=bench.clock)


@cocotb.test()
async def rfi_spans_of_16(dut):
    """Two beams of 64 channels with spans of 16 samples."""
    await run_case(dut, 32, 64, 16, 2, 4, 1.0, 1.0)


@cocotb.test()
async def rfi_spans_of_32(dut):
    """One beam of 1,024 channels with a span of 32 samples."""
    await run_case(dut, 33, 1024, 32, 1, 2, 1.0, 0.9)


def intake_beats(spans, groups, span):
    """Input beats of the spans as the intake model sees them, with the encoded beat."""
    beats = []
    for header, power, present in spans:
        beats.append(({"is_header": 1, "last": 0, "group": 0},
                      PACKAGE.encode("tile_beat_t", {"is_header": 1, "header": header})))
        for group in range(groups):
            for sample in range(span):
                last = int(group == groups - 1 and sample == span - 1)
                beats.append(({"is_header": 0, "last": last, "group": group},
                              PACKAGE.encode("tile_beat_t", {
                                  "header": header, "group": group, "sample": sample,
                                  "present": int(present[sample]),
                                  "power": [int(p) for p in power[group * 32:(group + 1) * 32,
                                                                  sample]],
                                  "last_group": int(group == groups - 1), "last": last})))
    return beats


def model_intake(beats):
    """Cycles in which the intake model takes beats offered back to back."""
    model = RfiIntake()
    cycles = []
    cycle = 0
    for beat in beats:
        while not model.ready(cycle):
            cycle += 1
        model.take(cycle, beat)
        cycles.append(cycle)
        cycle += 1
    return cycles


@cocotb.test()
async def rfi_intake_pace(dut):
    """Two spans of one beam of 1,024 channels offered back to back at spans of 8, 16 and 32
    samples are taken in exactly the cycles of the intake model that the ingest bench uses."""
    clock = None
    for span in (8, 16, 32):
        pyrng = random.Random(36 + span)
        rng = np.random.default_rng(36 + span)
        bench = Bench(dut, pyrng, 1024, span, settings_for(pyrng), np.zeros(1024, dtype=bool))
        bench.clock = clock
        await bench.start()
        clock = bench.clock
        spans = [entry for entry in make_spans(rng, 1, 1024, span, 2, prime_start=0)
                 if entry[1] is not None]
        beats = intake_beats(spans, bench.groups, span)
        dut.out_ready_i.value = 1

        # Offer every beat from the cycle after the one before it was taken
        taken = []
        cycle = 0
        for _, word in beats:
            dut.in_valid_i.value = 1
            dut.in_data_i.value = word
            while True:
                await ReadOnly()
                accepted = int(dut.in_ready_o.value)
                await RisingEdge(dut.clk_i)
                if accepted:
                    taken.append(cycle)
                    cycle += 1
                    break
                cycle += 1
        dut.in_valid_i.value = 0
        await ClockCycles(dut.clk_i, 500)
        dut.out_ready_i.value = 0

        expected = model_intake([beat for beat, _ in beats])
        taken = [value - taken[0] for value in taken]
        grains = len(spans) * bench.groups * span // GRAIN_SAMPLES
        dut._log.info("span of %d: %d beats in %d cycles, %.1f cycles a grain, model %d cycles",
                      span, len(taken), taken[-1], taken[-1] / grains, expected[-1])
        differ = [index for index, (got, want) in enumerate(zip(taken, expected)) if got != want]
        assert not differ, (f"span of {span}: beat {differ[0]} taken in cycle {taken[differ[0]]}, "
                            f"model {expected[differ[0]]}")


class SpanBufferWord:
    """One code word of a span buffer, read and changed through the macro models."""

    MACROS = {"gen_2048x39": (2048, 39), "gen_256x256": (256, 256), "gen_64x256": (64, 256),
              "gen_256x32": (256, 32), "gen_128x64": (128, 64)}

    def __init__(self, dut, buffer, address):
        ram = dut.gen_buffer[buffer].u_buffer
        first = ram.gen_macro.gen_row[0].gen_column[0]
        scopes = [scope for scope in self.MACROS if hasattr(first, scope)]
        assert scopes, f"no macro model found in {ram._path}"
        depth, width = self.MACROS[scopes[0]]
        row = ram.gen_macro.gen_row[address // depth]
        self.columns = [(getattr(row.gen_column[column], scopes[0]).u_macro.mem[address % depth],
                         width) for column in range(-(-SPAN_CODE_BITS // width))]

    def value(self):
        word, shift = 0, 0
        for handle, width in self.columns:
            word |= int(handle.value) << shift
            shift += width
        return word & ((1 << SPAN_CODE_BITS) - 1)

    def flip(self, bits):
        """Invert code bits, one write per macro column, because a write lands only at the end
        of the time step and a second read would miss the first write."""
        shift = 0
        for handle, width in self.columns:
            mask = sum(1 << (bit - shift) for bit in bits if shift <= bit < shift + width)
            if mask:
                handle.value = int(handle.value) ^ mask
            shift += width


async def watch_errors(dut, events):
    """Record every error event that nsp_rfi hands over."""
    while True:
        await ReadOnly()
        if int(dut.error_valid_o.value) and int(dut.error_ready_i.value):
            events.append(PACKAGE.decode("error_event_t", int(dut.error_o.value)))
        await RisingEdge(dut.clk_i)


async def scrub_pass(dut):
    """Hold the scrub request until the walk wraps and return the number of grants."""
    grants = 0
    dut.scrub_req_i.value = 1
    while True:
        await ReadOnly()
        answer = PACKAGE.decode("scrub_answer_t", int(dut.scrub_answer_o.value))
        grants += answer["gnt"]
        await RisingEdge(dut.clk_i)
        if answer["wrapped"]:
            break
        assert grants <= SCRUB_WORDS, f"the walk did not wrap after {grants} grants"
    dut.scrub_req_i.value = 0
    await ClockCycles(dut.clk_i, 8)
    return grants


def scrub_finds(events):
    """Scrub finds as (kind, unit, beam, word address, RAM number)."""
    return [(event["kind"], event["unit"], event["beam"], event["grain"], event["detail"])
            for event in events]


@cocotb.test()
async def rfi_scrub_span_buffers(dut):
    """The patrol scrub walks the lanes and then both span buffers. A single-bit error in an
    idle span buffer word is corrected and written back, a double-bit error is reported on every
    pass, and spans cleaned while the scrub runs still equal the model."""
    pyrng = random.Random(36)
    rng = np.random.default_rng(36)
    settings = settings_for(pyrng)
    bench = Bench(dut, pyrng, 256, 8, settings, np.zeros(256, dtype=bool))
    await bench.start()
    events = []
    cocotb.start_soon(watch_errors(dut, events))

    # Plant one single-bit and one double-bit error in words that no span has written
    single = SpanBufferWord(dut, 0, SINGLE_WORD)
    double = SpanBufferWord(dut, 1, DOUBLE_WORD)
    clean = single.value()
    assert clean == 0 and double.value() == 0, "span buffer words are not zero after init"
    single.flip([SINGLE_BIT])
    double.flip(DOUBLE_BITS)
    dut._log.info("planted bit %d in buffer 0 word %d and bits %s in buffer 1 word %d",
                  SINGLE_BIT, SINGLE_WORD, DOUBLE_BITS, DOUBLE_WORD)

    # Expect one find of each in the first pass, with the span buffers numbered after the lanes
    corrected = (PACKAGE.constants["ErrScrubCorrectable"], PACKAGE.constants["UnitRfi"], 0,
                 SINGLE_WORD, LANES)
    uncorrectable = (PACKAGE.constants["ErrScrubUncorrectable"], PACKAGE.constants["UnitRfi"], 0,
                     DOUBLE_WORD, LANES + 1)
    grants = await scrub_pass(dut)
    assert grants == SCRUB_WORDS, f"first pass took {grants} grants, expected {SCRUB_WORDS}"
    assert scrub_finds(events) == [corrected, uncorrectable], \
        f"first pass finds {scrub_finds(events)}, expected {[corrected, uncorrectable]}"
    assert single.value() == clean, "the corrected word was not written back"
    dut._log.info("first pass: %d words, both finds reported and the single-bit word repaired",
                  grants)

    # Expect only the uncorrectable word in the second pass
    events.clear()
    await scrub_pass(dut)
    assert scrub_finds(events) == [uncorrectable], f"second pass finds {scrub_finds(events)}"
    dut._log.info("second pass: only the double-bit word is reported")

    # Plant single-bit errors in every word that the spans will use, and start the traffic as
    # the walk reaches the span buffers, so that scrub reads, write-backs and fills meet
    double.flip(DOUBLE_BITS)
    live = [SpanBufferWord(dut, buffer, group * 32 + sample)
            for buffer in range(2) for group in range(8) for sample in range(8)]
    for index, word in enumerate(live):
        word.flip([(index * 37) % SPAN_CODE_BITS])
    dut.scrub_req_i.value = 1
    while int(dut.u_scrub_walk.ram_q.value) != LANES:
        await RisingEdge(dut.clk_i)
    events.clear()
    dut._log.info("planted %d single-bit errors in live words, walk at span buffer 0", len(live))

    # Clean spans with the scrub running and compare with the model
    spans = make_spans(rng, 2, 256, 8, 12, prime_start=0)
    cleaners = [rfi.Cleaner(settings, 256) for _ in range(2)]
    expected = expected_beats(spans, cleaners, np.zeros(256, dtype=bool), 8, 8)
    driver = cocotb.start_soon(bench.drive(spans, 1.0))
    await bench.collect(len(expected), 0.9)
    await driver
    dut.scrub_req_i.value = 0
    check(dut, bench.output, expected)
    kinds = {event["kind"] for event in events}
    assert events, "the scrub corrected no planted word while the spans ran"
    assert kinds <= {PACKAGE.constants["ErrScrubCorrectable"]}, \
        f"error events other than scrub corrections under traffic: {scrub_finds(events)}"
    dut._log.info("spans cleaned under the scrub match the model, %d scrub corrections on the way",
                  len(events))


@cocotb.test()
async def rfi_scrub_meets_fill(dut):
    """A scrub read corrects a span buffer word one to three cycles before a fill writes it.
    The queued write-back must give way, so the drained span still equals the model."""
    pyrng = random.Random(37)
    rng = np.random.default_rng(37)
    settings = settings_for(pyrng)
    bench = Bench(dut, pyrng, 256, 8, settings, np.zeros(256, dtype=bool))
    await bench.start()
    events = []
    cocotb.start_soon(watch_errors(dut, events))

    # Park the walk on the last word that the first span writes for one group
    dut.scrub_req_i.value = 1
    while not (int(dut.u_scrub_walk.ram_q.value) == LANES
               and int(dut.u_scrub_walk.addr_q.value) == RACE_WORD):
        await RisingEdge(dut.clk_i)
    dut.scrub_req_i.value = 0
    target = SpanBufferWord(dut, 0, RACE_WORD)
    target.flip([SINGLE_BIT])
    events.clear()
    dut._log.info("walk parked on span buffer 0 word %d with a planted single-bit error",
                  RACE_WORD)

    # Release one scrub step two cycles before the fill of that group starts
    spans = make_spans(rng, 1, 256, 8, 1, prime_start=0)
    cleaners = [rfi.Cleaner(settings, 256)]
    expected = expected_beats(spans, cleaners, np.zeros(256, dtype=bool), 8, 8)
    driver = cocotb.start_soon(bench.drive(spans, 1.0))
    collector = cocotb.start_soon(bench.collect(len(expected), 1.0))
    collect = dut.u_collect
    grant_cycle = fill_cycle = None
    cycle = 0
    while fill_cycle is None:
        await ReadOnly()
        slot = int(collect.write_slot_q.value)
        group = int(collect.bank_group_q.value) >> (slot * GROUP_W) & ((1 << GROUP_W) - 1)
        bank = int(collect.bank_q.value) >> (slot * BANK_W) & ((1 << BANK_W) - 1)
        done = int(collect.done_q.value) >> (slot * DONE_W) & ((1 << DONE_W) - 1)
        # The answer is registered, so the read took the port a cycle before its grant
        if PACKAGE.decode("scrub_answer_t", int(dut.scrub_answer_o.value))["gnt"]:
            grant_cycle = cycle - 1
        if group == RACE_WORD // 32 and int(dut.buffer_write.value):
            fill_cycle = cycle
        release = (group == RACE_WORD // 32 and bank == BANK_FLIGHT and done == LANES - 2
                   and grant_cycle is None)
        await RisingEdge(dut.clk_i)
        cycle += 1
        dut.scrub_req_i.value = int(release)
        assert cycle < 20000, "the fill of the parked word's group never started"
    dut.scrub_req_i.value = 0
    assert grant_cycle is not None and 1 <= fill_cycle - grant_cycle <= 3, \
        f"scrub read at cycle {grant_cycle} and fill from cycle {fill_cycle} do not meet"
    dut._log.info("scrub read %d cycles before the group's fill", fill_cycle - grant_cycle)

    await collector
    await driver
    check(dut, bench.output, expected)
    corrected = (PACKAGE.constants["ErrScrubCorrectable"], PACKAGE.constants["UnitRfi"], 0,
                 RACE_WORD, LANES)
    assert scrub_finds(events) == [corrected], f"finds {scrub_finds(events)}, expected {corrected}"
    dut._log.info("the write-back gave way to the fill and the span matches the model")


def test_rfi():
    sources = []
    for listing in ("common.f", "common_sim.f", "rfi.f"):
        for line in (nsp_sim.ROOT / "rtl" / listing).read_text().splitlines():
            if line.strip():
                sources.append(nsp_sim.ROOT / line.strip())
    nsp_sim.run("rfi_unit", "nsp_rfi", sources, "test_rfi", HERE)
