"""Ladder unit test: level items against a Python model of the decimation and the grain buffer."""

import pathlib
import random

import cocotb
import cocotb.utils
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

import nsp_sim
from nsptb import svpackage
from nsptb.ramfault import WrapperWord

HERE = pathlib.Path(__file__).resolve().parent
PACKAGE = svpackage.nsp_pkg()

# Reduced-build field widths
BEAM_W = 2
GROUP_W = 5
SPAN_INDEX_W = 5
CHANNELS = 32
MAX_GROUPS = 32
HEADER_FIELDS = [("beam", BEAM_W), ("grain", 32), ("level", 2), ("epoch", 2), ("state", 3),
                 ("prime_start", 32), ("flush", 1)]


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


HEADER_W = sum(width for _, width in HEADER_FIELDS)

# Grain buffer of the reduced build: a header word per item and a word per sample pair of a group
BUFFER_DEPTH = 4096 // 32 * 32 // 2 + 4 * 32 // 8
BUFFER_BANKS = 9
BUFFER_FIRST_RAM = 2
LEVEL_BUFFER_WORDS = 32 * 4 + 32 * 2
CODE_BITS = 72
BEAT_BITS = CHANNELS * 9
READ_AHEAD_WORDS = 12
EMPTY_LATENCY = 10


def pack_array(items, width):
    """Pack a list with element 0 least significant."""
    word = 0
    for index, item in enumerate(items):
        word |= (item & ((1 << width) - 1)) << (index * width)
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


CLEAN_FIELDS = [("is_header", 1), ("header", HEADER_W), ("group", GROUP_W), ("sample", SPAN_INDEX_W),
                ("weight", CHANNELS), ("value", CHANNELS * 8), ("last_group", 1), ("last", 1)]
LADDER_FIELDS = [("is_header", 1), ("header", HEADER_W), ("group", GROUP_W), ("sample", 3),
                 ("weight", CHANNELS * 3), ("value", CHANNELS * 10), ("last", 1)]


def make_item(rng, beam, grain, groups, flush):
    """Return the header and the cleaned beats of one beam-grain."""
    header = {"beam": beam, "grain": grain, "level": 0, "epoch": rng.randrange(4),
              "state": 2, "prime_start": rng.randrange(1 << 16), "flush": flush}
    samples = []
    for group in range(groups):
        rows = []
        for sample in range(8):
            weights = [rng.random() < 0.9 for _ in range(CHANNELS)]
            values = [rng.randrange(-128, 128) if weight else 0 for weight in weights]
            rows.append((values, weights))
        samples.append(rows)
    return header, samples


def expected_items(header, samples):
    """Model the three level items of one beam-grain, or a header-only item."""
    if not samples:
        return [(dict(header, level=0), [])]
    items = []
    for level in range(3):
        item_header = dict(header, level=level, flush=header["flush"] if level == 0 else 0)
        beats = []
        for group, rows in enumerate(samples):
            values = [row[0] for row in rows]
            weights = [[int(w) for w in row[1]] for row in rows]
            for _ in range(level):
                values = [[a + b for a, b in zip(values[2 * k], values[2 * k + 1])]
                          for k in range(len(values) // 2)]
                weights = [[a + b for a, b in zip(weights[2 * k], weights[2 * k + 1])]
                           for k in range(len(weights) // 2)]
            for sample, (value, weight) in enumerate(zip(values, weights)):
                beats.append((group, sample, value, weight))
        items.append((item_header, beats))
    return items


async def start(dut):
    """Hold reset, then start the clock and release reset."""
    dut.rst_ni.value = 0
    dut.clk_i.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await reset(dut)


async def reset(dut):
    """Apply reset for a few cycles, then initialize the buffers."""
    dut.rst_ni.value = 0
    dut.in_valid_i.value = 0
    dut.out_ready_i.value = 0
    dut.error_ready_i.value = 1
    dut.scrub_req_i.value = 0
    dut.init_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await initialize(dut)


async def initialize(dut):
    """Pulse init_i in the first cycle after reset and wait for init_done_o."""
    dut.init_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.init_i.value = 0
    cycles = 0
    while True:
        await ReadOnly()
        if int(dut.init_done_o.value):
            break
        assert not int(dut.in_ready_o.value), "input ready before the buffers are initialized"
        await RisingEdge(dut.clk_i)
        cycles += 1
    dut._log.info("buffers initialized in %d cycles", cycles)
    await RisingEdge(dut.clk_i)


async def drive(dut, rng, items, valid_rate):
    """Drive the cleaned beats of every item with random gaps."""
    for header, samples in items:
        groups = len(samples)
        beats = [pack(CLEAN_FIELDS, {"is_header": 1, "header": pack(HEADER_FIELDS, header),
                                     "group": max(groups - 1, 0), "last": int(not samples)})]
        for group, rows in enumerate(samples):
            for sample, (values, weights) in enumerate(rows):
                beats.append(pack(CLEAN_FIELDS, {
                    "header": pack(HEADER_FIELDS, header), "group": group,
                    "sample": sample + 8 * rng.randrange(4),
                    "weight": pack_array([int(w) for w in weights], 1),
                    "value": pack_array(values, 8),
                    "last_group": int(group == groups - 1),
                    "last": int(group == groups - 1 and sample == 7)}))
        for beat in beats:
            while rng.random() > valid_rate:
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


async def collect(dut, rng, count, ready_rate):
    """Collect `count` output beats under random back-pressure."""
    beats = []
    idle = 0
    while len(beats) < count:
        dut.out_ready_i.value = int(rng.random() < ready_rate)
        await ReadOnly()
        if int(dut.out_valid_o.value) and int(dut.out_ready_i.value):
            beats.append(unpack(LADDER_FIELDS, int(dut.out_data_o.value)))
            idle = 0
        idle += 1
        assert idle < 2000, f"no output beat for 2000 cycles after {len(beats)} of {count}"
        await RisingEdge(dut.clk_i)
    dut.out_ready_i.value = 0
    return beats


def check(items, beats, log):
    """Compare collected beats with the model, item by item."""
    position = 0
    for header, samples in items:
        for item_header, expected in expected_items(header, samples):
            beat = beats[position]
            position += 1
            assert beat["is_header"] == 1, f"beat {position - 1} should be a header"
            got_header = unpack(HEADER_FIELDS, beat["header"])
            assert got_header == item_header, (got_header, item_header)
            assert beat["last"] == int(not expected), "a header-only item ends at its header"
            for index, (group, sample, value, weight) in enumerate(expected):
                beat = beats[position]
                position += 1
                assert beat["is_header"] == 0
                assert beat["group"] == group and beat["sample"] == sample, (beat, group, sample)
                assert unpack_array(beat["value"], 10, CHANNELS, signed=True) == value, \
                    f"level {item_header['level']} group {group} sample {sample} value"
                assert unpack_array(beat["weight"], 3, CHANNELS) == weight
                assert beat["last"] == int(index == len(expected) - 1)
            log.info("item beam %d grain %d level %d matches (%d beats)",
                     item_header["beam"], item_header["grain"], item_header["level"], len(expected))
    assert position == len(beats)


def item_words(samples):
    """Grain buffer words of one item: the header word and one word per sample pair."""
    return 1 + len(samples) * 4


def beat_count(items):
    """Count output beats of all items."""
    return sum(1 + len(samples) * (8 + 4 + 2) + (2 if samples else 0) for _, samples in items)


async def run_items(dut, seed, groups_choices, count, valid_rate, ready_rate):
    """Drive random items and check every output beat."""
    rng = random.Random(seed)
    items = []
    for index in range(count):
        groups = rng.choice(groups_choices)
        if rng.random() < 0.15:
            header, _ = make_item(rng, index % 4, 100 + index // 4, 1, 1)
            items.append((header, []))
        else:
            items.append(make_item(rng, index % 4, 100 + index // 4, groups, int(rng.random() < 0.3)))
    events = []
    watcher = cocotb.start_soon(watch_errors(dut, events))
    driver = cocotb.start_soon(drive(dut, rng, items, valid_rate))
    beats = await collect(dut, rng, beat_count(items), ready_rate)
    await driver
    check(items, beats, dut._log)

    # Check that clean words raised no error event by the last beat
    watcher.cancel()
    assert not events, f"error events on clean words: {[event_key(e) for e in events]}"


@cocotb.test()
async def ladder_random_items(dut):
    """Random beam-grains of 2 to 32 groups with back-pressure on both sides."""
    await start(dut)
    await run_items(dut, 11, [2, 3, 8, MAX_GROUPS], 12, 0.8, 0.7)


@cocotb.test()
async def ladder_full_rate(dut):
    """No back-pressure: every output beat costs one cycle plus a few per item."""
    await start(dut)
    items = 3
    start_time = cocotb.utils.get_sim_time(unit="ns")
    await run_items(dut, 12, [MAX_GROUPS], items, 1.0, 1.0)
    cycles = (cocotb.utils.get_sim_time(unit="ns") - start_time) / 2
    beats = items * (3 + MAX_GROUPS * 14)
    dut._log.info("%d output beats in %d cycles", beats, cycles)
    assert cycles <= beats + 8 * items, f"{beats} beats took {cycles} cycles"


@cocotb.test()
async def ladder_reset_mid_item(dut):
    """Reset in the middle of an item, then a beat in the first cycle after reset."""
    await start(dut)
    rng = random.Random(13)
    items = [make_item(rng, 1, 5, 8, 0)]
    driver = cocotb.start_soon(drive(dut, rng, items, 1.0))
    dut.out_ready_i.value = 1
    await ClockCycles(dut.clk_i, 40)
    driver.cancel()
    dut.rst_ni.value = 0
    dut.in_valid_i.value = 0
    await ClockCycles(dut.clk_i, 2)
    dut.rst_ni.value = 1
    await initialize(dut)
    dut._log.info("reset released mid-item and buffers initialized, driving a fresh item at once")
    await run_items(dut, 14, [4], 2, 1.0, 0.9)


def buffer_word(dut, bank, address):
    """One code word of a grain buffer bank, behind the bank's SECDED wrapper."""
    return WrapperWord(dut.u_grain_buffer.gen_bank[bank].u_ram.u_ram, address)


async def watch_errors(dut, events):
    """Record every error event that the ladder hands over."""
    while True:
        await ReadOnly()
        if int(dut.error_valid_o.value) and int(dut.error_ready_i.value):
            events.append(PACKAGE.decode("error_event_t", int(dut.error_o.value)))
        await RisingEdge(dut.clk_i)


async def count_words(dut, counter):
    """Count the grain buffer words that accepted input beats fill."""
    while True:
        await ReadOnly()
        if int(dut.in_valid_i.value) and int(dut.in_ready_o.value):
            beat = unpack(CLEAN_FIELDS, int(dut.in_data_i.value))
            counter[0] += int(beat["is_header"] or beat["sample"] & 1)
        await RisingEdge(dut.clk_i)


def flag_beat(samples, group, sample):
    """Model a lost buffer beat: every channel of the sample becomes flagged."""
    samples[group][sample] = ([0] * CHANNELS, [False] * CHANNELS)


def event_key(event):
    return (event["kind"], event["unit"], event["beam"], event["grain"], event["detail"])


@cocotb.test()
async def ladder_buffer_empty(dut):
    """An empty buffer offers nothing, then passes an item with a short latency."""
    await start(dut)
    for _ in range(100):
        await ReadOnly()
        assert not int(dut.out_valid_o.value), "output valid from an empty buffer"
        assert int(dut.u_grain_buffer.fill_q.value) == 0
        await RisingEdge(dut.clk_i)
    dut._log.info("no output for 100 cycles from the empty buffer")
    rng = random.Random(15)
    items = [make_item(rng, 2, 40, 2, 0)]
    start_time = cocotb.utils.get_sim_time(unit="ns")
    driver = cocotb.start_soon(drive(dut, rng, items, 1.0))
    while True:
        await ReadOnly()
        if int(dut.out_valid_o.value):
            break
        await RisingEdge(dut.clk_i)
    latency = (cocotb.utils.get_sim_time(unit="ns") - start_time) / 2
    dut._log.info("first output beat %d cycles after the first input beat", latency)
    assert latency <= EMPTY_LATENCY, f"latency {latency} cycles through an empty buffer"
    await RisingEdge(dut.clk_i)
    beats = await collect(dut, rng, beat_count(items), 1.0)
    await driver
    check(items, beats, dut._log)


@cocotb.test()
async def ladder_buffer_full(dut):
    """The buffer takes exactly its depth in words while the output is stalled, refuses the
    next beat, then releases every item in order."""
    await start(dut)
    rng = random.Random(16)
    items = [make_item(rng, index % 4, 200 + index // 4, MAX_GROUPS, 0) for index in range(20)]
    words = [0]
    counter = cocotb.start_soon(count_words(dut, words))
    driver = cocotb.start_soon(drive(dut, rng, items, 1.0))
    previous = -1
    while words[0] != previous:
        previous = words[0]
        await ClockCycles(dut.clk_i, 200)
    await ReadOnly()
    fill = int(dut.u_grain_buffer.fill_q.value)
    read_ahead = words[0] - fill
    dut._log.info("input stopped after %d words, %d held, %d read ahead", words[0], fill,
                  read_ahead)
    assert fill == BUFFER_DEPTH, f"buffer holds {fill} words when it refuses input"
    assert not int(dut.in_ready_o.value), "input ready with a full buffer"
    assert 0 < read_ahead <= READ_AHEAD_WORDS, f"{read_ahead} words read ahead"
    assert words[0] < sum(item_words(samples) for _, samples in items), "input never stopped"
    await RisingEdge(dut.clk_i)
    beats = await collect(dut, rng, beat_count(items), 0.8)
    await driver
    counter.cancel()
    check(items, beats, dut._log)


@cocotb.test()
async def ladder_back_to_back_spans(dut):
    """Three spans of 32 samples for four beams at full input rate, with header-only items."""
    await start(dut)
    rng = random.Random(17)
    items = []
    for span in range(3):
        for beam in range(4):
            groups = rng.choice([2, 4, 8])
            if beam == 3 and span == 1:
                header, _ = make_item(rng, beam, 4 * span, 1, 1)
                items.append((header, []))
                continue
            for grain in range(4):
                items.append(make_item(rng, beam, 4 * span + grain, groups, 0))
    driver = cocotb.start_soon(drive(dut, rng, items, 1.0))
    beats = await collect(dut, rng, beat_count(items), 0.7)
    await driver
    check(items, beats, dut._log)


@cocotb.test()
async def ladder_poisoned_words(dut):
    """Single- and double-bit errors in stored grain buffer words: a corrected word passes
    unchanged, an uncorrectable word flags its beats, and a header survives one bad copy."""
    await start(dut)
    rng = random.Random(18)
    kinds = PACKAGE.constants
    unit = kinds["UnitLadder"]
    events = []
    cocotb.start_soon(watch_errors(dut, events))
    items = [make_item(rng, index, 60, 4, 0) for index in range(4)]
    driver = cocotb.start_soon(drive(dut, rng, items, 1.0))
    await driver
    await ClockCycles(dut.clk_i, 20)
    bases = [sum(item_words(samples) for _, samples in items[:index]) for index in range(4)]
    expected = []

    # Flip one bit of item 1's group 2, samples 4 and 5, in bank 6
    buffer_word(dut, 6, bases[1] + 1 + 2 * 4 + 2).flip([17])
    expected.append((kinds["ErrCorrectable"], unit, 1, 60, 0x8000 | 2))

    # Flip two bits of item 2's group 1, samples 0 and 1, in bank 1: the even beat is lost
    buffer_word(dut, 1, bases[2] + 1 + 1 * 4).flip([3, 40])
    flag_beat(items[2][1], 1, 0)
    expected.append((kinds["ErrUncorrectable"], unit, 2, 60, 0x8000 | 1))

    # Flip two bits of item 3's group 3, samples 6 and 7, in bank 4, which both beats share
    buffer_word(dut, 4, bases[3] + 1 + 3 * 4 + 3).flip([0, 63])
    flag_beat(items[3][1], 3, 6)
    flag_beat(items[3][1], 3, 7)

    # Flip two bits of item 3's header in its first copy
    buffer_word(dut, 0, bases[3]).flip([5, 9])
    expected.insert(2, (kinds["ErrCorrectable"], unit, 3, 60, 0xC000))
    expected.append((kinds["ErrUncorrectable"], unit, 3, 60, 0x8000 | 3))
    dut._log.info("planted errors at words %s", bases)

    beats = await collect(dut, rng, beat_count(items), 0.9)
    check(items, beats, dut._log)
    await ClockCycles(dut.clk_i, 10)
    got = [event_key(event) for event in events]
    dut._log.info("error events %s", got)
    assert got == expected, f"events {got}, expected {expected}"


@cocotb.test()
async def ladder_scrub_finds(dut):
    """The patrol scrub walks into the grain buffer, reports a corrected and an uncorrectable
    word with the bank and the full word address, and writes the corrected word back."""
    await start(dut)
    kinds = PACKAGE.constants
    events = []
    cocotb.start_soon(watch_errors(dut, events))
    single = buffer_word(dut, 0, 5)
    original = single.value(CODE_BITS)
    single.flip([30])
    buffer_word(dut, 0, 7).flip([1, 2])
    dut.scrub_req_i.value = 1
    grants = 0
    while grants < LEVEL_BUFFER_WORDS + 8:
        await ReadOnly()
        grants += int(dut.scrub_answer_o.value) >> 1
        await RisingEdge(dut.clk_i)
    dut.scrub_req_i.value = 0
    await ClockCycles(dut.clk_i, 10)
    got = [event_key(event) for event in events]
    dut._log.info("%d scrub grants, events %s", grants, got)
    expected = [(kinds["ErrScrubCorrectable"], kinds["UnitLadder"], 0, 5, BUFFER_FIRST_RAM),
                (kinds["ErrScrubUncorrectable"], kinds["UnitLadder"], 0, 7, BUFFER_FIRST_RAM)]
    assert got == expected, f"events {got}, expected {expected}"
    assert single.value(CODE_BITS) == original, "the corrected word was not written back"


class EventMerge:
    """Model of the unit's event port: each source keeps its events in order with room for its
    depth, counting the one at the port, a free port takes a level buffer event ahead of a grain
    buffer event, and the event at the port stays until it is taken."""

    LEVEL = 0
    BUFFER = 1
    DEPTHS = (4, 2)

    def __init__(self):
        self.waiting = [[], []]
        self.port = None
        self.level_first = 0
        self.held_ahead = 0

    def room(self, source):
        at_port = int(self.port is not None and self.port[0] == source)
        return len(self.waiting[source]) + at_port < self.DEPTHS[source]

    def step(self, pushes, ready):
        """Advance one cycle with the events pushed by each source and the port's ready."""
        if self.port is not None and self.port[0] == self.BUFFER and self.waiting[self.LEVEL] \
                and not ready:
            self.held_ahead += 1
        if self.port is not None and ready:
            self.port = None
        for source, event in enumerate(pushes):
            if event is not None:
                self.waiting[source].append(event)
        if self.port is None:
            if self.waiting[self.LEVEL] and self.waiting[self.BUFFER]:
                self.level_first += 1
            for source in (self.LEVEL, self.BUFFER):
                if self.waiting[source]:
                    self.port = (source, self.waiting[source].pop(0))
                    break


async def check_event_port(dut, model, taken):
    """Compare the event port and both sources' ready with the model in every cycle."""
    events = dut.u_events
    while True:
        await ReadOnly()
        valid = int(dut.error_valid_o.value)
        assert valid == int(model.port is not None), \
            f"event port valid {valid}, model {model.port}"
        if valid:
            event = event_key(PACKAGE.decode("error_event_t", int(dut.error_o.value)))
            assert event == model.port[1], f"event port shows {event}, model {model.port}"
        assert int(events.level_ready_o.value) == int(model.room(EventMerge.LEVEL))
        assert int(events.buffer_ready_o.value) == int(model.room(EventMerge.BUFFER))
        pushes = []
        for valid_name, ready_name, data_name in (
                ("level_valid_i", "level_ready_o", "level_event_i"),
                ("buffer_valid_i", "buffer_ready_o", "buffer_event_i")):
            pushed = int(getattr(events, valid_name).value) and int(getattr(events, ready_name).value)
            pushes.append(event_key(PACKAGE.decode("error_event_t",
                                                   int(getattr(events, data_name).value)))
                          if pushed else None)
        ready = int(dut.error_ready_i.value)
        if valid and ready:
            taken.append(model.port[1])
        model.step(pushes, ready)
        await RisingEdge(dut.clk_i)


async def stall_events(dut, rng, ready_rate):
    """Take events from the port at a random rate."""
    while True:
        dut.error_ready_i.value = int(rng.random() < ready_rate)
        await RisingEdge(dut.clk_i)


async def poison_level_buffers(dut, rng, items, expected):
    """Flip one bit in some level-1 and level-2 words of every item after its pass wrote them and
    before its drain reads them."""
    unit = PACKAGE.constants["UnitLadder"]
    correctable = PACKAGE.constants["ErrCorrectable"]
    for header, samples in items:
        for state, ram, words_per_group, code_bits in ((1, dut.u_level1_buffer, 4, 6 * CODE_BITS),
                                                       (3, dut.u_level2_buffer, 2, 7 * CODE_BITS)):
            while True:
                await RisingEdge(dut.clk_i)
                await ReadOnly()
                if int(dut.state_q.value) == state:
                    break
            await FallingEdge(dut.clk_i)
            for group in rng.sample(range(len(samples)), 2):
                word = group * words_per_group + rng.randrange(words_per_group)
                WrapperWord(ram, word).flip([rng.randrange(code_bits)])
                expected.append((correctable, unit, header["beam"], header["grain"], group))


@cocotb.test()
async def ladder_error_merge(dut):
    """Level buffer and grain buffer events meet at a slow event port: the port follows the
    merge model in every cycle, and every planted error is reported once."""
    await start(dut)
    rng = random.Random(19)
    kinds = PACKAGE.constants
    unit = kinds["UnitLadder"]
    items = [make_item(rng, index % 4, 70 + index // 4, 4, 0) for index in range(6)]
    driver = cocotb.start_soon(drive(dut, rng, items, 1.0))
    await driver
    await ClockCycles(dut.clk_i, 20)

    # Flip one bit of the header word, the first pair word and one more pair word of every item
    # behind the read-ahead. The first two are found while the item before drains its levels.
    bases = [sum(item_words(samples) for _, samples in items[:index]) for index in range(6)]
    expected = []
    for index in range(1, 6):
        header = items[index][0]
        buffer_word(dut, rng.randrange(BUFFER_BANKS), bases[index]).flip([rng.randrange(64)])
        expected.append((kinds["ErrCorrectable"], unit, header["beam"], header["grain"], 0xC000))
        for group, pair in ((0, 0), (rng.randrange(1, 4), rng.randrange(4))):
            word = bases[index] + 1 + group * 4 + pair
            buffer_word(dut, rng.randrange(BUFFER_BANKS), word).flip([rng.randrange(64)])
            expected.append((kinds["ErrCorrectable"], unit, header["beam"], header["grain"],
                             0x8000 | group))
    dut._log.info("planted %d grain buffer errors", len(expected))

    model = EventMerge()
    taken = []
    checker = cocotb.start_soon(check_event_port(dut, model, taken))
    staller = cocotb.start_soon(stall_events(dut, rng, 0.25))
    poisoner = cocotb.start_soon(poison_level_buffers(dut, rng, items, expected))
    beats = await collect(dut, rng, beat_count(items), 0.9)
    check(items, beats, dut._log)
    await poisoner
    staller.cancel()
    dut.error_ready_i.value = 1
    await ClockCycles(dut.clk_i, 20)
    checker.cancel()
    dut._log.info("%d events, a level event went first %d times, a grain buffer event held the "
                  "port ahead of a level event for %d cycles", len(taken), model.level_first,
                  model.held_ahead)
    assert sorted(taken) == sorted(expected), f"events {taken}, expected {expected}"
    assert model.level_first > 0, "no level buffer event met a waiting grain buffer event"
    assert model.held_ahead > 0, "no grain buffer event held the port ahead of a level event"


def test_ladder():
    nsp_sim.run("ladder", "nsp_ladder",
                nsp_sim.rtl("common/nsp_secded_pkg.sv", "common/nsp_secded_72_64_enc.sv",
                            "common/nsp_secded_72_64_dec.sv", "common/nsp_ram_pkg.sv",
                            "common/nsp_ram_1rw.sv", "common/nsp_init_walk.sv",
                            "common/nsp_ram_1r1w.sv", "common/nsp_fifo_sync.sv",
                            "common/nsp_ecc_ram.sv", "common/nsp_scrub_walk.sv",
                            "common/nsp_skid_buffer.sv",
                            "common/fakeram/fakeram7_2048x39.sv", "common/fakeram/fakeram7_256x256.sv",
                            "common/fakeram/fakeram7_64x256.sv", "common/fakeram/fakeram7_256x32.sv",
                            "common/fakeram/fakeram7_128x64.sv",
                            "common/fakeram/fakeregfile_128x64.sv",
                            "common/fakeram/fakeregfile_64x64.sv",
                            "common/fakeram/fakeregfile_32x46.sv", "ladder/nsp_ladder_buffer.sv",
                            "ladder/nsp_ladder_events.sv", "ladder/nsp_ladder.sv"),
                "test_ladder", HERE)
