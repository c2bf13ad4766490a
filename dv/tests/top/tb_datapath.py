"""End-to-end checks of the main path"""

import cocotb
import numpy as np

from nspmodel import Config, Model
from nspmodel.dedisperse import Pulse, inject
from nspmodel.packets import build_packet
from nspmodel.plan import compute_plan
from nspmodel.streams import STATE_CODES
from nsptb.bench import Bench
from nsptb.bringup import bring_up, wait_applied
from nsptb.clocking import value_of
from nsptb.monitors import HostRingReader, RowStreamMonitor
from nsptb.outputs import descriptor_differences, raw_bytes, trigger_differences
from nsptb.packets import PacketStream

PLAN_BANK = 0
BAND = (1450.0, 1150.0)
NOISE_MEAN = 2000.0
NOISE_SIGMA = 50.0
GRAIN_SAMPLES = 8
LEVELS = 3
DRAIN_CYCLES = 2000
PROGRESS_CYCLES = 5000
HEADER_FIELDS = ("beam", "grain", "level", "epoch", "state", "prime_start", "flush")
RING_BASE = 0x0080_0000
RING_SLOTS = 256
DESCRIPTOR_BYTES = 64
CLOSE_GRAINS = 2
PULSE_SNR = 20.0


def run_config(beams, channels, delay, seed, search=False):
    """Cleaning settings shared by every case, with the search thresholds of a pulse run or
    thresholds that no S/N reaches."""
    settings = dict(beams=beams, channels=channels, delay=delay, span=8, plan_bank=PLAN_BANK,
                    top_frequency=BAND[0], bottom_frequency=BAND[1], clip_threshold=120,
                    mean_shift=3, spread_shift=3, spread_low=0, spread_high=65535,
                    excision_limit=8, mask_hold=2, cand_threshold=0xFFFF,
                    trigger_threshold=0xFFFF, noise_var_seed=256 << 16, noise_mean_seed=seed)
    if search:
        settings.update(cand_threshold=7 * 64, trigger_threshold=9 * 64, min_count=channels // 2,
                        link_sweep=16, link_time=8, link_width=3, noise_mean_seed=0,
                        noise_shift=6, dump_pre=16, dump_post=16)
    return Config(**settings)


def level_pulses(config, rng):
    """One pulse per level near the low end of its level's sweep range, spread over the beams.

    Each pulse ends once every sample of its sweep follows the prime start, and low sweeps keep
    the run short, because the near engine takes thousands of cycles per item."""
    delay = config.delay
    pulses = []
    for level in range(LEVELS):
        low = 0 if level == 0 else (delay << (level - 1)) + (1 << level)
        high = delay << level
        sweep = float(low + (high - low) // 16 + rng.integers(0, 4 << level))
        width = 2 << level
        end_time = int(sweep) + width + int(rng.integers(GRAIN_SAMPLES, 3 * GRAIN_SAMPLES))
        pulses.append((level % config.beams, Pulse(sweep, width, end_time, PULSE_SNR)))
    return pulses


def pulse_grains(config, pulses):
    """Grains that take every pulse past the time linking length, so its cluster closes."""
    last = max(pulse.end_time for _, pulse in pulses) + config.link_time
    return -(-last // GRAIN_SAMPLES) + CLOSE_GRAINS


def pulse_power(config, pulses, rng, samples):
    """Noise in every beam and channel with the pulses added, as 16-bit powers."""
    sigma_units = rng.normal(0.0, 1.0, size=(config.beams, config.channels, samples))
    for beam, pulse in pulses:
        _, profile = inject(rng, config.channels, samples, pulse, *BAND)
        sigma_units[beam] += profile
    power = np.round(NOISE_MEAN + NOISE_SIGMA * sigma_units)
    return np.clip(power, 0, 65535).astype(np.uint16)


def expected_items(beats):
    """Group the model's row beats into items."""
    items = []
    for beat in beats:
        if beat.is_header:
            header = {name: getattr(beat.header, name) for name in HEADER_FIELDS}
            header["state"] = STATE_CODES[header["state"]]
            header["flush"] = int(header["flush"])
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


async def report_progress(bench, monitor, expected_beats):
    while True:
        await bench.clock.cycles(PROGRESS_CYCLES)
        bench.log.info("cycle %d: %d input beats taken, %d of %d row-stream beats seen, "
                       "tready %s, row stream valid %s ready %s",
                       bench.clock.cycle, len(bench.axis.accepted), len(monitor.beats),
                       expected_beats, value_of(bench.dut.s_axis_tready_o),
                       value_of(monitor.valid), value_of(monitor.ready))


async def run_case(dut, config, grains, seed, pulses=()):
    """Send `grains` grains of every beam with the given pulses in noise, compare the row stream
    with the model, and compare the candidate descriptors and trigger records with it."""
    rng = np.random.default_rng(seed)
    for beam, pulse in pulses:
        dut._log.info("beam %d: pulse at sweep %.1f, width %d, ending at sample %d, S/N %.0f",
                      beam, pulse.sweep, pulse.width, pulse.end_time, pulse.snr)
    power = pulse_power(config, pulses, rng, grains * GRAIN_SAMPLES) if pulses else None
    plan = compute_plan(config.channels, config.delay, config.top_frequency,
                        config.bottom_frequency)
    bench = Bench(dut, seed=seed, cycle_limit=4_000_000)
    monitor = RowStreamMonitor(dut, bench.clock, bench.watchdog)
    ring = HostRingReader(bench.registers, bench.memory, bench.clock, RING_BASE, RING_SLOTS,
                          watchdog=bench.watchdog)
    bench.start()
    monitor.start()
    await bench.reset()
    await bench.wait_init()
    await ring.configure()
    bench.memory.add_client("ring", RING_BASE, RING_BASE + RING_SLOTS * DESCRIPTOR_BYTES)
    epoch = await bring_up(bench, config, plan)
    model = Model(config, plan=plan, epoch=epoch)

    # Build the packets in global order and the model's view of them
    stream = PacketStream(beams=config.beams, channels=config.channels, span=config.span,
                          seed=seed, power=power)
    packets = stream.ordered(grains // config.grains_per_span)
    model_packets = [build_packet(packet.beam, packet.first_channel, packet.sequence, packet.power)
                     for packet in packets]
    for packet, model_packet in zip(packets, model_packets):
        assert [word for word, _ in packet.beats()] == model_packet.beats, \
            f"bench and model disagree on the beats of packet {packet.key()}"
    results = model.run(model_packets)
    expected = expected_items(results.row_beats)
    expected_beats = len(results.row_beats)
    dut._log.info("%d packets, model expects %d items in %d row-stream beats, %d descriptors "
                  "and %d triggers", len(packets), len(expected), expected_beats,
                  len(results.descriptors), len(results.triggers))

    # Send the packets and wait for the commit to apply
    cocotb.start_soon(report_progress(bench, monitor, expected_beats))
    sender = cocotb.start_soon(bench.axis.send(packets, stream))
    status = await wait_applied(bench, sender)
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
    assert epoch_seen == epoch, f"STATUS.EPOCH {epoch_seen} after the enabling commit, expected {epoch}"
    assert prime_starts == [0] * config.beams, \
        f"BEAM_PRIME_START {prime_starts}, expected grain 0, the first frame boundary"

    # Compare the host ring and the trigger port with the model. The ring is read only here,
    # because its register polls would count as progress for the watchdog.
    await ring.drain()
    check_descriptors(dut._log, results.descriptors, ring.descriptors)
    check_triggers(dut._log, results.triggers, bench.triggers.records)
    if pulses:
        assert results.triggers, "the model raised no trigger, so the pulses test nothing"


def check_descriptors(log, expected, seen):
    """Compare the ring's descriptors with the model's, the S/N within its contract and every
    other field exactly."""
    log.info("host ring: %d descriptors, model %d", len(seen), len(expected))
    for index, (want, got) in enumerate(zip(expected, seen)):
        differences = descriptor_differences(want, got)
        assert not differences, (f"descriptor {index} differs: {', '.join(differences)}\n"
                                 f" model {bytes(want).hex()}\n ring  {raw_bytes(got).hex()}")
    assert len(seen) == len(expected), f"{len(seen)} descriptors, model {len(expected)}"


def check_triggers(log, expected, seen):
    """Compare the trigger port's records with the model's, the S/N within its contract and
    every other field exactly."""
    log.info("trigger port: %d records, model %d", len(seen), len(expected))
    for index, (want, got) in enumerate(zip(expected, seen)):
        differences = trigger_differences(want, got)
        assert not differences, f"trigger {index} differs: {', '.join(differences)}"
    assert len(seen) == len(expected), f"{len(seen)} trigger records, model {len(expected)}"


@cocotb.test()
async def channels_64_delay_64(dut):
    """Two beams, 64 channels and D = 64: ingest, cleaning, the ladder, the near engine and
    the pass-through of the far engine, with no far stage."""
    await run_case(dut, run_config(2, 64, 64, seed=11), grains=4, seed=11)


@cocotb.test()
async def channels_256_delay_128(dut):
    """Two beams, 256 channels and D = 128: two far stages with their history in memory."""
    await run_case(dut, run_config(2, 256, 128, seed=12), grains=4, seed=12)


async def pulse_case(dut, beams, channels, delay, seed):
    """Noise with one dispersed pulse per level."""
    config = run_config(beams, channels, delay, seed, search=True)
    pulses = level_pulses(config, np.random.default_rng(seed + 1000))
    await run_case(dut, config, pulse_grains(config, pulses), seed, pulses)


@cocotb.test()
async def pulses_64_channels(dut):
    """Two beams of 64 channels, D = 64, pulses at every level."""
    await pulse_case(dut, 2, 64, 64, seed=21)



def range_pulses(config, rng):
    """Pulses at the low end, the middle and the top of every level's sweep range, each in
    its own beam and time so that no two share a cluster."""
    delay = config.delay
    pulses = []
    for level in range(LEVELS):
        low = 0 if level == 0 else (delay << (level - 1)) + (1 << level)
        high = delay << level
        for step, fraction in enumerate((0.1, 0.5, 0.95)):
            sweep = float(int(low + fraction * (high - low)) + rng.integers(0, 1 << level))
            width = 2 << level
            position = LEVELS * level + step
            end_time = int(sweep) + width + GRAIN_SAMPLES * (2 + 3 * (position // config.beams))
            pulses.append((position % config.beams, Pulse(sweep, width, end_time, PULSE_SNR)))
    return pulses


async def range_pulse_case(dut, beams, channels, delay, seed):
    """Noise with pulses over the sweep range of every level."""
    config = run_config(beams, channels, delay, seed, search=True)
    pulses = range_pulses(config, np.random.default_rng(seed + 1000))
    await run_case(dut, config, pulse_grains(config, pulses), seed, pulses)


@cocotb.test()
async def pulses_256_channels(dut):
    """Four beams of 256 channels, D = 64, pulses over every level's sweep range."""
    await range_pulse_case(dut, 4, 256, 64, seed=22)


@cocotb.test()
async def pulses_1024_channels(dut):
    """Four beams of 1,024 channels, D = 64, pulses over every level's sweep range."""
    await range_pulse_case(dut, 4, 1024, 64, seed=23)
