"""Packet driver self-test"""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from nspmodel.packets import parse_packet
from nsptb.axis import AxisDriver
from nsptb.clocking import ClockReset, Watchdog, value_of
from nsptb.packets import PacketStream


class ScriptedSink:
    """Takes beats with random tready and checks that tvalid and data hold until taken."""

    def __init__(self, dut, clock, ready_probability, seed):
        self.dut = dut
        self.clock = clock
        self.ready_probability = ready_probability
        self.random = random.Random(seed)
        self.packets = [[]]
        dut.s_axis_tready_o.value = 0

    def start(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        waiting = None
        while True:
            await FallingEdge(self.clock.clk)
            ready = self.random.random() < self.ready_probability
            dut.s_axis_tready_o.value = int(ready)
            await ReadOnly()
            valid = value_of(dut.s_axis_tvalid_i)
            beat = (value_of(dut.s_axis_tdata_i), value_of(dut.s_axis_tlast_i))
            if waiting is not None:
                assert valid == 1 and beat == waiting, \
                    f"tvalid or tdata changed before the handshake at cycle {self.clock.cycle}"
            waiting = None
            if valid and ready:
                self.packets[-1].append(beat[0])
                if beat[1]:
                    self.packets.append([])
            elif valid:
                waiting = beat


@cocotb.test()
async def packets_decode_in_the_model(dut):
    """Packets sent with gaps and back-pressure decode in the model's parser as built."""
    clock = ClockReset(dut)
    clock.start()
    watchdog = Watchdog(clock, idle_limit=2000, cycle_limit=100_000)
    watchdog.start()
    sink = ScriptedSink(dut, clock, ready_probability=0.7, seed=3)
    sink.start()
    driver = AxisDriver(dut, clock, watchdog, gap_probability=0.3, seed=4)
    await clock.reset(4)

    # Build a faulted stream
    stream = PacketStream(beams=2, channels=128, span=8, seed=9)
    packets = stream.ordered(3)
    stream.shorten(packets[2], 5)
    stream.corrupt_crc(packets[4], bit=7)
    stream.bad_header(packets[6], "format")
    stream.truncate(packets[9], 6)
    packets = stream.reorder(packets)
    dut._log.info("sending %d packets", len(packets))
    assert await driver.send(packets, stream)
    await clock.cycles(10)

    received = sink.packets[:-1]
    assert len(received) == len(packets), f"{len(received)} packets received, {len(packets)} sent"
    for sent, beats in zip(packets, received):
        parsed = parse_packet(beats)
        faults = sent.faults
        dut._log.info("packet beam %d group %d sequence %d faults %s: crc %s length %s", sent.beam,
                      sent.first_channel // 32, sent.sequence, faults, parsed.crc_ok, parsed.length_ok)
        assert parsed.crc_ok == ("crc" not in faults and "length" not in faults)
        assert parsed.length_ok == ("length" not in faults)
        assert parsed.format_code == sent.format_code
        assert (parsed.beam, parsed.first_channel, parsed.sequence, parsed.samples) == \
            (sent.beam, sent.first_channel, sent.sequence, sent.count)
        if parsed.length_ok:
            assert (parsed.power == sent.power).all(), "payload differs from the built samples"
    assert len(driver.accepted) == sum(len(beats) for beats in received)
