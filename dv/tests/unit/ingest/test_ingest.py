"""Ingest unit tests: tile stream, events and counters against the window model."""

import math
import pathlib
import random

import cocotb
import cocotb.utils
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
import pytest

import ingest_model as im
from nsptb.rfi_intake import RFI_GRAIN, RFI_READ, RFI_SPAN_END, RFI_TAIL, RfiIntake

HERE = pathlib.Path(__file__).resolve().parent

# Reduced-build field widths
BEAM_W = 2
GROUP_W = 5
SPAN_INDEX_W = 5
MAX_BEAMS = 4
HEADER_FIELDS = [("beam", BEAM_W), ("grain", 32), ("level", 2), ("epoch", 2), ("state", 3),
                 ("prime_start", 32), ("flush", 1)]
TILE_FIELDS = [("is_header", 1), ("header", sum(w for _, w in HEADER_FIELDS)), ("group", GROUP_W),
               ("sample", SPAN_INDEX_W), ("present", 1), ("power", 512), ("last_group", 1),
               ("last", 1)]
ERROR_FIELDS = [("kind", 5), ("unit", 4), ("beam", BEAM_W), ("grain", 32), ("detail", 16)]
# The mode fields lead config_t, so they are placed from its most significant bit
CONFIG_BEAMS_FROM_TOP = 4
CONFIG_CHANNELS_FROM_TOP = 8
CONFIG_SPAN_FROM_TOP = 14
SPAN_CODES = {8: 0, 16: 1, 32: 2}
EPOCH = 2
LEVELS = 3
GRAIN_SAMPLES = 8
COUNTER_READ_LATENCY = 2
BEAM_LOOKUP_LATENCY = 3
QUERY_FIELDS = [("valid", 1), ("beam", BEAM_W), ("grain", 32)]
REPLY_FIELDS = [("valid", 1), ("state", 3), ("prime_start", 32)]
COUNTER_READ_FIELDS = [("valid", 1), ("beam", BEAM_W), ("index", 8)]
# nsp_ctrl of the full build: a commit applied at a frame boundary stamps 256 prime starts one a
# cycle, with one cycle more for a lookup's restart stamp, and takes no confirmed jump until then.
# The error merge grants ingest one event in every ten, one per unit.
FULL_WALK_CYCLES = 256 + 2
ERROR_SOURCES = 10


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


def decode_beat(word):
    beat = unpack(TILE_FIELDS, word)
    beat.update(unpack(HEADER_FIELDS, beat.pop("header")))
    if not beat["present"]:
        beat["power"] = 0
    return beat


def issued_items(beats):
    """Work items behind the headers: one per level and grain of a span, one per flush item."""
    items = 0
    span = 0
    for beat in beats:
        if beat["is_header"]:
            items += LEVELS * span // GRAIN_SAMPLES + beat["last"]
            span = 0
        else:
            span = max(span, beat["sample"] + 1)
    return items + LEVELS * span // GRAIN_SAMPLES


def describe(beat):
    return {key: (hex(value) if key == "power" else value) for key, value in beat.items()}


class Bench:
    """Drives packets, collects the tile stream and events, and keeps the model in step."""

    def __init__(self, dut, seed, beams, channels, span, flush_cycles=3000, frame_grains=4,
                 valid_rate=1.0, ready_rate=1.0, prime_start=None, error_ready_rate=1.0,
                 rfi_intake=False, control_walk=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.beams = beams
        self.channels = channels
        self.span = span
        self.flush_cycles = flush_cycles
        self.frame_grains = frame_grains
        self.valid_rate = valid_rate
        self.ready_rate = ready_rate
        self.ticks = []
        self.error_ready_rate = error_ready_rate
        self.spans = []
        self.initial_prime_start = list(prime_start or [0] * beams)
        self.prime_start = list(self.initial_prime_start)
        self.model = im.IngestModel(beams, channels, span, self.prime_start, EPOCH, frame_grains)
        self.states = [im.RUN] * MAX_BEAMS
        self.timeline = []
        self.beats = []
        self.events = []
        self.issues = 0
        self.accepted = []
        self.stalls = 0
        self.tasks = []
        self.intake = RfiIntake() if rfi_intake else None
        self.control_walk = control_walk
        self.packet_ends = []
        self.ready_edges = []

    def clear(self):
        """Start the model and every record afresh, as after a reset."""
        self.prime_start = list(self.initial_prime_start)
        self.model = im.IngestModel(self.beams, self.channels, self.span, self.prime_start, EPOCH,
                                    self.frame_grains)
        self.timeline = []
        self.beats = []
        self.events = []
        self.spans = []
        self.issues = 0
        self.ticks = []
        self.accepted = []
        self.stalls = 0

    def config_word(self):
        width = len(self.dut.config_i)
        word = (self.beams.bit_length() - 1) << (width - CONFIG_BEAMS_FROM_TOP)
        word |= (self.channels.bit_length() - 1) << (width - CONFIG_CHANNELS_FROM_TOP)
        word |= SPAN_CODES[self.span] << (width - CONFIG_SPAN_FROM_TOP)
        return word

    async def answer_queries(self):
        """Answer beam lookups as the control unit does, a fixed number of cycles later."""
        dut = self.dut
        due = {}
        cycle = 0
        while True:
            await RisingEdge(dut.clk_i)
            cycle += 1
            dut.beam_reply_i.value = due.pop(cycle, 0)
            await ReadOnly()
            query = unpack(QUERY_FIELDS, int(dut.beam_query_o.value))
            if query["valid"]:
                beam = query["beam"]
                self.timeline.append((self.cycle(), "query", query["grain"]))
                due[cycle + BEAM_LOOKUP_LATENCY] = pack(REPLY_FIELDS, {
                    "valid": 1, "state": self.states[beam],
                    "prime_start": self.prime_start[beam] if beam < self.beams else 0})

    async def reset(self, cycles=5):
        dut = self.dut
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, cycles)
        dut.rst_ni.value = 1

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        dut.rst_ni.value = 0
        dut.s_axis_tvalid_i.value = 0
        dut.s_axis_tdata_i.value = 0
        dut.s_axis_tlast_i.value = 0
        dut.config_i.value = self.config_word()
        dut.epoch_i.value = EPOCH
        dut.init_i.value = 0
        dut.scrub_req_i.value = 0
        dut.beam_reply_i.value = 0
        dut.jump_taken_i.value = 0
        dut.flush_cycles_i.value = self.flush_cycles
        dut.frame_grains_i.value = self.frame_grains
        dut.tile_ready_i.value = 0
        dut.error_ready_i.value = 1
        dut.counter_read_i.value = 0
        await ClockCycles(dut.clk_i, 5)
        dut.rst_ni.value = 1
        self.start_monitors()
        await self.pulse_init()
        await self.wait_ready()

    async def pulse_init(self):
        """Request initialization in the first cycle after reset."""
        self.dut.init_i.value = 1
        await RisingEdge(self.dut.clk_i)
        self.dut.init_i.value = 0

    def start_monitors(self):
        self.tasks = [cocotb.start_soon(self.watch_tiles()), cocotb.start_soon(self.watch_events()),
                      cocotb.start_soon(self.answer_queries())]

    def stop_monitors(self):
        for task in self.tasks:
            task.cancel()
        self.tasks = []

    async def wait_ready(self, limit=20000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            if int(self.dut.s_axis_tready_o.value):
                await RisingEdge(self.dut.clk_i)
                return
        raise AssertionError("input never became ready after reset")

    async def watch_tiles(self):
        dut = self.dut
        tready = 0
        while True:
            if self.intake:
                dut.tile_ready_i.value = int(self.intake.ready(self.cycle()))
            else:
                dut.tile_ready_i.value = int(self.rng.random() < self.ready_rate)
            await ReadOnly()
            if int(dut.tile_valid_o.value) and int(dut.tile_ready_i.value):
                self.beats.append(decode_beat(int(dut.tile_o.value)))
                if self.intake:
                    self.intake.take(self.cycle(), self.beats[-1])
            if int(dut.s_axis_tready_o.value) != tready:
                self.ready_edges.append((self.cycle(), int(dut.s_axis_tready_o.value)))
            tready = int(dut.s_axis_tready_o.value)
            if int(dut.frame_tick_o.value):
                self.ticks.append(int(dut.grain_o.value))
                self.timeline.append((self.cycle(), "tick", int(dut.grain_o.value)))
            if int(dut.issue_o.value) >> 2:
                self.issues += 1
            if int(dut.span_valid_o.value):
                self.spans.append((int(dut.span_beam_o.value), int(dut.span_grain_o.value),
                                   int(dut.span_missing_o.value), int(dut.span_complete_o.value)))
                self.timeline.append((self.cycle(), "span", int(dut.span_grain_o.value)))
            await RisingEdge(dut.clk_i)

    async def watch_events(self):
        dut = self.dut
        while True:
            if self.control_walk is not None:
                dut.error_ready_i.value = int(self.cycle() % ERROR_SOURCES == 0)
            else:
                dut.error_ready_i.value = int(self.rng.random() < self.error_ready_rate)
            await ReadOnly()
            if int(dut.error_valid_o.value) and int(dut.error_ready_i.value):
                event = unpack(ERROR_FIELDS, int(dut.error_o.value))
                self.events.append((event["kind"], event["unit"], event["beam"], event["grain"],
                                    event["detail"], int(dut.error_span_o.value)))
                if event["kind"] == im.ERR_SEQ_JUMP and event["detail"] & 1:
                    self.timeline.append((self.cycle(), "jump", event["grain"]))
                    cocotb.start_soon(self.prime_after_jump(event["grain"], self.cycle()))
            await RisingEdge(dut.clk_i)

    async def prime_after_jump(self, grain, sent):
        """Prime the searching beams at the jump's grain as the control unit does, then tell
        ingest a few cycles later. With the control unit's walk, the jump is taken the cycle after
        it leaves the error merge, or once a walk started by the latest frame boundary ends."""
        for beam in range(self.beams):
            if self.states[beam] in im.SEARCHING:
                self.states[beam] = im.PRIME
                self.prime_start[beam] = grain
        if self.control_walk is None:
            await ClockCycles(self.dut.clk_i, self.rng.randint(1, 8))
        else:
            ticks = [cycle for cycle, kind, _ in self.timeline if kind == "tick"]
            taken = max([sent + 1] + [tick + self.control_walk for tick in ticks[-1:]])
            await RisingEdge(self.dut.clk_i)
            while self.cycle() < taken + 1:
                await RisingEdge(self.dut.clk_i)
        self.dut.jump_taken_i.value = 1
        self.timeline.append((self.cycle(), "taken", grain))
        await RisingEdge(self.dut.clk_i)
        self.dut.jump_taken_i.value = 0

    async def send_packet(self, packet):
        dut = self.dut
        beats = packet.beats()
        for position, beat in enumerate(beats):
            while self.rng.random() > self.valid_rate:
                dut.s_axis_tvalid_i.value = 0
                await RisingEdge(dut.clk_i)
            dut.s_axis_tvalid_i.value = 1
            dut.s_axis_tdata_i.value = beat
            dut.s_axis_tlast_i.value = int(position == len(beats) - 1)
            while True:
                await ReadOnly()
                ready = int(dut.s_axis_tready_o.value)
                cycle = self.cycle()
                await RisingEdge(dut.clk_i)
                if ready:
                    self.accepted.append(cycle)
                    break
                self.stalls += 1
        self.packet_ends.append(self.accepted[-1])
        dut.s_axis_tvalid_i.value = 0

    def cycle(self):
        return cocotb.utils.get_sim_time("ns") // 2

    async def run(self, stream):
        """Send a stream of packets and markers, applying each to the model as it is sent."""
        for item in stream:
            if isinstance(item, im.Packet):
                await self.send_packet(item)
                self.model.packet(item)
            elif item[0] == "flush":
                await ClockCycles(self.dut.clk_i, self.flush_cycles + 300)
                self.model.flush()
            elif item[0] == "sync":
                await self.drain()
            elif item[0] == "state":
                await self.drain()
                _, beam, state = item
                self.states[beam] = state
                self.model.state[beam] = state
            elif item[0] == "mode":
                await self.drain()
                _, self.beams, self.channels, self.span = item
                self.model.reconfigure(self.beams, self.channels, self.span)
                self.dut.config_i.value = self.config_word()
                await ClockCycles(self.dut.clk_i, 50)
            elif item[0] == "idle":
                await ClockCycles(self.dut.clk_i, item[1])
            else:
                raise ValueError(item)

    async def drain(self, limit=200000):
        """Wait until the tile stream has caught up with the model."""
        for _ in range(limit):
            if len(self.beats) >= len(self.model.beats):
                break
            await RisingEdge(self.dut.clk_i)
        await ClockCycles(self.dut.clk_i, 200)

    async def read_counter(self, beam, index):
        dut = self.dut
        await RisingEdge(dut.clk_i)
        dut.counter_read_i.value = pack(COUNTER_READ_FIELDS, {"valid": 1, "beam": beam,
                                                              "index": index})
        await RisingEdge(dut.clk_i)
        dut.counter_read_i.value = 0
        await ReadOnly()
        assert int(dut.counter_data_o.value) == 0, "counter data before its cycle"
        for _ in range(COUNTER_READ_LATENCY - 1):
            await RisingEdge(dut.clk_i)
        await ReadOnly()
        value = int(dut.counter_data_o.value)
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert int(dut.counter_data_o.value) == 0, "counter data held past its cycle"
        return value

    async def finish(self, check_counters=True):
        """Drain and compare the tile stream, the events and the counters with the model."""
        await self.drain()
        log = self.dut._log
        expected = self.model.beats
        log.info("comparing %d tile beats with the model", len(expected))
        for position, (got, want) in enumerate(zip(self.beats, expected)):
            assert got == want, (f"beat {position} differs\n got  {describe(got)}\n"
                                 f" want {describe(want)}")
        assert len(self.beats) == len(expected), (len(self.beats), len(expected))
        log.info("comparing %d error events", len(self.model.events))
        lost = int(self.dut.error_lost_o.value)
        if self.error_ready_rate < 1.0:
            remaining = list(self.model.events)
            for event in self.events:
                assert event in remaining, f"unexpected event {event}"
                remaining.remove(event)
            log.info("%d events delivered, %d counted as lost", len(self.events), lost)
            assert len(remaining) == lost, (len(remaining), lost)
        else:
            assert sorted(self.events) == sorted(self.model.events), (
                f"events differ\n got  {sorted(self.events)}\n want {sorted(self.model.events)}")
            assert lost == 0
        assert self.spans == self.model.spans, (
            f"span status differs\n got  {self.spans}\n want {self.model.spans}")
        items = issued_items(self.beats)
        log.info("comparing %d issue pulses", items)
        assert self.issues == items, (self.issues, items)
        log.info("comparing %d frame ticks", len(self.model.ticks))
        assert self.ticks == self.model.ticks, (self.ticks, self.model.ticks)
        self.model.check_accounting()
        if check_counters:
            await RisingEdge(self.dut.clk_i)
            for beam in range(self.beams):
                for index, name in enumerate(im.COUNTER_NAMES):
                    value = await self.read_counter(beam, index)
                    want = self.model.counters[beam][index] & 0xFFFFFFFF
                    assert value == want, f"beam {beam} counter {name}: got {value}, want {want}"
            log.info("counters match for %d beams", self.beams)


def payload(rng, count):
    return [[rng.randrange(1 << 16) for _ in range(32)] for _ in range(count)]


def round_packets(bench, seq, samples=None, skip=()):
    """Every packet of one sequence round in global order."""
    packets = []
    for beam in range(bench.beams):
        for group in range(bench.channels // 32):
            if (beam, group) in skip:
                continue
            count = samples(beam, group) if samples else bench.span
            packets.append(im.Packet(beam, 32 * group, seq, payload(bench.rng, count)))
    return packets


def shuffle_within(rng, packets, reach=im.WINDOW):
    """Permute a stream so every packet stays within reach places of its position."""
    keys = [position + rng.uniform(0, reach - 1) for position in range(len(packets))]
    return [packet for _, packet in sorted(zip(keys, packets), key=lambda pair: pair[0])]


@cocotb.test()
async def in_order_throughput(dut):
    """In-order full packets at one beat a cycle with no back-pressure."""
    bench = Bench(dut, 1, beams=4, channels=256, span=8, prime_start=[0, 1, 2, 3])
    await bench.start()
    stream = []
    for seq in range(6):
        stream += round_packets(bench, seq)
    await bench.run(stream)
    first, last = bench.accepted[0], bench.accepted[-1]
    beats = len(bench.accepted)
    dut._log.info("accepted %d beats in %d cycles", beats, last - first + 1)
    assert last - first + 1 == beats, "input did not take one beat a cycle"
    assert bench.stalls == 0
    dut._log.info("sending a permuted stream at full rate")
    bench.accepted = []
    stream = []
    for seq in range(6, 14):
        stream += round_packets(bench, seq)
    await bench.run(shuffle_within(bench.rng, stream))
    first, last = bench.accepted[0], bench.accepted[-1]
    dut._log.info("accepted %d beats in %d cycles", len(bench.accepted), last - first + 1)
    assert last - first + 1 == len(bench.accepted), "input did not take one beat a cycle"
    assert bench.stalls == 0
    await bench.finish()


@cocotb.test()
async def permuted_order(dut):
    """Packets permuted within 16 places, short packets, output back-pressure."""
    bench = Bench(dut, 2, beams=4, channels=128, span=16, valid_rate=0.8, ready_rate=0.5)
    await bench.start()
    stream = []
    for seq in range(10):
        stream += round_packets(bench, seq, samples=lambda b, g: bench.rng.choice([16, 16, 9, 1]))
    await bench.run(shuffle_within(bench.rng, stream))
    await bench.finish()


@cocotb.test()
async def rejections(dut):
    """Every rejection cause, with and without a good copy of the packet later."""
    bench = Bench(dut, 3, beams=4, channels=128, span=8)
    await bench.start()
    rng = bench.rng
    stream = round_packets(bench, 0)
    good = round_packets(bench, 1)
    bad = [
        im.Packet(0, 0, 1, payload(rng, 8), bad_crc=True),
        im.Packet(0, 32, 1, payload(rng, 8), fmt=0x4F),
        im.Packet(0, 64, 1, [], count=0),
        im.Packet(0, 96, 1, payload(rng, 8), count=9, beat_delta=-2),
        im.Packet(1, 0, 1, payload(rng, 8), beat_delta=1),
        im.Packet(1, 32, 1, payload(rng, 8), beat_delta=-1),
        im.Packet(1, 48, 1, payload(rng, 8)),
        im.Packet(1, 128, 1, payload(rng, 8)),
        im.Packet(5, 0, 1, payload(rng, 8)),
        im.Packet(6, 0, 1, payload(rng, 8), bad_crc=True),
        im.Packet(2, 0, 1, payload(rng, 4), count=4, beat_delta=40),
        im.Packet(2, 32, 1, [], count=1),
        im.Packet(2, 64, 1, payload(rng, 8), beat_delta=60),
    ]
    stream += bad
    # Good copies refill some rejected slots, the rest stay rejected
    stream += [packet for packet in good if (packet.beam, packet.channel) not in
               {(0, 0), (0, 32), (0, 96), (1, 0)}]
    stream += round_packets(bench, 2)
    await bench.run(stream)
    await bench.finish()


@cocotb.test()
async def duplicates_and_late(dut):
    """Duplicates inside the window and just behind the head, late packets further back."""
    bench = Bench(dut, 4, beams=2, channels=256, span=8)
    await bench.start()
    first = round_packets(bench, 0)
    second = round_packets(bench, 1)
    third = round_packets(bench, 2)
    stream = first[:8] + [first[7], first[3]]
    stream += first[8:] + [first[0]]
    stream += second[:10] + [second[9], first[15], first[0]]
    stream += second[10:] + [second[0], first[14]]
    stream += third + [third[15], second[5], third[0]]
    await bench.run(stream)
    await bench.finish()


@cocotb.test()
async def late_within_round(dut):
    """Packets more than 16 places behind the head but within a round are late, not jumps."""
    bench = Bench(dut, 15, beams=4, channels=256, span=8)
    await bench.start()
    first = round_packets(bench, 0)
    second = round_packets(bench, 1)
    stream = first + second[:20] + [first[10], first[25], second[2]] + second[20:]
    await bench.run(stream)
    await bench.finish()


@cocotb.test()
async def stalled_beam(dut):
    """One beam stops sending: its tiles become gaps while the other beams pass untouched."""
    bench = Bench(dut, 5, beams=4, channels=256, span=8, ready_rate=0.7)
    await bench.start()
    stream = []
    for seq in range(8):
        skip = {(2, group) for group in range(8)} if seq >= 2 else set()
        stream += round_packets(bench, seq, skip=skip)
    await bench.run(shuffle_within(bench.rng, stream, 6))
    await bench.finish()
    healthy = [beat for beat in bench.beats if beat["beam"] != 2 and not beat["is_header"]]
    lost = [(beat["beam"], beat["grain"], beat["group"]) for beat in healthy if not beat["present"]]
    assert not lost, f"a healthy beam lost samples: {sorted(set(lost))}"


@cocotb.test()
async def flush_timer(dut):
    """A trailing gap is released by the flush timer, and traffic then resumes."""
    bench = Bench(dut, 6, beams=2, channels=256, span=8, flush_cycles=400)
    await bench.start()
    first = round_packets(bench, 0)
    second = round_packets(bench, 1)
    stream = first[:5] + first[6:9] + [("flush",)]
    stream += [first[5]] + first[9:] + [("flush",)]
    stream += second[:3] + [("flush",), ("flush",)] + second[3:]
    await bench.run(stream)
    await bench.finish()


@cocotb.test()
async def sequence_jump(dut):
    """One beam jumps ahead and is rejected, its record expires, then two beams confirm a jump."""
    bench = Bench(dut, 7, beams=4, channels=64, span=8)
    await bench.start()
    rng = bench.rng
    stream = []
    for seq in range(8):
        round_stream = round_packets(bench, seq)
        if seq == 2:
            round_stream[2] = im.Packet(1, 0, seq + 6, payload(rng, 8))
            round_stream[3] = im.Packet(1, 32, seq + 6, payload(rng, 8))
        if seq == 6:
            # The record of beam 1 has expired, so this jump is rejected and not confirmed
            round_stream[4] = im.Packet(2, 0, seq + 6, payload(rng, 8))
        stream += round_stream
    stream += [("sync",)]
    later = round_packets(bench, 100) + round_packets(bench, 101)
    stream += [later[2], later[4]] + later[0:2] + later[3:4] + later[5:]
    await bench.run(stream)
    await bench.finish()
    healthy = [beat for beat in bench.beats
               if beat["beam"] not in (1, 2) and not beat["is_header"] and beat["grain"] < 8]
    assert all(beat["present"] for beat in healthy), "a healthy beam lost samples"
    confirmed = [event for event in bench.events if event[0] == im.ERR_SEQ_JUMP and event[4] == 1]
    assert confirmed and confirmed[-1][3] == 100, confirmed


@cocotb.test()
async def sequence_restart(dut):
    """The sender restarts its sequence numbers: two beams confirm and the head moves back."""
    bench = Bench(dut, 12, beams=4, channels=64, span=32, ready_rate=0.8, frame_grains=5)
    await bench.start()
    stream = []
    for seq in range(50, 53):
        stream += round_packets(bench, seq)
    stream += round_packets(bench, 0) + round_packets(bench, 1) + [("flush",)]
    await bench.run(stream)
    await bench.finish()


@cocotb.test()
async def beam_states(dut):
    """OFF and QUARANTINE beams: flagged counts, flush items on leaving, prime-start flush."""
    bench = Bench(dut, 8, beams=4, channels=64, span=32, prime_start=[0, 0, 2, 5],
                  ready_rate=0.6)
    await bench.start()
    stream = []
    for seq in range(2):
        stream += round_packets(bench, seq)
    stream += [("state", 1, im.OFF), ("state", 2, im.QUARANTINE)]
    for seq in range(2, 4):
        stream += round_packets(bench, seq, skip={(2, 1)})
    stream += [("state", 1, im.PRIME), ("state", 2, im.REJOIN)]
    for seq in range(4, 6):
        stream += round_packets(bench, seq)
    await bench.run(stream)
    await bench.finish()


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset in mid-traffic, a beat offered in the first cycle after reset, then a clean run."""
    bench = Bench(dut, 9, beams=4, channels=128, span=8, ready_rate=0.5)
    await bench.start()
    traffic = cocotb.start_soon(bench.run(round_packets(bench, 0) + round_packets(bench, 1)))
    await ClockCycles(dut.clk_i, 150)
    traffic.cancel()
    bench.stop_monitors()
    dut.rst_ni.value = 0
    dut.s_axis_tvalid_i.value = 0
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert int(dut.s_axis_tready_o.value) == 0, "tready high in reset"
    assert int(dut.tile_valid_o.value) == 0, "tile valid in reset"
    await ClockCycles(dut.clk_i, 3)
    bench.clear()
    dut.rst_ni.value = 1
    bench.start_monitors()
    cocotb.start_soon(bench.pulse_init())
    dut._log.info("reset released, sending from the first cycle")
    await bench.run(round_packets(bench, 7) + round_packets(bench, 8))
    assert bench.stalls > 0, "the first beat after reset was taken during initialization"
    await bench.finish()


@cocotb.test()
async def long_random(dut):
    """Random mix of permutation, short packets, losses, rejections and back-pressure."""
    bench = Bench(dut, 10, beams=4, channels=256, span=8, valid_rate=0.9, ready_rate=0.7,
                  frame_grains=3)
    await bench.start()
    rng = bench.rng
    stream = []
    for seq in range(12):
        for packet in round_packets(bench, seq, samples=lambda b, g: rng.choice([8, 8, 8, 5])):
            roll = rng.random()
            if roll < 0.05:
                continue
            if roll < 0.08:
                packet.bad_crc = True
            stream.append(packet)
            if rng.random() < 0.03:
                stream.append(packet)
    await bench.run(shuffle_within(rng, stream))
    await bench.finish()


def payload_word(dut, half, bank, address):
    """Return the first macro column holding one payload word."""
    ram = dut.u_store.gen_half[half].gen_bank[bank].u_ram.u_ram.gen_macro
    row = ram.gen_row[address // 256].gen_column[0]
    return row.gen_256x32.u_macro.mem[address % 256]


@cocotb.test()
async def payload_errors(dut):
    """Single-bit payload errors are corrected, double-bit errors flag their sample."""
    bench = Bench(dut, 11, beams=2, channels=128, span=8)
    await bench.start()
    packets = round_packets(bench, 0)
    # Hold the head on the first packet so the others stay in their buffers
    await bench.run(packets[1:] + [("idle", 100)])
    window = dut.u_window
    for position, sample, bits in [(2, 3, 0b11), (5, 0, 0b11), (5, 7, 0b11), (6, 4, 0b01)]:
        index = position
        buffer = int(window.ring_buffer_q[index % 32].value)
        address = buffer * 32 + sample
        word = payload_word(dut, 0, 1, address)
        word.value = int(word.value) ^ bits
        dut._log.info("flipped bits %s of packet %d sample %d at word %d", bin(bits), position,
                      sample, address)
        if bits == 0b11:
            bench.model.poisoned.add((index, sample))
        else:
            beam, group = divmod(position, 4)
            bench.model.events.append((im.ERR_CORRECTABLE, im.UNIT_INGEST, beam, 0,
                                       (group << 5) | sample, 0))
    await bench.run([packets[0]] + round_packets(bench, 1))
    await bench.finish()


@cocotb.test()
async def mode_change(dut):
    """A new beam count, channel count and span restart the window at the next packet."""
    bench = Bench(dut, 14, beams=4, channels=128, span=8, frame_grains=1)
    await bench.start()
    stream = []
    for seq in range(3):
        stream += round_packets(bench, seq)
    stream += round_packets(bench, 3)[:5]
    stream += [("mode", 2, 256, 16)]
    await bench.run(stream)
    stream = []
    for seq in range(7, 10):
        stream += round_packets(bench, seq)
    await bench.run(shuffle_within(bench.rng, stream))
    await bench.finish()


@cocotb.test()
async def event_backpressure(dut):
    """Without sequence jumps a slow event port loses events to the lost count and never stalls
    the input."""
    bench = Bench(dut, 13, beams=4, channels=256, span=8, error_ready_rate=0.02)
    await bench.start()
    rng = bench.rng
    stream = []
    for seq in range(6):
        stream += [packet for packet in round_packets(bench, seq) if rng.random() > 0.3]
    await bench.run(stream + [("flush",)])
    assert bench.stalls == 0, "the input stalled behind the event port"
    await bench.finish()


def check_jump_order(bench, old_end, new_first):
    """Released spans are looked up, reported and framed before the confirmed jump leaves, and
    the new head's spans are looked up only after the beams have taken it."""
    log = bench.dut._log
    jumps = [entry for entry in bench.timeline if entry[1] == "jump"]
    taken = [entry for entry in bench.timeline if entry[1] == "taken"]
    assert len(jumps) == 1 and len(taken) == 1, (jumps, taken)
    jump_cycle, taken_cycle = jumps[0][0], taken[0][0]
    steps = [entry for entry in bench.timeline if entry[1] in ("query", "span", "tick")]
    released = [entry for entry in steps if entry[2] < old_end]
    later = [entry for entry in steps if entry[2] >= new_first]
    assert released and later, (released, later)
    assert all(cycle < jump_cycle for cycle, _, _ in released), \
        f"released steps after the jump at cycle {jump_cycle}: " \
        f"{[entry for entry in released if entry[0] >= jump_cycle]}"
    assert all(cycle > taken_cycle for cycle, _, _ in later), \
        f"new head steps before the beams took the jump at cycle {taken_cycle}: " \
        f"{[entry for entry in later if entry[0] <= taken_cycle]}"
    log.info("%d released steps before the jump at cycle %d, %d new head steps after cycle %d",
             len(released), jump_cycle, len(later), taken_cycle)


@cocotb.test()
async def jump_after_released_spans(dut):
    """A confirmed jump leaves after every released span's lookup, report and frame boundary."""
    bench = Bench(dut, 16, beams=4, channels=64, span=8, frame_grains=2, ready_rate=0.7,
                  prime_start=[0, 0, 0, 1])
    await bench.start()
    stream = [("state", 3, im.QUARANTINE)]
    for seq in range(3):
        stream += round_packets(bench, seq)
    stream += [("sync",)]
    jump = 5000
    ahead = round_packets(bench, jump + 5)
    behind = round_packets(bench, jump + 2)
    # Beam 1 records a jump, beam 2 confirms it lower down, and the head moves to that round
    stream += [ahead[2], behind[4]] + behind[:4] + behind[5:]
    for seq in range(jump + 3, jump + 7):
        stream += round_packets(bench, seq)
    await bench.run(stream)
    await bench.finish()
    check_jump_order(bench, 3 + 2 * im.WINDOW // 8, jump + 2)
    primes = {(beat["beam"], beat["prime_start"]) for beat in bench.beats
              if beat["grain"] >= jump + 2}
    assert primes == {(0, jump + 2), (1, jump + 2), (2, jump + 2)}, primes


@cocotb.test()
async def jump_primes_new_head(dut):
    """The beams prime at the first grain of the new head, whose later packets are searched."""
    bench = Bench(dut, 17, beams=2, channels=64, span=8)
    await bench.start()
    stream = round_packets(bench, 0) + round_packets(bench, 1) + [("sync",)]
    jump = 40000
    first = round_packets(bench, jump + 1)
    second = round_packets(bench, jump + 2)
    # Beam 0 records the jump, beam 1 confirms it, and the rest of the new head's round follows
    stream += [first[0], second[2]] + first[1:] + second[:2] + second[3:]
    for seq in range(jump + 3, jump + 6):
        stream += round_packets(bench, seq)
    await bench.run(stream)
    await bench.finish()
    check_jump_order(bench, 2 + 2 * im.WINDOW // 4, jump + 1)
    head = [beat for beat in bench.beats if beat["grain"] == jump + 1]
    assert head and all(beat["prime_start"] == jump + 1 for beat in head), head[:2]
    kept = [beat for beat in head if not beat["is_header"] and (beat["beam"], beat["group"]) != (0, 0)]
    assert kept and all(beat["present"] for beat in kept), "packets of the new head were lost"



def jump_events(bench):
    """(beam, grain, detail) of every ErrSeqJump that the block reported."""
    return [(event[2], event[3], event[4]) for event in bench.events
            if event[0] == im.ERR_SEQ_JUMP]


@cocotb.test()
async def old_jump_record(dut):
    """A jump record expires once the head has moved 2J places, whether it lies behind the head
    or ahead of it, so a later jump packet of the other beam is rejected and confirms nothing.
    The last record expires at exactly 2J places."""
    bench = Bench(dut, 22, beams=2, channels=64, span=8)
    await bench.start()
    rng = bench.rng
    quiet = 20
    # J is 32 packets, 8 sequences, and each quiet stretch moves the head 80 places
    assert 4 * quiet > 2 * bench.model.jump_distance
    stream = []
    for seq in range(990, 1000):
        stream += round_packets(bench, seq)

    # Leave a record of beam 0 behind the head, then one of beam 1 ahead of it
    stream += [im.Packet(0, 0, 900, payload(rng, 8))]
    for seq in range(1000, 1000 + quiet):
        stream += round_packets(bench, seq)
    stream += [im.Packet(1, 0, 1000 + quiet + 50, payload(rng, 8))]
    for seq in range(1000 + quiet, 1000 + 2 * quiet):
        stream += round_packets(bench, seq)

    # Leave a record of beam 0 far ahead, then send beam 1 ahead again after the quiet stretch
    stream += [im.Packet(0, 32, 1000 + 2 * quiet + 500, payload(rng, 8))]
    for seq in range(1000 + 2 * quiet, 1000 + 3 * quiet):
        stream += round_packets(bench, seq)
    stream += [im.Packet(1, 32, 1000 + 3 * quiet + 50, payload(rng, 8))]

    # Move the head exactly 2J places, 16 rounds, and send beam 0 behind
    last = 1000 + 3 * quiet + 16
    for seq in range(1000 + 3 * quiet, last):
        stream += round_packets(bench, seq)
    stream += [im.Packet(0, 0, 950, payload(rng, 8))]
    for seq in range(last, last + 4):
        stream += round_packets(bench, seq)
    await bench.run(stream)
    await bench.finish()

    # Check every jump packet was rejected alone and the search ran on untouched
    jumps = jump_events(bench)
    dut._log.info("jump events %s", jumps)
    assert jumps == [(0, 900, 0), (1, 1000 + quiet + 50, 0), (0, 1000 + 2 * quiet + 500, 0),
                     (1, 1000 + 3 * quiet + 50, 0), (0, 950, 0)], jumps
    data = [beat for beat in bench.beats if not beat["is_header"]]
    grains = sorted({beat["grain"] for beat in data})
    assert grains == list(range(990, last + 4)), (grains[0], grains[-1], len(grains))
    assert all(beat["present"] for beat in data), "normal traffic lost samples"
    assert all(beat["prime_start"] == 0 for beat in bench.beats), "a beam was primed again"


@cocotb.test()
async def jump_of_every_beam(dut):
    """The sender moves both beams at once. Old packets that arrive after the first jump packet
    move the head 31 places, and the second beam's jump packet still confirms the jump."""
    bench = Bench(dut, 23, beams=2, channels=64, span=8)
    await bench.start()
    old = []
    for seq in range(12):
        old += round_packets(bench, seq)
    end = len(old)
    jump = 70000
    new = round_packets(bench, jump)

    # Lose one old packet so the head waits 31 places behind the new round
    lost = end - 31
    stream = old[:lost] + old[lost + 1:end - 15]
    stream += [new[1]] + old[end - 15:] + [new[2], new[0], new[3]]
    for seq in range(jump + 1, jump + 5):
        stream += round_packets(bench, seq)
    await bench.run(stream)
    await bench.finish()

    # Check the jump was confirmed at the new round and that round was searched from its start
    jumps = jump_events(bench)
    dut._log.info("jump events %s", jumps)
    assert jumps == [(0, jump, 0), (1, jump, 1)], jumps
    head = [beat for beat in bench.beats if beat["grain"] >= jump]
    assert head and all(beat["prime_start"] == jump for beat in head), head[:2]
    missing = {(beat["beam"], beat["grain"], beat["group"]) for beat in head
               if not beat["is_header"] and not beat["present"]}
    assert missing == {(0, jump, 1)}, sorted(missing)
    old_missing = {(beat["beam"], beat["grain"], beat["group"]) for beat in bench.beats
                   if not beat["is_header"] and not beat["present"] and beat["grain"] < 12}
    assert old_missing == {(0, 4, 1)}, sorted(old_missing)

def jump_hold_bound(span):
    """Longest time at the top size from the window's taking of a confirming packet until the
    input is ready again, with nsp_rfi at its own pace and nsp_ctrl of the full build. The window
    then has at most 32 slots to release, the 16 behind the head and the 16 of the window, and at
    128 channel groups a beam these cross at most one span end, which may start a frame."""
    grains = span // GRAIN_SAMPLES
    parts = {
        # Distance and decision, with the window's counter port busy for a round
        "decision": 3 + 4,
        # Released slots, the tile ahead of the release and the one it walks, each of a span's
        # grains, and two grains waiting in nsp_rfi's input slots
        "grains": ((2 * im.WINDOW + 2) * grains + 2) * RFI_GRAIN,
        # Lanes idle from the last grain of a span until the next span's first grain
        "span end": RFI_TAIL + RFI_SPAN_END + 1 + GRAIN_SAMPLES + RFI_READ,
        # Frame division after a discontinuity, its reduction by the span's grains, and the lookup
        # of the span's beam
        "frame and lookup": 32 + 4 + grains + BEAM_LOOKUP_LATENCY + 3,
        # Walk of the prime starts by a commit applied at that frame boundary
        "walk": FULL_WALK_CYCLES,
        # Full event queue and holders through the error merge, then the jump itself
        "events": (8 + 5) * ERROR_SOURCES + 3 + ERROR_SOURCES + 2,
        # Taken jump to the stored confirming packet and the next packet's header
        "restart": 5 + 4,
    }
    return parts, math.ceil(sum(parts.values()))


async def jump_flow_control(dut, span):
    """After a confirmed jump the input is held until the jump is taken, within the bound of the
    span. The window releases a full window and most of the slots behind its head into nsp_rfi's
    pace, the last of them starts a round at a frame boundary, and the jump waits for the walk
    that a commit applied there starts. The time counts from the confirming packet's last beat."""
    grains = span // GRAIN_SAMPLES
    bench = Bench(dut, 21, beams=4, channels=1024, span=span, frame_grains=1, rfi_intake=True,
                  control_walk=FULL_WALK_CYCLES)
    await bench.start()
    first = round_packets(bench, 0)

    # Leave the head waiting on an empty slot while the slots it passed still leave one by one,
    # with the next round's first span, which raises a frame boundary, last in the window
    hole = len(first) - im.WINDOW + 1
    stream = first[:hole] + first[hole + 1:] + [im.Packet(0, 0, 1, payload(bench.rng, span))]

    # Let beam 1 record a jump and beam 0 confirm it at the start of its round, which follows
    jump = 999
    later = round_packets(bench, jump)
    stream += [im.Packet(1, 0, jump + 1, payload(bench.rng, span))]
    confirm = len(stream)
    stream += later[:im.WINDOW]
    dut._log.info("span of %d: sending %d packets, the confirming one at position %d", span,
                  len(stream), confirm)
    await bench.run(stream)
    await bench.finish()
    check_jump_order(bench, 2 * grains, jump * grains)

    # Measure from the confirming packet's last beat to the first rise after the jump is taken
    accepted = bench.packet_ends[confirm]
    taken = [cycle for cycle, kind, _ in bench.timeline if kind == "taken"]
    rises = [cycle for cycle, level in bench.ready_edges if level and cycle > taken[0]]
    assert rises, (accepted, taken, bench.ready_edges)
    falls = [cycle for cycle, level in bench.ready_edges if not level and cycle < rises[0]]
    assert falls and falls[-1] > accepted, (accepted, taken, bench.ready_edges)
    measured = rises[0] - accepted
    parts, bound = jump_hold_bound(span)
    for name, cycles in parts.items():
        dut._log.info("bound part %-16s %7.1f cycles", name, cycles)
    dut._log.info("span of %d: confirming packet accepted at cycle %d, jump taken %d cycles "
                  "later, input held from cycle %d and ready again after %d cycles against a "
                  "bound of %d", span, accepted, taken[0] - accepted, falls[-1] - accepted,
                  measured, bound)
    assert measured <= bound, f"input held {measured} cycles after the jump, bound {bound}"
    assert measured > bound // 2, f"the case reached only {measured} of {bound} cycles"


@cocotb.test()
async def jump_flow_control_8(dut):
    """Input hold after a confirmed jump with spans of 8 samples."""
    await jump_flow_control(dut, 8)


@cocotb.test()
async def jump_flow_control_16(dut):
    """Input hold after a confirmed jump with spans of 16 samples."""
    await jump_flow_control(dut, 16)


@cocotb.test()
async def jump_flow_control_32(dut):
    """Input hold after a confirmed jump with spans of 32 samples."""
    await jump_flow_control(dut, 32)


def check_no_loss(bench):
    kinds = {event[0] for event in bench.events}
    assert not kinds & {im.ERR_SEQ_JUMP, im.ERR_GAP, im.ERR_LATE}, sorted(kinds)
    missing = [(beat["beam"], beat["grain"], beat["group"]) for beat in bench.beats
               if not beat["is_header"] and not beat["present"]]
    assert not missing, f"samples lost across the wrap: {sorted(set(missing))[:8]}"
    assert all(beat["prime_start"] == 0 for beat in bench.beats), "a beam was primed again"


@cocotb.test()
async def wrap_in_order(dut):
    """An in-order send across the wrap of the sequence number gives no jump, gap or loss."""
    bench = Bench(dut, 18, beams=1, channels=64, span=8)
    await bench.start()
    stream = []
    for seq in range(-16, 16):
        stream += round_packets(bench, seq % im.SEQUENCES)
    await bench.run(stream)
    await bench.finish()
    check_no_loss(bench)
    grains = sorted({beat["grain"] for beat in bench.beats})
    assert grains == list(range(16)) + list(range(im.SEQUENCES - 16, im.SEQUENCES)), grains


@cocotb.test()
async def wrap_permuted(dut):
    """Packets permuted across the wrap, with a duplicate and a late packet on either side."""
    bench = Bench(dut, 19, beams=2, channels=128, span=8, ready_rate=0.8)
    await bench.start()
    rounds = [round_packets(bench, seq % im.SEQUENCES) for seq in range(-6, 6)]
    stream = shuffle_within(bench.rng, [packet for packets in rounds[:7] for packet in packets])
    stream += [rounds[5][3], rounds[4][0]]
    stream += shuffle_within(bench.rng, [packet for packets in rounds[7:] for packet in packets])
    await bench.run(stream)
    await bench.finish()
    kinds = sorted(event[0] for event in bench.events)
    assert kinds == [im.ERR_DUPLICATE, im.ERR_LATE], kinds
    missing = [beat for beat in bench.beats if not beat["is_header"] and not beat["present"]]
    assert not missing, "samples lost across the wrap"


@cocotb.test()
async def wrap_frames(dut):
    """Frame boundaries across the wrap of the sequence number fall on multiples of
    FRAME_GRAINS = 3 on both sides, although 2^32 is no multiple of 3."""
    bench = Bench(dut, 20, beams=2, channels=64, span=8, frame_grains=3)
    await bench.start()
    stream = []
    for seq in range(-16, 16):
        stream += round_packets(bench, seq % im.SEQUENCES)
    await bench.run(stream)
    await bench.drain()
    grains = [seq % im.SEQUENCES for seq in range(-16, 16)]
    want = [grain for grain in grains if grain % 3 == 0]
    dut._log.info("frame boundaries at %s", [hex(grain) for grain in bench.ticks])
    assert bench.ticks == want, f"frame boundaries {bench.ticks}, expected {want}"
    assert min(want) == 0 and max(want) > 1 << 31, "the case does not cross the wrap"
    await bench.finish()
    check_no_loss(bench)


TESTS = ["in_order_throughput", "permuted_order", "rejections", "duplicates_and_late",
         "late_within_round",
         "stalled_beam", "flush_timer", "sequence_jump", "sequence_restart", "beam_states", "reset_mid_traffic",
         "long_random", "mode_change", "event_backpressure", "jump_after_released_spans",
         "jump_primes_new_head", "old_jump_record", "jump_of_every_beam",
         "jump_flow_control_8", "jump_flow_control_16", "jump_flow_control_32", "wrap_in_order",
         "wrap_permuted", "wrap_frames"]


def ingest_sources():
    import nsp_sim
    sources = []
    for listing in ("common.f", "common_sim.f", "ingest.f"):
        for line in (nsp_sim.ROOT / "rtl" / listing).read_text().splitlines():
            line = line.strip()
            if line and not line.startswith(("+", "-", "//")):
                sources.append(nsp_sim.ROOT / line)
    return sources


@pytest.mark.parametrize("testcase", TESTS)
def test_ingest(testcase):
    import nsp_sim
    nsp_sim.run(name="ingest_unit", toplevel="nsp_ingest", sources=ingest_sources(),
                test_module="test_ingest", test_dir=HERE, testcase=testcase)


def test_ingest_payload_errors():
    import nsp_sim
    nsp_sim.run(name="ingest_public", toplevel="nsp_ingest", sources=ingest_sources(),
                test_module="test_ingest", test_dir=HERE, testcase="payload_errors", public=True)
