"""Packet input at the specified rate"""

from cocotb.triggers import FallingEdge, Timer

from .clocking import CLOCK_PERIOD_PS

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


def by_grain(packets, span=GRAIN_SAMPLES):
    """Group packets in global order into per-grain lists, one packet span per grain."""
    assert span == GRAIN_SAMPLES, "paced input is defined for a packet span of 8"
    grains = {}
    for packet in packets:
        grains.setdefault(packet.sequence, []).append(packet)
    return [grains[sequence] for sequence in sorted(grains)]
