"""End-to-end row stream checks"""

import cocotb

from nspmodel import Config, Model
from nspmodel.config import plan_writes, register_values
from nspmodel.packets import build_packet
from nspmodel.plan import plan_entries
from nspmodel.streams import STATE_CODES
from nsptb.bench import Bench
from nsptb.clocking import value_of
from nsptb.monitors import RowStreamMonitor
from nsptb.packets import PacketStream

PAGE_BYTES = 4096
BEAT_BYTES = 64
DATA_BASE = 0x0100_0000
PLAN_BANK = 0
# Send four grains per beam rather than a full prime of D / 2 grains, so that a case stays
# within a few minutes of simulation at about 1,300 cycles a second.
GRAINS = 4
DRAIN_CYCLES = 2000
STATUS_POLL = 64
PROGRESS_CYCLES = 2000
HEADER_FIELDS = ("beam", "grain", "level", "epoch", "state", "prime_start", "flush")


def run_config(channels, delay, seed):
    return Config(beams=2, channels=channels, delay=delay, span=8, plan_bank=PLAN_BANK,
                  top_frequency=1450.0, bottom_frequency=1150.0, clip_threshold=120,
                  mean_shift=3, spread_shift=3, spread_low=0, spread_high=65535,
                  excision_limit=8, mask_hold=2, cand_threshold=0xFFFF,
                  trigger_threshold=0xFFFF, noise_var_seed=256 << 16, noise_mean_seed=seed)


def beam_stride(plan):
    """Smallest 4 KB multiple that holds one beam's region."""
    region = plan.region_beats * BEAT_BYTES
    return max(PAGE_BYTES, -(-region // PAGE_BYTES) * PAGE_BYTES)


def expected_items(beats, epoch):
    """Group the model's row beats into items, with the epoch the first commit opens."""
    items = []
    for beat in beats:
        if beat.is_header:
            header = {name: getattr(beat.header, name) for name in HEADER_FIELDS}
            header["state"] = STATE_CODES[header["state"]]
            header["flush"] = int(header["flush"])
            header["epoch"] = epoch
            items.append({"header": header, "last": int(beat.last), "rows": []})
        else:
            items[-1]["rows"].append({"subband": beat.subband, "row": beat.row,
                                      "sample": [value & 0xFFFF for value in beat.sample],
                                      "count": beat.count, "last": int(beat.last)})
    return items


def item_name(header):
    return f"beam {header['beam']} grain {header['grain']} level {header['level']}"


def compare_item(index, want, got):
    """Return every mismatch of one item as text, in beat order."""
    mismatches = []
    name = f"item {index} ({item_name(want['header'])})"

    # Compare the header beat
    header = got["header"]
    for field in HEADER_FIELDS:
        if header[field] != want["header"][field]:
            mismatches.append(f"{name} header: {field} expected {want['header'][field]}, "
                              f"observed {header[field]}")
    head_beat = got["beat"]
    for field in ("subband", "row", "count"):
        if head_beat[field] != 0:
            mismatches.append(f"{name} header: {field} expected 0, observed {head_beat[field]}")
    if any(head_beat["sample"]):
        mismatches.append(f"{name} header: sample expected zero, observed {head_beat['sample']}")
    if head_beat["last"] != want["last"]:
        mismatches.append(f"{name} header: last expected {want['last']}, "
                          f"observed {head_beat['last']}")

    # Compare the rows in order
    for row_want, row_got in zip(want["rows"], got["rows"]):
        where = f"{name} row {row_want['row']}"
        if any(value != 0 for value in flatten(row_got["header"])):
            mismatches.append(f"{where}: header field not zero")
        for field in ("row", "subband", "count", "last"):
            if row_got[field] != row_want[field]:
                mismatches.append(f"{where}: {field} expected {row_want[field]}, "
                                  f"observed {row_got[field]}")
        for slot, (value_want, value_got) in enumerate(zip(row_want["sample"], row_got["sample"])):
            if value_got != value_want:
                mismatches.append(f"{where}: sample[{slot}] expected 0x{value_want:04x}, "
                                  f"observed 0x{value_got:04x}")
    if len(got["rows"]) != len(want["rows"]):
        mismatches.append(f"{name}: {len(want['rows'])} rows expected, "
                          f"{len(got['rows'])} observed")
    return mismatches


class ItemChecker:
    """Groups the observed beats into items and compares each with the model once it ends."""

    def __init__(self, expected, monitor, log):
        self.expected = expected
        self.monitor = monitor
        self.log = log
        self.position = 0
        self.current = None
        self.items = 0
        self.mismatches = []

    def _close(self):
        index = self.items
        self.items += 1
        got, self.current = self.current, None
        if index >= len(self.expected):
            found = [f"item {index} ({item_name(got['header'])}) observed beyond the "
                     f"{len(self.expected)} expected"]
        else:
            found = compare_item(index, self.expected[index], got)
        if found and not self.mismatches:
            for line in found[:10]:
                self.log.error("%s", line)
        self.mismatches += found

    def update(self):
        """Take the beats seen since the last call. Returns True once every expected item
        has been seen or a mismatch was found."""
        beats = self.monitor.beats
        while self.position < len(beats):
            beat = beats[self.position]
            self.position += 1
            if beat["is_header"]:
                if self.current is not None:
                    self._close()
                self.current = {"header": beat["header"], "beat": beat, "rows": []}
            elif self.current is not None:
                self.current["rows"].append(beat)
            if beat["last"] and self.current is not None:
                self._close()
        return bool(self.mismatches) or self.items >= len(self.expected)


def flatten(fields):
    return [value for value in fields.values()] if isinstance(fields, dict) else [fields]


async def configure(bench, config, plan):
    """Load the plan bank, write the shadow registers and set COMMIT."""
    registers = bench.registers
    log = bench.log

    # Load the plan bank
    entries = plan_entries(plan)
    for address, data in plan_writes(entries, config.plan_bank):
        await bench.apb.write(address, data)
    log.info("plan bank %d loaded with %d entries", config.plan_bank, len(entries))

    # Write the run-time registers and the beam regions
    stride = beam_stride(plan)
    for name, value in register_values(config).items():
        if name.startswith("BEAM_ENABLE"):
            await bench.apb.write(registers.address("BEAM_ENABLE") + 4 * int(name[11:]), value)
        else:
            await registers.write(name, value)
    await registers.write("DATA_BASE_LOW", DATA_BASE & 0xFFFF_FFFF)
    await registers.write("DATA_BASE_HIGH", DATA_BASE >> 32)
    await registers.write("BEAM_STRIDE_LOW", stride & 0xFFFF_FFFF)
    await registers.write("BEAM_STRIDE_HIGH", stride >> 32)
    for beam in range(config.beams):
        low = DATA_BASE + beam * stride
        bench.memory.add_client(f"beam {beam}", low, low + stride)
    log.info("data base 0x%x, beam stride 0x%x (%d beats of %d used)", DATA_BASE, stride,
             stride // BEAT_BYTES, plan.region_beats)

    # Check the reset epoch, then commit
    status = await registers.read("STATUS")
    epoch = status >> registers.const("StatusEpochLsb") & 0x3
    assert epoch == 0, f"STATUS.EPOCH is {epoch} before the first commit, reset value is 0"
    await registers.write("CONTROL", 1 << registers.const("ControlCommitBit"))
    return (epoch + 1) % 4


async def wait_commit(bench, sender):
    """Poll STATUS while packets flow until the commit is applied."""
    registers = bench.registers
    pending_bit = registers.const("StatusCommitPendingBit")
    while True:
        status = await registers.read("STATUS")
        if not status >> pending_bit & 1:
            bench.log.info("commit applied, seen at cycle %d", bench.clock.cycle)
            return status
        assert not sender.done(), "every packet was sent and the commit is still pending"
        await bench.clock.cycles(STATUS_POLL)


async def report_progress(bench, monitor, expected_beats):
    while True:
        await bench.clock.cycles(PROGRESS_CYCLES)
        bench.log.info("cycle %d: %d input beats taken, %d of %d row-stream beats seen, "
                       "tready %s, row stream valid %s ready %s",
                       bench.clock.cycle, len(bench.axis.accepted), len(monitor.beats),
                       expected_beats, value_of(bench.dut.s_axis_tready_o),
                       value_of(monitor.valid), value_of(monitor.ready))


async def run_case(dut, channels, delay, seed):
    config = run_config(channels, delay, seed)
    model = Model(config)
    plan = model.plan
    bench = Bench(dut, seed=seed, cycle_limit=600_000)
    monitor = RowStreamMonitor(dut, bench.clock, bench.watchdog)
    bench.start()
    monitor.start()
    await bench.reset()
    await bench.wait_init()
    epoch = await configure(bench, config, plan)

    # Build noise packets in global order and the model's view of them
    stream = PacketStream(beams=config.beams, channels=channels, span=config.span, seed=seed)
    packets = stream.ordered(GRAINS // config.grains_per_span)
    model_packets = [build_packet(packet.beam, packet.first_channel, packet.sequence, packet.power)
                     for packet in packets]
    for packet, model_packet in zip(packets, model_packets):
        assert [word for word, _ in packet.beats()] == model_packet.beats, \
            f"bench and model disagree on the beats of packet {packet.key()}"
    results = model.run(model_packets)
    expected = expected_items(results.row_beats, epoch)
    expected_beats = len(results.row_beats)
    dut._log.info("%d packets, model expects %d items in %d row-stream beats", len(packets),
                  len(expected), expected_beats)

    # Send the packets and wait for the commit to apply
    cocotb.start_soon(report_progress(bench, monitor, expected_beats))
    sender = cocotb.start_soon(bench.axis.send(packets, stream))
    status = await wait_commit(bench, sender)
    epoch_seen = status >> bench.registers.const("StatusEpochLsb") & 0x3
    prime_starts = []
    for beam in range(config.beams):
        await bench.registers.write("BEAM_SELECT", beam)
        prime_starts.append(await bench.registers.read("BEAM_PRIME_START"))
    dut._log.info("epoch %d, prime starts %s", epoch_seen, prime_starts)
    assert await sender, "reset cut the packet input short"
    dut._log.info("all %d packets sent at cycle %d", len(packets), bench.clock.cycle)

    # Compare each item as it ends, then watch for extra beats
    checker = ItemChecker(expected, monitor, dut._log)
    await bench.watchdog.wait_for(checker.update, "every expected item or a mismatch")
    if not checker.mismatches:
        dut._log.info("%d items seen at cycle %d, watching for extra beats", checker.items,
                      bench.clock.cycle)
        await bench.clock.cycles(DRAIN_CYCLES)
        checker.update()
        if checker.current is not None:
            checker.mismatches.append(f"a partial item ({item_name(checker.current['header'])}) "
                                      f"after the {len(expected)} expected")
    for line in bench.memory.report():
        dut._log.info("memory %s", line)
    if checker.mismatches:
        dut._log.error("%d mismatches in the first %d items", len(checker.mismatches),
                       checker.items)
    assert not checker.mismatches, f"first mismatch: {checker.mismatches[0]}"
    dut._log.info("%d items, %d beats match the model", checker.items, len(monitor.beats))

    # Check the commit state the stream assumed
    assert epoch_seen == epoch, f"STATUS.EPOCH {epoch_seen} after the first commit, expected {epoch}"
    assert prime_starts == [0] * config.beams, \
        f"BEAM_PRIME_START {prime_starts}, expected grain 0, the first frame boundary"


@cocotb.test()
async def channels_64_delay_64(dut):
    """Two beams, 64 channels and D = 64: ingest, cleaning, the ladder, the near engine and
    the pass-through of the far engine, with no far stage."""
    await run_case(dut, channels=64, delay=64, seed=11)


@cocotb.test()
async def channels_256_delay_128(dut):
    """Two beams, 256 channels and D = 128: two far stages with their history in memory."""
    await run_case(dut, channels=256, delay=128, seed=12)
