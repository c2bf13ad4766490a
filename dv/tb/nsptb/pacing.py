"""Packet input at the specified rate"""

from cocotb.triggers import FallingEdge, Timer

from .clocking import CLOCK_PERIOD_PS
from .packets import WINDOW_PACKETS

GRAIN_SAMPLES = 8
INPUT_RATE = 0.44

# Cycles the driver spends on a packet beyond its beats, for the idle cycle after tlast
PACKET_GAP = 1
RELEASE_MARGIN = 4


async def wait_cycles(clock, cycles):
    """Wait about `cycles` cycles in one timer and end on a falling edge."""
    whole = int(cycles)
    if whole > 1:
        await Timer((whole - 1) * CLOCK_PERIOD_PS, unit="ps")
    await FallingEdge(clock.clk)


def input_interval(beams, channels, rate=INPUT_RATE):
    """Cycles of one input sample interval for all beams and channels at the given rate."""
    return beams * channels / rate


class PacedSender:
    """Sends every grain's packets at the end of the interval that follows the grain.

    Input sample n occupies the interval that ends at start + (n + 1) x interval. The packets of
    grain g go in global order and are released so that the last one, the last beam's last
    channel group, ends just before start + (8 g + 9) x interval, the latest time that *Packet
    input* allows. Back-pressure can only delay them further, and each late grain is recorded.
    """

    def __init__(self, axis, clock, log, interval, start):
        self.axis = axis
        self.clock = clock
        self.log = log
        self.interval = interval
        self.start = start
        self.late = []
        self.finished = {}

    def sample_end(self, sample):
        """Cycle at which the interval of input sample `sample` ends."""
        return self.start + (sample + 1) * self.interval

    def deadline(self, grain):
        return self.sample_end(GRAIN_SAMPLES * grain + GRAIN_SAMPLES - 1) + self.interval

    async def run(self, grains, stream=None, progress_grains=4):
        """Send a list of per-grain packet lists. Returns False when reset cut one short."""
        for grain, packets in enumerate(grains):
            cycles = sum(len(packet.beats()) + PACKET_GAP for packet in packets)
            release = self.deadline(grain) - cycles - RELEASE_MARGIN
            if self.clock.cycle < release:
                await wait_cycles(self.clock, release - self.clock.cycle)
            if not await self.axis.send(packets, stream):
                return False

            # Record a grain that back-pressure pushed past its deadline
            self.finished[grain] = self.clock.cycle
            if self.clock.cycle > self.deadline(grain):
                self.late.append((grain, self.clock.cycle - self.deadline(grain)))
            if grain % progress_grains == progress_grains - 1 or grain == len(grains) - 1:
                self.log.info("input: grain %d of %d sent at cycle %d, %d late so far", grain + 1,
                              len(grains), self.clock.cycle, len(self.late))
        return True


class ScheduledSender:
    """Sends every packet at the latest moment that the input schedule of *Packet input* allows.

    Input sample n occupies the interval that ends at start + (n + 1) x interval. The N packets
    of a span go out in global order over the P / 8 intervals after the span's last sample.
    Packet i of the span has the slot that ends at i + 1 N-ths of that time, and it must be taken
    by the end of its slot plus the time of the reorder window, 16 slots. Each packet is released
    so that its trailer is offered at that deadline, so any back-pressure makes it late. The
    cycle at which each trailer is taken is recorded. With `use_window` false each trailer is
    offered at the end of its slot instead, which keeps the schedule without using the window.
    """

    def __init__(self, axis, clock, log, interval, start, packets_per_span, span=GRAIN_SAMPLES,
                 use_window=True):
        self.axis = axis
        self.clock = clock
        self.log = log
        self.interval = interval
        self.start = start
        self.packets_per_span = packets_per_span
        self.span = span
        self.slot = span // GRAIN_SAMPLES * interval / packets_per_span
        self.window = WINDOW_PACKETS * self.slot
        self.use_window = use_window
        self.taken = []

    def sample_end(self, sample):
        """Cycle at which the interval of input sample `sample` ends."""
        return self.start + (sample + 1) * self.interval

    def span_end(self, span):
        return self.sample_end(self.span * span + self.span - 1)

    def slot_end(self, index):
        """End of the schedule slot of the packet at run index `index` in global order."""
        span, place = divmod(index, self.packets_per_span)
        return self.span_end(span) + (place + 1) * self.slot

    def deadline(self, index):
        return self.slot_end(index) + self.window

    def lateness(self, index):
        """Cycles from the end of a taken packet's slot to the cycle its trailer was taken."""
        return self.taken[index] - self.slot_end(index)

    def late(self):
        """Return (index, cycles past the deadline) of every packet taken after its deadline."""
        return [(index, cycle - self.deadline(index)) for index, cycle in enumerate(self.taken)
                if cycle > self.deadline(index)]

    async def run(self, packets, stream=None, progress_spans=1):
        """Send the packets of whole spans in global order. Returns False when reset cut one
        short."""
        spans = len(packets) // self.packets_per_span
        for index, packet in enumerate(packets):
            offered = self.deadline(index) if self.use_window else self.slot_end(index)
            release = offered - len(packet.beats()) - PACKET_GAP - RELEASE_MARGIN
            if self.clock.cycle < release:
                await wait_cycles(self.clock, release - self.clock.cycle)
            if not await self.axis.send([packet], stream):
                return False
            self.taken.append(self.axis.accepted[-1][0])

            # Report each span's worst lateness against its slots
            span, place = divmod(index, self.packets_per_span)
            if place == self.packets_per_span - 1 and span % progress_spans == progress_spans - 1:
                first = index + 1 - self.packets_per_span
                worst = max(self.lateness(first + offset) for offset in range(place + 1))
                self.log.info("input: span %d of %d taken by cycle %d, worst packet %.0f cycles "
                              "after its slot (window %.0f), %d packets late so far", span + 1,
                              spans, self.taken[-1], worst, self.window, len(self.late()))
        return True


def by_grain(packets, span=GRAIN_SAMPLES):
    """Group packets in global order into per-grain lists, one packet span per grain."""
    assert span == GRAIN_SAMPLES, "paced input is defined for a packet span of 8"
    grains = {}
    for packet in packets:
        grains.setdefault(packet.sequence, []).append(packet)
    return [grains[sequence] for sequence in sorted(grains)]
