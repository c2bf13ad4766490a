"""Control unit tests against the register table and Python models."""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from ctrl_bench import (
    Apb, BEAM_OFF, BEAM_PRIME, BEAM_RUN, CONFIG_FIELDS, COUNTER_INDEXES,
    COUNTER_LATENCY, IRQ_COMMIT_DONE, IRQ_INIT_DONE,
    IRQ_RING_FAULT, IRQ_CAND_OVERFLOW, LOOKUP_LATENCY, MASK_WORDS, MAX_BEAMS,
    MAX_PLAN_ENTRIES, NUM_EPOCHS, REGISTERS, SHADOWED, TABLE_LATENCY, UNMAPPED,
    config_from_registers, reset_registers, start_clock, unpack, value,
)

STATUS_INIT_DONE = 1 << 0
STATUS_PENDING = 1 << 1
STATUS_BLOCKED = 1 << 2


def counter_value(beam, index):
    """Value the counter model returns for one beam and counter index."""
    return (0x1000_0000 * (beam + 1) + 0x0001_0000 * index + 0x5A5A) & 0xFFFF_FFFF


class Harness:
    """Drive the unit-side ports of nsp_ctrl and model the counter read port."""

    def __init__(self, dut):
        self.dut = dut
        self.apb = Apb(dut, dut._log)
        self.grain = 0
        self.inflight = [0] * NUM_EPOCHS
        self.counter_pipe = [None] * COUNTER_LATENCY
        self.counter_reads = 0

    def idle(self):
        dut = self.dut
        dut.grain_i.value = self.grain
        dut.frame_tick_i.value = 0
        dut.issue_i.value = 0
        dut.retire_i.value = 0
        dut.pending_i.value = 0
        dut.pending_grain_i.value = 0
        dut.beam_query_i.value = 0
        dut.plan_read_i.value = 0
        dut.mask_read_i.value = 0
        dut.counter_data_i.value = 0
        dut.init_done_i.value = 1
        dut.error_valid_i.value = 0
        dut.error_i.value = 0
        dut.error_span_i.value = 0
        dut.span_report_i.value = 0
        dut.retire_grain_i.value = 0
        dut.event_lost_i.value = 0
        dut.cand_event_lost_i.value = 0
        dut.scrub_answer_i.value = 0
        dut.ring_write_index_i.value = 0
        dut.ring_fault_i.value = 0
        dut.cand_overflow_i.value = 0

    async def counter_model(self):
        """Return each counter read exactly COUNTER_LATENCY cycles after its select."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            select = value(dut.counter_read_o)
            due = self.counter_pipe.pop(0)
            if due is None:
                dut.counter_data_i.value = random.getrandbits(32)
            else:
                dut.counter_data_i.value = counter_value(*due)
            if select >> 10:
                self.counter_reads += 1
                self.counter_pipe.append(((select >> 8) & 0x3, select & 0xFF))
            else:
                self.counter_pipe.append(None)

    async def reset(self, cycles=4):
        dut = self.dut
        self.idle()
        self.apb.idle()
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, cycles)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.inflight = [0] * NUM_EPOCHS

    async def wait_init(self, limit=5000):
        dut = self.dut
        for _ in range(limit):
            await FallingEdge(dut.clk_i)
            if not value(dut.init_busy_o):
                return
        raise AssertionError("init_busy_o never fell")

    async def start(self):
        start_clock(self.dut)
        self.dut.rst_ni.value = 0
        cocotb.start_soon(self.counter_model())
        await self.reset()
        await self.wait_init()
        self.dut._log.info("reset and init done")

    async def frame_tick(self, grain):
        """Pulse frame_tick_i with grain_i at the first grain of a frame."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.grain = grain
        dut.grain_i.value = grain
        dut.frame_tick_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.frame_tick_i.value = 0

    async def issue(self, epoch, count=1):
        dut = self.dut
        for _ in range(count):
            await FallingEdge(dut.clk_i)
            dut.issue_i.value = 4 | epoch
            self.inflight[epoch] += 1
            await FallingEdge(dut.clk_i)
            dut.issue_i.value = 0

    async def retire(self, epoch, count=1):
        dut = self.dut
        for _ in range(count):
            await FallingEdge(dut.clk_i)
            dut.retire_i.value = 4 | epoch
            self.inflight[epoch] -= 1
            await FallingEdge(dut.clk_i)
            dut.retire_i.value = 0

    async def retire_all(self):
        for epoch in range(NUM_EPOCHS):
            if self.inflight[epoch]:
                await self.retire(epoch, self.inflight[epoch])

    async def query(self, beam, grain):
        """Look up one beam through the ingest port; return (state, prime start)."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.beam_query_i.value = (1 << 34) | (beam << 32) | grain
        for step in range(1, LOOKUP_LATENCY + 1):
            await FallingEdge(dut.clk_i)
            dut.beam_query_i.value = 0
            reply = value(dut.beam_reply_o)
            if step < LOOKUP_LATENCY:
                assert not reply >> 35, f"beam reply {step} cycles after the query"
        assert reply >> 35, "no beam reply at the lookup latency"
        return (reply >> 32) & 0x7, reply & 0xFFFF_FFFF

    async def plan_read(self, bank, index):
        """Read one plan entry through the engine port; return (entry, poison)."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.plan_read_i.value = (1 << 11) | (bank << 10) | index
        for step in range(1, TABLE_LATENCY + 1):
            await FallingEdge(dut.clk_i)
            dut.plan_read_i.value = 0
            if step < TABLE_LATENCY:
                assert not value(dut.plan_valid_o), "plan data early"
        assert value(dut.plan_valid_o), "no plan data at the read latency"
        return value(dut.plan_data_o), value(dut.plan_poison_o)

    async def mask_read(self, epoch, word):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.mask_read_i.value = (1 << 7) | (epoch << 5) | word
        for step in range(1, TABLE_LATENCY + 1):
            await FallingEdge(dut.clk_i)
            dut.mask_read_i.value = 0
            if step < TABLE_LATENCY:
                assert not value(dut.mask_valid_o), "mask data early"
        assert value(dut.mask_valid_o), "no mask data at the read latency"
        return value(dut.mask_data_o)

    def config(self, epoch):
        return unpack(value(self.dut.config_o[epoch]), CONFIG_FIELDS)

    async def load_final_entry(self):
        """Give the plan bank that MODE selects the final entry that a commit with beams needs,
        and an extent entry of zero words, which fits every share."""
        apb = self.apb
        mode = await apb.reg_read("MODE")
        beams = 1 << (mode & 0xF)
        enable = await apb.reg_read("BEAM_ENABLE0")
        if not enable & ((1 << beams) - 1):
            return
        final = (1 << ((mode >> 4) & 0xF)) - 2
        delay = 1 << ((mode >> 8) & 0xF)
        bank = (mode >> 16) & 1
        fields = (delay - 1) << 16 | (delay // 2) << 29 | (delay // 2) << 42
        mask = (1 << 39) - 1 << 16
        entry = await read_entry(apb, bank, final)
        if entry & mask != fields:
            await write_entry(apb, bank, final, entry & ~mask | fields)
            self.dut._log.info("final entry %d of bank %d set for D = %d", final, bank, delay)
        if await read_entry(apb, bank, final + 1):
            await write_entry(apb, bank, final + 1, 0)
            self.dut._log.info("extent entry %d of bank %d cleared", final + 1, bank)

    async def commit(self, grain, expect_apply=True, load_plan=True):
        """Request a commit and apply it at a frame tick."""
        apb = self.apb
        if load_plan:
            await self.load_final_entry()
        await apb.reg_write("CONTROL", 1)
        for _ in range(100):
            status = await apb.reg_read("STATUS")
            assert status & STATUS_PENDING, f"STATUS {status:#x} shows no pending commit"
            if not expect_apply or not status & STATUS_BLOCKED:
                break
        epoch = value(self.dut.epoch_o)
        await self.frame_tick(grain)
        status = await apb.reg_read("STATUS")
        if expect_apply:
            assert not status & STATUS_PENDING, f"commit still pending, STATUS {status:#x}"
            assert value(self.dut.epoch_o) == (epoch + 1) % NUM_EPOCHS, "epoch did not advance"
        else:
            assert status & STATUS_PENDING, "commit applied with no free slot"
            assert status & STATUS_BLOCKED, f"STATUS {status:#x} does not show the commit blocked"
            assert value(self.dut.epoch_o) == epoch, "epoch advanced with no free slot"


async def setup(dut):
    harness = Harness(dut)
    await harness.start()
    return harness


@cocotb.test()
async def reset_values(dut):
    """Every register reads its reset value, during init and after."""
    harness = Harness(dut)
    start_clock(dut)
    cocotb.start_soon(harness.counter_model())

    # Hold the other units' init open so the first pass runs during init
    dut.init_done_i.value = 0
    await harness.reset()
    dut.init_done_i.value = 0
    apb = harness.apb
    assert value(dut.init_busy_o), "init not running after reset"
    for phase in ("during init", "after init"):
        for name, (addr, access, reset, _) in REGISTERS.items():
            if access == "WINDOW":
                continue
            data = await apb.read(addr)
            if name == "STATUS":
                reset = STATUS_INIT_DONE if phase == "after init" else 0
            if name == "IRQ_STATUS":
                reset = (1 << IRQ_INIT_DONE) if phase == "after init" else 0
            if name == "SCRUB_WORDS":
                # The patrol scrub starts once init is done
                reset = 0 if phase == "during init" else data
            assert data == reset, f"{name} {phase}: {data:#x}, expected {reset:#x}"
        dut._log.info("reset values match %s", phase)
        if phase == "during init":
            assert value(dut.init_busy_o), "init finished before the first pass ended"
            dut.init_done_i.value = 1
            await harness.wait_init()


@cocotb.test()
async def access_types(dut):
    """Read/write masks, byte strobes, read-only and write-only behavior."""
    harness = await setup(dut)
    apb = harness.apb
    for name, (addr, access, reset, writable) in REGISTERS.items():
        if access == "RW":
            for pattern in (0xFFFF_FFFF, 0, random.getrandbits(32)):
                await apb.write(addr, pattern)
                data = await apb.read(addr)
                assert data == pattern & writable, \
                    f"{name}: wrote {pattern:#x}, read {data:#x}, mask {writable:#x}"
            for lane in range(4):
                await apb.write(addr, 0)
                await apb.write(addr, 0xFFFF_FFFF, strb=1 << lane)
                data = await apb.read(addr)
                want = 0xFF << (8 * lane) & writable
                assert data == want, f"{name}: strobe {lane} read {data:#x}, expected {want:#x}"
            await apb.write(addr, reset)
        elif access in ("RO", "WO") and name not in ("STATUS", "BEAM_STATE", "BEAM_PRIME_START",
                                                     "SCRUB_WORDS"):
            before = await apb.read(addr)
            await apb.write(addr, 0xFFFF_FFFF)
            after = await apb.read(addr)
            assert after == before, f"{name}: {access} register changed from {before:#x} to {after:#x}"
            if access == "WO":
                assert after == 0, f"{name}: write-only register reads {after:#x}"
    dut._log.info("access types match the table")

    # Interrupt status clears by writing ones, enable gates the line
    status = await apb.reg_read("IRQ_STATUS")
    assert status == 1 << IRQ_INIT_DONE, f"IRQ_STATUS {status:#x}"
    assert not value(dut.irq_o), "irq_o high with nothing enabled"
    await apb.reg_write("IRQ_ENABLE", 1 << IRQ_INIT_DONE)
    await ClockCycles(dut.clk_i, 2)
    assert value(dut.irq_o), "irq_o low with an enabled status bit"
    await apb.reg_write("IRQ_STATUS", 1 << IRQ_COMMIT_DONE)
    assert await apb.reg_read("IRQ_STATUS") == 1 << IRQ_INIT_DONE, "W1C cleared the wrong bit"
    await apb.reg_write("IRQ_STATUS", 1 << IRQ_INIT_DONE)
    assert await apb.reg_read("IRQ_STATUS") == 0, "W1C left the bit set"
    await ClockCycles(dut.clk_i, 2)
    assert not value(dut.irq_o), "irq_o still high after clear"
    await apb.reg_write("IRQ_ENABLE", 0)

    # Ring fault is raw level and RING_STATUS pulses ring_clear_o
    dut.ring_fault_i.value = 1
    dut.ring_write_index_i.value = 0x123456
    assert await apb.reg_read("RING_STATUS") == 1
    assert await apb.reg_read("RING_WRITE_INDEX") == 0x123456
    raw = await apb.reg_read("IRQ_RAW")
    assert raw == 1 << IRQ_RING_FAULT, f"IRQ_RAW {raw:#x}"
    pulses = 0
    task = cocotb.start_soon(apb.reg_write("RING_STATUS", 1))
    while not task.done():
        await FallingEdge(dut.clk_i)
        pulses += value(dut.ring_clear_o)
    assert pulses == 1, f"ring_clear_o pulsed {pulses} times"
    dut.ring_fault_i.value = 0
    dut.ring_write_index_i.value = 0
    await apb.reg_write("IRQ_STATUS", 0x7F)

    # Latch a candidate overflow pulse
    await FallingEdge(dut.clk_i)
    dut.cand_overflow_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.cand_overflow_i.value = 0
    status = await apb.reg_read("IRQ_STATUS")
    assert status == 1 << IRQ_CAND_OVERFLOW, f"IRQ_STATUS {status:#x}"


@cocotb.test()
async def unmapped_addresses(dut):
    """Reads and writes outside the map return PSLVERR and change nothing."""
    harness = await setup(dut)
    apb = harness.apb
    for addr in UNMAPPED:
        data = await apb.read(addr, expect_error=True)
        assert data == 0, f"unmapped read {addr:#06x} returned {data:#x}"
        await apb.write(addr, 0xFFFF_FFFF, expect_error=True)
    for name, (addr, access, reset, _) in REGISTERS.items():
        if access in ("RW", "RO") and name not in ("STATUS", "IRQ_STATUS", "BEAM_STATE"):
            data = await apb.read(addr)
            assert data == reset, f"{name} changed to {data:#x} after unmapped writes"
    dut._log.info("unmapped addresses refused")


@cocotb.test()
async def shadow_commit(dut):
    """Shadow values reach the applied configuration only after COMMIT and a frame tick."""
    harness = await setup(dut)
    apb = harness.apb
    regs = reset_registers()
    initial = harness.config(0)
    assert initial == config_from_registers(regs), "reset configuration differs"

    # Write every shadowed register with random legal contents
    regs["MODE"] = (1 << 16) | (1 << 12) | (8 << 8) | (9 << 4) | 2
    for name in sorted(SHADOWED - {"MODE"}):
        regs[name] = random.getrandbits(32) & REGISTERS[name][3]
    regs["FRAME_GRAINS"] = regs["FRAME_GRAINS"] or 1
    for name in sorted(SHADOWED):
        await apb.reg_write(name, regs[name])
        assert await apb.reg_read(name) == regs[name], f"{name} shadow readback"
    await ClockCycles(dut.clk_i, 5)
    assert harness.config(0) == initial, "shadow values leaked before COMMIT"
    assert value(dut.epoch_o) == 0

    # A frame tick without COMMIT applies nothing
    await harness.frame_tick(16)
    assert value(dut.epoch_o) == 0 and harness.config(0) == initial, "tick without commit applied"

    # COMMIT alone waits for the frame tick, and shadow writes are refused meanwhile
    await harness.load_final_entry()
    await apb.reg_write("CONTROL", 1)
    await ClockCycles(dut.clk_i, 20)
    assert value(dut.epoch_o) == 0, "commit applied without a frame tick"
    assert await apb.reg_read("STATUS") & STATUS_PENDING
    await apb.reg_write("RFI_CLIP", 0x1234, expect_error=True)
    await apb.reg_write("MASK_DATA", 0x1, expect_error=True)
    assert await apb.reg_read("RFI_CLIP") == regs["RFI_CLIP"], "refused write changed the shadow"
    await apb.reg_write("STALL_GRAINS", 0x55)
    await harness.frame_tick(32)
    assert value(dut.epoch_o) == 1, "commit not applied at the frame tick"
    expected = config_from_registers(regs)
    got = harness.config(1)
    for field, want in expected.items():
        assert got[field] == want, f"applied {field} {got[field]:#x}, expected {want:#x}"
    assert harness.config(0) == initial, "old epoch slot changed"
    assert value(dut.frame_grains_o) == regs["FRAME_GRAINS"], "frame_grains_o not applied"
    status = await apb.reg_read("IRQ_STATUS")
    assert status & (1 << IRQ_COMMIT_DONE), "commit-done interrupt not raised"
    dut._log.info("shadow registers applied together at the frame tick")

    # Illegal modes refuse COMMIT with PSLVERR
    illegal = [
        (11 << 4) | (6 << 8),             # channels above the build maximum
        (5 << 4) | (6 << 8),              # channels below 64
        (6 << 4) | (11 << 8),             # delay above the build maximum
        (6 << 4) | (5 << 8),              # delay below 64
        3 | (6 << 4) | (6 << 8),          # beams above the build maximum
        2 | (11 << 4) | (6 << 8),         # beams times channels above the maximum
        (3 << 12) | (6 << 4) | (6 << 8),  # span code 3
    ]
    for mode in illegal:
        await apb.reg_write("MODE", mode)
        await apb.reg_write("CONTROL", 1, expect_error=True)
        assert not await apb.reg_read("STATUS") & STATUS_PENDING, f"mode {mode:#x} accepted"
    await apb.reg_write("MODE", 0x660)
    await apb.reg_write("FRAME_GRAINS", 0)
    await apb.reg_write("CONTROL", 1, expect_error=True)
    await apb.reg_write("FRAME_GRAINS", 16)
    await apb.reg_write("MODE", 2 | (10 << 4) | (10 << 8) | (2 << 12))
    await harness.load_final_entry()
    await apb.reg_write("CONTROL", 1)
    await harness.frame_tick(48)
    assert value(dut.epoch_o) == 2, "legal maximum mode refused"


@cocotb.test()
async def epochs_and_inflight(dut):
    """Commits with items in flight, and a commit that waits for a free slot."""
    harness = await setup(dut)
    apb = harness.apb

    await harness.issue(0, 3)
    grain = 0
    for epoch in range(1, NUM_EPOCHS):
        grain += 16
        await apb.reg_write("CAND_THRESHOLD", 100 + epoch)
        await harness.commit(grain)
        assert value(dut.epoch_o) == epoch
        assert harness.config(epoch)["cand_threshold"] == 100 + epoch
        await harness.issue(epoch, epoch)
        status = await apb.reg_read("STATUS")
        busy = (status >> 12) & 0xF
        want = sum(1 << e for e in range(NUM_EPOCHS) if harness.inflight[e])
        assert busy == want, f"EPOCH_BUSY {busy:#x}, expected {want:#x}"

    # Retire epoch 1 fully: slot 0 is still busy, so the next commit waits
    await harness.retire(1, 1)
    await harness.retire(0, 2)
    await apb.reg_write("CAND_THRESHOLD", 200)
    await harness.commit(grain + 16, expect_apply=False)
    await harness.frame_tick(grain + 32)
    assert value(dut.epoch_o) == 3, "commit took a busy slot"
    assert harness.config(0)["cand_threshold"] == 0, "busy slot overwritten"
    dut._log.info("commit waits while slot 0 has an item in flight")

    # Retiring the last item frees slot 0, and the next tick applies the commit
    await harness.retire(0, 1)
    status = await apb.reg_read("STATUS")
    assert status & STATUS_PENDING and not status & STATUS_BLOCKED, f"STATUS {status:#x}"
    await harness.frame_tick(grain + 48)
    assert value(dut.epoch_o) == 0, "commit did not reuse the freed slot"
    assert harness.config(0)["cand_threshold"] == 200
    assert harness.config(3)["cand_threshold"] == 103, "previous epoch slot changed"

    # Simultaneous issue and retire keep the count
    await FallingEdge(dut.clk_i)
    dut.issue_i.value = 4 | 0
    dut.retire_i.value = 4 | 2
    await FallingEdge(dut.clk_i)
    dut.issue_i.value = 0
    dut.retire_i.value = 0
    harness.inflight[0] += 1
    harness.inflight[2] -= 1
    status = await apb.reg_read("STATUS")
    want = sum(1 << e for e in range(NUM_EPOCHS) if harness.inflight[e])
    assert (status >> 12) & 0xF == want, f"EPOCH_BUSY {(status >> 12) & 0xF:#x}, expected {want:#x}"
    dut._log.info("in-flight tracking matches the model: %s", harness.inflight)


def beam_state(enabled, prime, grain, delay_log2):
    """Expected (state, prime start) of one beam."""
    if not enabled:
        return BEAM_OFF, 0
    elapsed = (grain - prime) & 0xFFFF_FFFF
    if elapsed >= 1 << 31 or elapsed < (1 << delay_log2) // 2:
        return BEAM_PRIME, prime
    return BEAM_RUN, prime


@cocotb.test()
async def prime_on_shape_change(dut):
    """Enabled beams prime on shape changes and on enable, never on threshold-only commits."""
    harness = await setup(dut)
    apb = harness.apb
    delay_log2 = 6
    mode = (2, 6, delay_log2, 0, 0)
    far_shift = 0
    enabled = [False] * MAX_BEAMS
    prime = [0] * MAX_BEAMS

    def mode_word():
        beams, channels, delay, span, bank = mode
        return beams | (channels << 4) | (delay << 8) | (span << 12) | (bank << 16)

    async def check(grain):
        for beam in range(MAX_BEAMS):
            want = beam_state(enabled[beam], prime[beam], grain, mode[2])
            got = await harness.query(beam, grain)
            assert got == want, f"beam {beam} grain {grain}: {got}, expected {want}"
        await apb.reg_write("BEAM_SELECT", 1)
        harness.grain = grain
        dut.grain_i.value = grain
        state = await apb.reg_read("BEAM_STATE")
        start = await apb.reg_read("BEAM_PRIME_START")
        assert (state, start) == beam_state(enabled[1], prime[1], grain, mode[2]), \
            f"BEAM_STATE {state} BEAM_PRIME_START {start}"

    # Enable beams 0 and 1; both prime from the frame tick
    grain = 1000
    await apb.reg_write("MODE", mode_word())
    await apb.reg_write("BEAM_ENABLE0", 0b0011)
    await harness.commit(grain)
    enabled[0] = enabled[1] = True
    prime[0] = prime[1] = grain
    sweep = (1 << delay_log2) // 2
    for probe in (grain, grain + 1, grain + sweep - 1, grain + sweep, grain + 5 * sweep):
        await check(probe)
    dut._log.info("enable primes for one largest sweep of %d grains", sweep)

    # Threshold-only commits leave prime starts alone
    grain += 100
    for name in ("CAND_THRESHOLD", "TRIG_THRESHOLD", "LINK", "RFI_CLIP", "MIN_COUNT"):
        await apb.reg_write(name, random.getrandbits(16))
    await harness.commit(grain)
    await check(grain)
    await check(grain + 1)

    # Enabling beam 2 primes only beam 2
    grain += 100
    await apb.reg_write("BEAM_ENABLE0", 0b0111)
    await harness.commit(grain)
    enabled[2] = True
    prime[2] = grain
    await check(grain)
    await check(grain + sweep)

    # Every shape field primes every enabled beam
    changes = [
        ("far shift", lambda: ("FAR_SHIFT", 0x010203)),
        ("plan bank", lambda: ("MODE", None)),
        ("delay", lambda: ("MODE", None)),
        ("channels", lambda: ("MODE", None)),
        ("span", lambda: ("MODE", None)),
    ]
    for label, _ in changes:
        grain += 200
        if label == "far shift":
            far_shift ^= 0x010203
            await apb.reg_write("FAR_SHIFT", far_shift)
        else:
            beams, channels, delay, span, bank = mode
            if label == "plan bank":
                bank ^= 1
            elif label == "delay":
                delay = 7 if delay == 6 else 6
                bank ^= 1
            elif label == "channels":
                channels = 7 if channels == 6 else 6
                bank ^= 1
            else:
                span = 1 if span == 0 else 0
            mode = (beams, channels, delay, span, bank)

            # A new D or channel count moves the final entry, which only the idle bank can take
            await apb.reg_write("MODE", mode_word())
        await harness.retire_all()
        await harness.commit(grain)
        for beam in range(MAX_BEAMS):
            if enabled[beam]:
                prime[beam] = grain
        await check(grain)
        await check(grain + (1 << mode[2]) // 2)
        dut._log.info("%s change primes every enabled beam", label)

    # Fewer configured beams turn the beams above the count off
    grain += 200
    mode = (1,) + mode[1:]
    await apb.reg_write("MODE", mode_word())
    await harness.commit(grain)
    enabled[2] = enabled[3] = False
    prime[0] = prime[1] = grain
    await check(grain)


@cocotb.test()
async def prime_on_layout_move(dut):
    """A commit that moves DATA_BASE or BEAM_STRIDE primes every enabled beam at its boundary.

    The moved areas hold no history of the beams, so each enabled beam starts again from the
    frame boundary, while a disabled beam stays off and a commit that writes the same addresses
    again leaves the prime starts alone.
    """
    harness = await setup(dut)
    apb = harness.apb
    delay_log2 = 6
    enabled = [beam in (0, 1, 3) for beam in range(MAX_BEAMS)]
    prime = [0] * MAX_BEAMS
    sweep = (1 << delay_log2) // 2

    async def check(grain):
        for beam in range(MAX_BEAMS):
            want = beam_state(enabled[beam], prime[beam], grain, delay_log2)
            got = await harness.query(beam, grain)
            assert got == want, f"beam {beam} grain {grain}: {got}, expected {want}"

    # Enable three of the four beams and let them reach RUN
    grain = 2000
    await apb.reg_write("MODE", 2 | (6 << 4) | (delay_log2 << 8))
    await apb.reg_write("DATA_BASE_LOW", 0x0100_0000)
    await apb.reg_write("BEAM_STRIDE_LOW", 0x0010_0000)
    await apb.reg_write("BEAM_ENABLE0", 0b1011)
    await harness.commit(grain)
    for beam in range(MAX_BEAMS):
        if enabled[beam]:
            prime[beam] = grain
    await check(grain + sweep)

    # Move each address, then write the same values again
    moves = [("DATA_BASE_LOW", 0x0120_0000, True), ("BEAM_STRIDE_LOW", 0x0020_0000, True),
             ("DATA_BASE_HIGH", 0x1, True), ("BEAM_STRIDE_HIGH", 0x1, True),
             ("DATA_BASE_LOW", 0x0120_0000, False)]
    for name, data, moved in moves:
        grain += 3 * sweep
        await apb.reg_write(name, data)
        await harness.commit(grain)
        if moved:
            for beam in range(MAX_BEAMS):
                if enabled[beam]:
                    prime[beam] = grain
        await check(grain - 1)
        await check(grain)
        await check(grain + sweep)
        dut._log.info("%s = %#x %s every enabled beam at grain %d", name, data,
                      "primes" if moved else "leaves", grain)


def random_entry():
    return random.getrandbits(128)


async def write_entry(apb, bank, index, entry, expect_error=False):
    await apb.reg_write("PLAN_ADDRESS", (bank << 16) | (index << 2))
    for word in range(4):
        await apb.reg_write("PLAN_DATA", (entry >> (32 * word)) & 0xFFFF_FFFF,
                            expect_error=expect_error)


async def read_entry(apb, bank, index):
    await apb.reg_write("PLAN_ADDRESS", (bank << 16) | (index << 2))
    entry = 0
    for word in range(4):
        entry |= await apb.reg_read("PLAN_DATA") << (32 * word)
    return entry


@cocotb.test()
async def plan_banks(dut):
    """Plan window contents, engine reads, and the busy-bank refusal."""
    harness = await setup(dut)
    apb = harness.apb
    plan = {}
    for bank in (0, 1):
        for index in random.sample(range(1, MAX_PLAN_ENTRIES - 1), 6) + [0, MAX_PLAN_ENTRIES - 1]:
            plan[(bank, index)] = random_entry()
            await write_entry(apb, bank, index, plan[(bank, index)])
    for (bank, index), entry in plan.items():
        assert await read_entry(apb, bank, index) == entry, f"window readback {bank}:{index}"
        data, poison = await harness.plan_read(bank, index)
        assert (data, poison) == (entry, 0), f"engine read {bank}:{index} {data:#x}"
    address = await apb.reg_read("PLAN_ADDRESS")
    # The last entry's last word wraps the index to entry 0 of the same bank
    assert address == 1 << 16, f"PLAN_ADDRESS did not auto-increment: {address:#x}"
    dut._log.info("plan entries match through the window and the engine port")

    # Partial strobes are refused
    await apb.reg_write("PLAN_ADDRESS", 5 << 2)
    await apb.reg_write("PLAN_DATA", 0x1, strb=0x1, expect_error=True)

    # The running epoch's bank is busy once a beam is enabled
    await apb.reg_write("BEAM_ENABLE0", 1)
    await harness.commit(16)
    await harness.issue(1, 2)
    status = await apb.reg_read("STATUS")
    assert (status >> 8) & 3 == 0b01, f"PLAN_BUSY {(status >> 8) & 3:#b}"
    fresh = random_entry()
    await write_entry(apb, 0, 7, fresh, expect_error=True)
    assert await read_entry(apb, 0, 7) == plan.get((0, 7), 0), "refused write changed bank 0"
    await write_entry(apb, 1, 7, fresh)
    plan[(1, 7)] = fresh

    # Move to bank 1; bank 0 stays busy while epoch 1 items are in flight
    await apb.reg_write("MODE", 0x660 | (1 << 16))
    await harness.commit(32)
    status = await apb.reg_read("STATUS")
    assert (status >> 8) & 3 == 0b11, f"PLAN_BUSY {(status >> 8) & 3:#b}"
    await write_entry(apb, 0, 9, fresh, expect_error=True)
    await harness.retire(1, 1)
    await write_entry(apb, 0, 9, fresh, expect_error=True)
    await harness.retire(1, 1)
    status = await apb.reg_read("STATUS")
    assert (status >> 8) & 3 == 0b10, f"PLAN_BUSY {(status >> 8) & 3:#b}"
    await write_entry(apb, 0, 9, fresh)
    assert await read_entry(apb, 0, 9) == fresh, "write after retire lost"
    await write_entry(apb, 1, 9, fresh, expect_error=True)
    data, _ = await harness.plan_read(0, 9)
    assert data == fresh
    dut._log.info("busy banks refuse writes until their items retire")


@cocotb.test()
async def host_mask(dut):
    """Mask window contents, shadowing, and per-epoch reads by the RFI port."""
    harness = await setup(dut)
    apb = harness.apb
    await harness.issue(0, 1)
    for word in range(MASK_WORDS):
        assert await harness.mask_read(0, word) == 0, "mask not cleared by init"

    mask = [random.getrandbits(32) for _ in range(MASK_WORDS)]
    await apb.reg_write("MASK_ADDRESS", 0)
    for word in range(MASK_WORDS):
        await apb.reg_write("MASK_DATA", mask[word])
    assert await apb.reg_read("MASK_ADDRESS") == 0, "MASK_ADDRESS did not wrap"
    for word in range(MASK_WORDS):
        assert await apb.reg_read("MASK_DATA") == mask[word], f"shadow word {word}"
        assert await harness.mask_read(0, word) == 0, "shadow mask visible before commit"

    await harness.commit(16)
    await harness.issue(1, 1)
    for word in range(MASK_WORDS):
        assert await harness.mask_read(1, word) == mask[word], f"applied word {word}"
        assert await harness.mask_read(0, word) == 0, "old epoch lost its mask"
    dut._log.info("mask applied at the frame tick, old epoch keeps the old mask")

    # A second mask change waits while the spare bank still serves epoch 0
    second = [random.getrandbits(32) for _ in range(MASK_WORDS)]
    await apb.reg_write("MASK_ADDRESS", 0)
    for word in range(MASK_WORDS):
        await apb.reg_write("MASK_DATA", second[word])
    await harness.commit(32, expect_apply=False)
    await harness.retire(0, 1)
    await ClockCycles(dut.clk_i, MASK_WORDS + 10)
    await harness.frame_tick(48)
    assert value(dut.epoch_o) == 2, "second mask commit not applied"
    await harness.issue(2, 1)
    for word in range(MASK_WORDS):
        assert await harness.mask_read(2, word) == second[word], f"second mask word {word}"
        assert await harness.mask_read(1, word) == mask[word], "epoch 1 lost its mask"

    # Threshold-only commits keep the mask
    await apb.reg_write("CAND_THRESHOLD", 9)
    await harness.commit(64)
    await harness.issue(3, 1)
    for word in range(MASK_WORDS):
        assert await harness.mask_read(3, word) == second[word], "mask lost on a plain commit"


@cocotb.test()
async def counters(dut):
    """Counter window returns the unit data at the fixed latency and refuses unknown indexes."""
    harness = await setup(dut)
    apb = harness.apb
    for beam in range(MAX_BEAMS):
        for index in COUNTER_INDEXES:
            await apb.reg_write("COUNTER_SELECT", (index << 16) | beam)
            data = await apb.reg_read("COUNTER_DATA")
            assert data == counter_value(beam, index), \
                f"counter beam {beam} index {index}: {data:#x}"
    reads = harness.counter_reads
    for index in (11, 15, 18, 33, 49, 63, 69, 255):
        await apb.reg_write("COUNTER_SELECT", index << 16)
        await apb.reg_read("COUNTER_DATA", expect_error=True)
    assert harness.counter_reads == reads, "refused index reached the units"
    dut._log.info("counter window checked for %d indexes", len(COUNTER_INDEXES))


@cocotb.test()
async def init_sequence(dut):
    """Table windows refuse access during init; done waits for every RAM."""
    harness = Harness(dut)
    start_clock(dut)
    cocotb.start_soon(harness.counter_model())
    await harness.reset()
    apb = harness.apb
    dut.init_done_i.value = 0

    # init_o pulses once after reset
    pulses = 0
    for _ in range(10):
        await FallingEdge(dut.clk_i)
        pulses += value(dut.init_o)
    assert pulses == 1, f"init_o pulsed {pulses} times"

    for name in ("PLAN_DATA", "MASK_DATA", "COUNTER_DATA"):
        await apb.reg_read(name, expect_error=True)
    await apb.reg_write("PLAN_DATA", 1, expect_error=True)
    await apb.reg_write("MASK_DATA", 1, expect_error=True)
    assert harness.counter_reads == 0, "counter read issued during init"
    await apb.reg_write("RING_SIZE", 0x77)
    assert await apb.reg_read("RING_SIZE") == 0x77, "plain register blocked during init"
    assert await apb.reg_read("ID") == REGISTERS["ID"][2]

    # Own RAMs finish long before the units, which hold init open
    await ClockCycles(dut.clk_i, 3000)
    assert value(dut.init_busy_o), "init done before the units reported"
    assert await apb.reg_read("STATUS") & STATUS_INIT_DONE == 0
    dut.init_done_i.value = 1

    # Access a table window in the first cycle after init ends
    while True:
        await FallingEdge(dut.clk_i)
        if not value(dut.init_busy_o):
            break
    data, error, _ = await apb.transfer(False, REGISTERS["PLAN_DATA"][0], setup_now=True)
    assert error == 0 and data == 0, f"first access after init: data {data:#x} error {error}"
    assert await apb.reg_read("STATUS") & STATUS_INIT_DONE
    dut._log.info("init sequence checked")


@cocotb.test()
async def reset_mid_transfer(dut):
    """Reset during an APB access, then an access in the first cycle after reset."""
    harness = await setup(dut)
    apb = harness.apb
    await apb.reg_write("RING_SIZE", 0x42)

    # Start a write and reset while its access phase waits for PREADY
    await FallingEdge(dut.clk_i)
    dut.psel_i.value = 1
    dut.pwrite_i.value = 1
    dut.paddr_i.value = REGISTERS["RING_SIZE"][0]
    dut.pwdata_i.value = 0x99
    dut.pstrb_i.value = 0xF
    await FallingEdge(dut.clk_i)
    dut.penable_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    for _ in range(3):
        await ReadOnly()
        assert not value(dut.pready_o) and not value(dut.pslverr_o), "response during reset"
        assert value(dut.prdata_o) == 0
        await FallingEdge(dut.clk_i)
    apb.idle()
    harness.idle()

    # Release reset and start a setup phase in the same cycle
    dut.rst_ni.value = 1
    data, error, waits = await apb.transfer(False, REGISTERS["RING_SIZE"][0], setup_now=True)
    assert (data, error) == (0, 0), f"RING_SIZE after reset {data:#x} error {error}"
    dut._log.info("first access after reset took %d wait states", waits)
    data = await apb.reg_read("ID")
    assert data == REGISTERS["ID"][2]
    await harness.wait_init()
    assert await apb.reg_read("STATUS") == STATUS_INIT_DONE
    assert await apb.reg_read("RING_SIZE") == 0, "write interrupted by reset took effect"


# Wait states of each access kind, as the register section of the specification lists them
WAIT_STATES = {
    "plain": 2,
    "plan_read": 8,
    "plan_write": 5,
    "mask_read": 8,
    "mask_write": 5,
    "counter_read": 5,
    "beam_read": 7,
}


@cocotb.test()
async def wait_states(dut):
    """Each access kind takes exactly its documented number of wait states when idle."""
    harness = await setup(dut)
    apb = harness.apb
    measured = {}
    _, _, measured["plain"] = await apb.transfer(False, REGISTERS["RING_SIZE"][0])
    await apb.reg_write("PLAN_ADDRESS", 3)
    _, _, measured["plan_write"] = await apb.transfer(True, REGISTERS["PLAN_DATA"][0], 5)
    await apb.reg_write("PLAN_ADDRESS", 3)
    _, _, measured["plan_read"] = await apb.transfer(False, REGISTERS["PLAN_DATA"][0])
    _, _, measured["mask_write"] = await apb.transfer(True, REGISTERS["MASK_DATA"][0], 5)
    _, _, measured["mask_read"] = await apb.transfer(False, REGISTERS["MASK_DATA"][0])
    _, _, measured["counter_read"] = await apb.transfer(False, REGISTERS["COUNTER_DATA"][0])
    _, _, measured["beam_read"] = await apb.transfer(False, REGISTERS["BEAM_STATE"][0])
    dut._log.info("wait states: %s", measured)
    assert measured == WAIT_STATES, f"measured {measured}, documented {WAIT_STATES}"
