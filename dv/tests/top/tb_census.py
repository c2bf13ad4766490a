"""Every hit as its own candidate, against the model"""

import random

import cocotb
import numpy as np

from nspmodel import Model
from nspmodel.boxcar import near_threshold, snr_matches
from nspmodel.dedisperse import Pulse, inject
from nspmodel.packets import build_packet
from nsptb.bench import MEMORY_RULES, Bench
from nsptb.bringup import wait_applied
from nsptb.counters import read_counter
from nsptb.invariants import close_log, compare_rows, drain_log
from nsptb.outputs import fields_of
from nsptb.pacing import PacedSender, by_grain, input_interval
from tb_datapath import BAND, GRAIN_SAMPLES, NOISE_MEAN, NOISE_SIGMA, expected_items
from tb_e2e import CYCLE_LIMIT, Run, search_config

NORMAL_TYPE = 0
OVERFLOW_TYPE = 1
FORCED_FLAG = 1
FLUSHED_FLAG = 2
SNR_LSB = 1.0 / 64
RING_WRITE_ID = 2
RING_INTERVAL = 256
RING_WINDOW_INTERVALS = 20
RING_POLL_CYCLES = 200

# Candidate threshold of the census cases, S/N 4 in Q10.6. At 2 x 64 channels the ring's share of
# one beat every 256 cycles writes about one descriptor per input sample of both beams, and a
# census at S/N 3 drops candidates in the bursts around a pulse even with input at the input rate.
CENSUS_THRESHOLD = 4 * 64
STATE_QUARANTINE = 3
STATE_REJOIN = 4
COMMAND_QUARANTINE = 1
COMMAND_RELEASE = 2
HEALTHY = 0
FAULTED = 1

# Pulses that end soon after the grain at which beam 1 rejoins in this run, so that windows of
# 4 to 32 samples read the items around its prime start
REJOIN_SAMPLE = 80
CENSUS_PULSES = ((FAULTED, Pulse(24.0, 64, REJOIN_SAMPLE + 92, 5.0)),
                 (HEALTHY, Pulse(30.0, 32, REJOIN_SAMPLE + 80, 5.0)))

# Linking lengths of 0, so that every hit is a cluster of its own and the ring shows each
# hit's row, sample, width and S/N
NO_LINKS = dict(link_sweep=0, link_time=0, link_width=0, trigger_threshold=0xFFFF)


def candidate_key(beam, level, sweep, sample_time):
    return (beam, level, sweep, sample_time)


def model_table(results, beams):
    return {candidate_key(c.beam, c.level, c.sweep, c.sample_time): c
            for c in results.candidates if c.beam in beams}


class Census:
    """The candidates that a run must and may write, from the model with the threshold as
    given and with every window inside the S/N band of the threshold taken as a hit."""

    def __init__(self, config, plan, epoch, packets, log, beams, **options):
        built = [build_packet(packet.beam, packet.first_channel, packet.sequence, packet.power)
                 for packet in packets]
        self.exact = Model(config, plan=plan, epoch=epoch, **options).run(built)
        inclusive = Model(config, plan=plan, epoch=epoch, inclusive_threshold=True,
                          **options).run(built)
        self.threshold = config.cand_threshold
        self.beams = set(beams)
        self.allowed = model_table(inclusive, self.beams)
        self.certain = {key: candidate for key, candidate in model_table(self.exact,
                                                                          self.beams).items()
                        if not near_threshold(candidate.value, self.threshold)}
        self.log = log
        log.info("model of beams %s: %d candidates certain, %d allowed, %d at threshold %.2f",
                 sorted(self.beams), len(self.certain), len(self.allowed),
                 len(model_table(self.exact, self.beams)), self.threshold / 64)

    def problems(self, descriptors, dropped=0, flushed=True):
        """Check the ring's normal descriptors of the census beams. With nothing dropped,
        every certain candidate must be written. Otherwise written plus dropped must lie
        between the certain and the allowed counts. flushed False leaves the flushed mark
        unchecked."""
        problems = []
        seen = {}
        for raw in descriptors:
            fields = fields_of(raw)
            if fields["type"] != NORMAL_TYPE or fields["beam"] not in self.beams:
                continue
            key = candidate_key(fields["beam"], fields["level"], fields["sweep"],
                                fields["sample_time"])
            where = (f"candidate of beam {key[0]} level {key[1]} sweep {key[2]} time {key[3]} "
                     f"width {fields['width']} S/N {fields['snr'] * SNR_LSB:.3f}")
            if key in seen:
                problems.append(f"{where} written twice")
                continue
            seen[key] = fields
            model = self.allowed.get(key)
            if model is None:
                problems.append(f"{where} is not a hit of the model")
                continue
            problems += self._field_problems(where, fields, model, flushed)
        written = len(seen)
        if dropped == 0:
            missing = [key for key in self.certain if key not in seen]
            for key in missing[:10]:
                candidate = self.certain[key]
                problems.append(f"model candidate of beam {key[0]} level {key[1]} sweep {key[2]} "
                                f"time {key[3]} width {candidate.width} S/N "
                                f"{candidate.value:.3f} not written")
            if len(missing) > 10:
                problems.append(f"{len(missing)} model candidates not written in all")
        else:
            total = written + dropped
            if not len(self.certain) <= total <= len(self.allowed):
                problems.append(f"{written} written and {dropped} dropped candidates, the model "
                                f"allows {len(self.certain)} to {len(self.allowed)}")
        self.log.info("beams %s: %d candidates written, %d dropped, model %d to %d, %d problems",
                      sorted(self.beams), written, dropped, len(self.certain),
                      len(self.allowed), len(problems))
        return problems

    def _field_problems(self, where, fields, model, flushed):
        problems = []
        value = model.value
        if fields["width"] == model.width:
            agree = snr_matches(fields["snr"], value)
        else:
            # Another width within the contract of the best one may win
            agree = abs(fields["snr"] * SNR_LSB - max(value, 0.0)) <= 0.004 * value + 2 * SNR_LSB
        if not agree:
            problems.append(f"{where}, model width {model.width} S/N {value:.3f}")
        box = (fields["sweep_low"], fields["sweep_high"], fields["time_low"],
               fields["time_high"], fields["hits"])
        if box != (fields["sweep"], fields["sweep"], fields["sample_time"],
                   fields["sample_time"], 1):
            problems.append(f"{where}: box and hit count {box} are not those of one hit")
        if flushed and bool(fields["flags"] & FLUSHED_FLAG) != model.flushed:
            problems.append(f"{where}: flushed mark {fields['flags'] & FLUSHED_FLAG}, "
                            f"model {model.flushed}")
        return problems

    def split(self, later, sample):
        """Take the candidates from sample on from another census, as after an epoch change."""
        self.allowed = {key: value for key, value in self.allowed.items() if key[3] < sample}
        self.certain = {key: value for key, value in self.certain.items() if key[3] < sample}
        self.allowed.update({key: value for key, value in later.allowed.items()
                             if key[3] >= sample})
        self.certain.update({key: value for key, value in later.certain.items()
                             if key[3] >= sample})


def noise_power(config, grains, seed):
    rng = np.random.default_rng(seed)
    sigma_units = rng.normal(0.0, 1.0, size=(config.beams, config.channels,
                                             grains * GRAIN_SAMPLES))
    return sigma_units


def as_power(sigma_units):
    power = np.round(NOISE_MEAN + NOISE_SIGMA * sigma_units)
    return np.clip(power, 0, 65535).astype(np.uint16)


def finish(log, problems):
    for problem in problems[:20]:
        log.error("%s", problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


async def stop_reader(run):
    run.ring.running = False
    await run.bench.clock.cycles(3 * RING_POLL_CYCLES)


def ring_window_excess(cycles, window):
    """The largest number of ring write requests in any window of the given cycles, less the
    number that one request every RING_INTERVAL cycles allows, and where that window starts."""
    worst = (-window, None)
    last = 0
    for first in range(len(cycles)):
        while last < len(cycles) and cycles[last] < cycles[first] + window:
            last += 1
        excess = last - first - window // RING_INTERVAL
        worst = max(worst, (excess, cycles[first]))
    return worst


def ring_share_problems(memory, log):
    """The problem of the ring's write requests when any window of RING_WINDOW_INTERVALS
    intervals holds more than one request above one every RING_INTERVAL cycles."""
    requests = sorted(cycle for kind, cycle, ident, _, _ in memory.request_log
                      if kind == "write" and ident == RING_WRITE_ID)
    window = RING_INTERVAL * RING_WINDOW_INTERVALS
    excess, start = ring_window_excess(requests, window)
    spacing = min((b - a for a, b in zip(requests, requests[1:])), default=None)
    log.info("%d ring write requests, closest two %s cycles apart, at most %d more than one "
             "per %d cycles in a window of %d cycles (from cycle %s)",
             len(requests), spacing, excess, RING_INTERVAL, window, start)
    if excess > 1:
        return [f"{excess + window // RING_INTERVAL} ring write requests in the {window} "
                f"cycles from cycle {start}"]
    return []


async def run_burst(run, log):
    """Bring a burst run up with the host reading the ring, take the census of its hits, and
    run it until the reader has stopped and no item is in flight. Returns the census."""
    run.ring.poll_cycles = RING_POLL_CYCLES
    await run.bring_up()
    census = Census(run.config, run.plan, run.epoch, run.packets, log,
                    range(run.config.beams))
    run.model()
    run.ring.start()
    await run.send()
    await run.check_rows()
    await stop_reader(run)
    await run.settle()
    return census


@cocotb.test()
async def ring_share_in_candidate_burst(dut):
    """A broadband burst gives a hit on thousands of row-samples while the host reads the
    ring at once. The ring's writes keep to one beat every 256 cycles, so the candidate queue
    fills, and every hit is either written as its own candidate or counted as dropped and
    logged. The row stream still equals the model."""
    seed = 61
    grains = 16
    config = search_config(2, 64, 64, seed=seed, cand_threshold=5 * 64, **NO_LINKS)
    sigma_units = noise_power(config, grains, seed)
    for start in range(24, grains * GRAIN_SAMPLES - 8, 4):
        sigma_units[:, :24, start:start + 2] += 6.0
    run = Run(dut, config, grains, seed, as_power(sigma_units))
    census = await run_burst(run, dut._log)

    # Count what the ring wrote and what was dropped
    dropped = await read_counter(run.bench.registers, "CountCandOverflow")
    written = [descriptor["raw"] for descriptor in run.ring.descriptors]
    fields = [fields_of(descriptor) for descriptor in run.ring.descriptors]
    reported = sum(f["lost"] for f in fields if f["type"] == OVERFLOW_TYPE)
    sequences = [f["sequence"] for f in fields]
    dut._log.info("%d descriptors, %d overflow descriptors reporting %d lost, "
                  "CountCandOverflow %d", len(written),
                  sum(1 for f in fields if f["type"] == OVERFLOW_TYPE), reported, dropped)
    problems = []
    if sequences != list(range(len(sequences))):
        problems.append("descriptor sequence numbers are not consecutive from 0")
    if reported > dropped:
        problems.append(f"overflow descriptors report {reported} lost, the counter {dropped}")
    if dropped == 0:
        problems.append("no candidate was dropped, so the burst never filled the queue")
    problems += census.problems(run.ring.descriptors, dropped)

    # Check the ring's share of the port
    problems += ring_share_problems(run.bench.memory, dut._log)

    # Check that every dropped candidate is logged once
    problems += await overflow_log_problems(run.bench, dropped)
    finish(dut._log, problems)


@cocotb.test()
async def ring_fills_in_rfi_burst(dut):
    """A broadband RFI burst in nsp_rfi's input fills a ring of four slots that the host reads
    only after the run. While no item is in flight the ring holds its three descriptors and
    candidates have been dropped. Every hit outside the S/N band of CAND_THRESHOLD is written
    as its own candidate or counted as dropped, each window inside the band may be either, the
    overflow descriptors carry every dropped candidate, and each drop is logged once.

    Linking lengths of 0 make every hit a candidate of its own, so a window inside the band can
    change only its own candidate and the model gives the range of the candidate count."""
    seed = 60
    grains = 16
    slots = 4
    config = search_config(2, 64, 64, seed=seed, cand_threshold=6 * 64, **NO_LINKS)
    sigma_units = noise_power(config, grains, seed)
    for start in range(36, grains * GRAIN_SAMPLES - 16, 4):
        sigma_units[:, :24, start:start + 2] += 6.0
    run = Run(dut, config, grains, seed, as_power(sigma_units), ring_slots=slots)
    await run.bring_up()
    census = Census(run.config, run.plan, run.epoch, run.packets, dut._log,
                    range(config.beams))
    run.model()

    # List the windows inside the threshold band
    band = sorted(key for key in census.allowed if key not in census.certain)
    for key in band:
        candidate = census.allowed[key]
        dut._log.info("window inside the band: beam %d level %d sweep %d time %d width %d "
                      "S/N %.3f", *key, candidate.width, candidate.value)
    dut._log.info("model: %d candidates outside the band, %d windows inside it",
                  len(census.certain), len(band))
    assert len(census.certain) >= 2 * slots, \
        f"the model has only {len(census.certain)} certain candidates, too few to fill the ring"
    await run.send()
    await run.check_rows()

    # Check that the ring is full and candidates were dropped before the host reads
    await run.wait_idle()
    registers = run.bench.registers
    write_index = await registers.read("RING_WRITE_INDEX")
    faulted = await registers.read("RING_STATUS") & 1
    dropped = await read_counter(registers, "CountCandOverflow")
    dut._log.info("with no item in flight: RING_WRITE_INDEX %d, ring faulted %d, "
                  "CountCandOverflow %d", write_index, faulted, dropped)
    problems = []
    if write_index != slots - 1:
        problems.append(f"RING_WRITE_INDEX {write_index} before the host read, so the ring of "
                        f"{slots} slots did not fill")
    if faulted:
        problems.append("the ring is faulted, so drops were not caused by a full queue")
    if dropped == 0:
        problems.append("no candidate was dropped, so the candidate queue never filled")

    # Read the ring as the host would, then count what was written and dropped
    await run.settle()
    after = await read_counter(registers, "CountCandOverflow")
    fields = [fields_of(descriptor) for descriptor in run.ring.descriptors]
    reported = sum(f["lost"] for f in fields if f["type"] == OVERFLOW_TYPE)
    sequences = [f["sequence"] for f in fields]
    dut._log.info("%d descriptors, %d overflow descriptors reporting %d lost, "
                  "CountCandOverflow %d", len(fields),
                  sum(1 for f in fields if f["type"] == OVERFLOW_TYPE), reported, after)
    if after != dropped:
        problems.append(f"CountCandOverflow rose from {dropped} to {after} after the run")
    if sequences != list(range(len(sequences))):
        problems.append("descriptor sequence numbers are not consecutive from 0")

    # The queue was full at the last drop and drains behind the overflow descriptor, so the
    # descriptors report every dropped candidate
    if reported != after:
        problems.append(f"overflow descriptors report {reported} lost, the counter {after}")
    problems += census.problems(run.ring.descriptors, after)

    # Check that every dropped candidate is logged once
    problems += await overflow_log_problems(run.bench, after)
    finish(dut._log, problems)


def garbage_fill(seed):
    """Power-up contents of external memory, which mostly fail their check bytes."""
    def fill(index):
        return random.Random(seed * 1_000_003 + index).getrandbits(512)
    return fill


async def command(bench, beam, value):
    await bench.registers.write("BEAM_SELECT", beam)
    await bench.registers.write("BEAM_COMMAND", value)


def first_item(run, beam, test):
    for item in run.monitor.items:
        if item["header"]["beam"] == beam and test(item["header"]):
            return item["header"]
    return None


async def overflow_log_problems(bench, dropped):
    """Close and drain the log, and return what differs from one ErrCandOverflow count per
    dropped candidate and no other entry."""
    await close_log(bench)
    entries, overflow = await drain_log(bench)
    logged = sum(entry.count for entry in entries if entry.kind == "ErrCandOverflow")
    others = [str(entry) for entry in entries if entry.kind != "ErrCandOverflow"]
    problems = []
    if logged != dropped or overflow:
        problems.append(f"{logged} ErrCandOverflow events logged and LOG_OVERFLOW {overflow}, "
                        f"{dropped} candidates dropped")
    if others:
        problems.append(f"unexpected log entries: {others}")
    return problems


def send_paced(run):
    """Start sending every grain of a run at the input rate and return the sender task."""
    pacer = PacedSender(run.bench.axis, run.bench.clock, run.bench.log,
                        input_interval(run.config.beams, run.config.channels),
                        run.bench.clock.cycle)
    return cocotb.start_soon(pacer.run(by_grain(run.packets), run.stream))


@cocotb.test()
async def hits_across_quarantine_and_rejoin(dut):
    """External memory starts with random contents, which every read of history before a
    prime start must ignore. Beam 1 is quarantined by the host while its items run and
    released a few grains later. Every hit of both beams is written as its own candidate and
    compared with the model, so the boxcar's state records, its previous items and prefixes,
    the near history and the far history are checked at every row around both prime starts.
    Beam 0 equals an error-free run, and the log stays empty."""
    seed = 82
    grains = 28
    quarantine_after = 8
    config = search_config(2, 64, 64, seed=seed, cand_threshold=CENSUS_THRESHOLD, **NO_LINKS)
    sigma_units = noise_power(config, grains, seed)
    for beam, pulse in CENSUS_PULSES:
        _, profile = inject(np.random.default_rng(seed + beam), config.channels,
                            grains * GRAIN_SAMPLES, pulse, *BAND)
        sigma_units[beam] += profile
    bench = Bench(dut, seed=seed, cycle_limit=CYCLE_LIMIT,
                  memory_options={"fill": garbage_fill(seed)})
    run = Run(dut, config, grains, seed, as_power(sigma_units), bench=bench)
    run.ring.poll_cycles = RING_POLL_CYCLES
    await run.bring_up()
    run.ring.start()

    # Send at the input rate, because at port peak the hits of a burst outrun the ring's share
    sender = send_paced(run)
    await wait_applied(run.bench, sender)

    # Quarantine beam 1 while its items run, then release it
    await run.wait_grain(FAULTED, quarantine_after - 4)
    await command(run.bench, FAULTED, COMMAND_QUARANTINE)
    dut._log.info("quarantine command at cycle %d", run.bench.clock.cycle)
    await run.bench.watchdog.wait_for(
        lambda: first_item(run, FAULTED, lambda h: h["flush"] and
                           h["state"] == STATE_QUARANTINE) is not None,
        "the flush item of beam 1")
    await command(run.bench, FAULTED, COMMAND_RELEASE)
    dut._log.info("release command at cycle %d", run.bench.clock.cycle)
    assert await sender, "reset cut the packet input short"
    await run.bench.watchdog.wait_for(
        lambda: first_item(run, FAULTED, lambda h: h["state"] == STATE_REJOIN) is not None,
        "the first item of beam 1 in REJOIN")
    leave = first_item(run, FAULTED, lambda h: h["flush"] and h["state"] == STATE_QUARANTINE)
    rejoin = first_item(run, FAULTED, lambda h: h["state"] == STATE_REJOIN)
    dut._log.info("beam 1 left at grain %d and rejoined at grain %d", leave["grain"],
                  rejoin["prime_start"])
    changes = {leave["grain"]: {FAULTED: "quarantine"},
               rejoin["prime_start"]: {FAULTED: "rejoin"}}

    # Compare the row stream of each beam
    clean = Census(config, run.plan, run.epoch, run.packets, dut._log, {HEALTHY})
    faulted = Census(config, run.plan, run.epoch, run.packets, dut._log, {FAULTED},
                     state_changes=changes)
    expected = expected_items(faulted.exact.row_beats)
    await run.bench.watchdog.wait_for(
        lambda: len(run.monitor.items) >= len(expected) and
        run.monitor.items[-1]["rows"] and run.monitor.items[-1]["rows"][-1]["last"],
        f"{len(expected)} row-stream items")
    problems = compare_rows(expected_items(clean.exact.row_beats), run.monitor.items,
                            {HEALTHY}, dut._log)
    problems += compare_rows(expected, run.monitor.items, {FAULTED}, dut._log)
    await stop_reader(run)
    await run.settle()

    # Compare every hit of each beam, and check that nothing was dropped or logged
    dropped = await read_counter(run.bench.registers, "CountCandOverflow")
    if dropped:
        problems.append(f"{dropped} candidates dropped, so the census is incomplete")
    problems += clean.problems(run.ring.descriptors)
    problems += faulted.problems(run.ring.descriptors)
    if run.bench.triggers.records:
        problems.append(f"{len(run.bench.triggers.records)} trigger records, threshold "
                        f"unreachable")
    await close_log(run.bench)
    entries, overflow = await drain_log(run.bench)
    if entries or overflow:
        problems.append(f"log entries {[str(entry) for entry in entries]}, LOG_OVERFLOW "
                        f"{overflow}")
    finish(dut._log, problems)


def mid_item(run, beam):
    """True while an item of the beam has passed some of its rows but not its last."""
    items = run.monitor.items
    if not items:
        return False
    item = items[-1]
    return item["header"]["beam"] == beam and item["rows"] and not item["rows"][-1]["last"]


@cocotb.test()
async def hits_after_reset_mid_item(dut):
    """External memory starts with random contents. A reset arrives while an item of beam 1
    is passing the far-to-boxcar stream, with the boxcar's state records and the near
    history half updated and memory requests outstanding. A new run from bring-up reads the
    first run's history and the random contents before its prime start, which must count as
    empty, and every hit of both beams, each its own candidate, equals the model. Nothing
    is dropped and the log stays empty."""
    seed = 83
    grains = 20
    config = search_config(2, 64, 64, seed=seed, cand_threshold=CENSUS_THRESHOLD, **NO_LINKS)
    bench = Bench(dut, seed=seed, cycle_limit=CYCLE_LIMIT,
                  memory_options={"fill": garbage_fill(seed)})
    first = Run(dut, config, grains, seed, as_power(noise_power(config, grains, seed)),
                bench=bench)
    await first.bring_up()
    paced = by_grain(first.packets)
    pacer = PacedSender(bench.axis, bench.clock, dut._log,
                        input_interval(config.beams, config.channels), bench.clock.cycle)
    sender = cocotb.start_soon(pacer.run(paced, first.stream))
    await bench.watchdog.wait_for(lambda: any(item["header"]["grain"] >= 6
                                              for item in first.monitor.items),
                                  "grain 6 on the row stream")
    await bench.watchdog.wait_for(lambda: mid_item(first, FAULTED), "an item of beam 1")
    header = first.monitor.items[-1]["header"]
    dut._log.info("reset at cycle %d in beam %d grain %d level %d after %d rows, %d memory "
                  "requests outstanding", bench.clock.cycle, header["beam"], header["grain"],
                  header["level"], len(first.monitor.items[-1]["rows"]),
                  len(bench.memory.reads) + len(bench.memory.writes))
    await bench.clock.assert_reset()
    sent = len(pacer.finished)
    sender.cancel()
    bench.axis.valid.value = 0
    bench.axis.last.value = 0
    await bench.clock.cycles(6)
    await bench.clock.release_reset()
    dut._log.info("reset cut the input after %d of %d grains", sent, len(paced))
    assert sent < len(paced), "every grain was sent before the reset"
    await bench.wait_init()

    # Run again from bring-up with new noise
    second = Run(dut, config, grains, seed + 1,
                 as_power(noise_power(config, grains, seed + 1)), bench=bench,
                 monitor=first.monitor)
    second.ring.poll_cycles = RING_POLL_CYCLES
    await second.bring_up(start=False)
    census = Census(config, second.plan, second.epoch, second.packets, dut._log,
                    range(config.beams))
    second.model()
    second.ring.start()
    sender = send_paced(second)
    await wait_applied(bench, sender)
    assert await sender, "reset cut the packet input short"
    await second.check_rows()
    await stop_reader(second)
    await second.settle()
    dropped = await read_counter(bench.registers, "CountCandOverflow")
    problems = [f"{dropped} candidates dropped, so the census is incomplete"] if dropped else []
    problems += census.problems(second.ring.descriptors)
    await close_log(bench)
    entries, overflow = await drain_log(bench)
    if entries or overflow:
        problems.append(f"log entries {[str(entry) for entry in entries]}, LOG_OVERFLOW "
                        f"{overflow}")
    finish(dut._log, problems)
