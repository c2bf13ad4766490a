"""Testbench component self-tests"""

import numpy as np
import pytest

from topbuild import run_loopback

from nspmodel import packets as model_packets
from nspmodel.config import Config
from nsptb.axi_memory import AxiMemory
from nsptb.packets import PacketStream, check_package_agrees
from nsptb.svpackage import nsp_pkg, nsp_reg_pkg
from nsptb.apb import Registers


def test_package_constants():
    check_package_agrees()
    package = nsp_pkg()
    assert package.constants["MaxBeams"] == 4 and package.constants["MaxChannels"] == 1024
    assert nsp_pkg(reduced=False).constants["MaxBeams"] == 256
    header = package.widths["item_header_t"]
    assert package.widths["row_beat_t"] == 1 + header + package.constants["PlanIndexW"] \
        + package.constants["RowW"] + 8 * 16 + 18 + 1


def test_register_names():
    registers = Registers(apb=None)
    assert registers.address("ID") == 0x0000
    assert registers.address("RING_READ_INDEX") == nsp_reg_pkg().constants["RegRingReadIndex"]
    assert len(set(registers.addresses.values())) == len(registers.addresses), "addresses collide"


def test_packets_match_model_builder():
    """Every packet the driver builds equals the model's packet for the same samples."""
    stream = PacketStream(beams=2, channels=256, span=16, seed=3)
    packets = stream.ordered(2)
    for packet in packets:
        expected = model_packets.build_packet(packet.beam, packet.first_channel, packet.sequence,
                                              packet.power)
        assert [data for data, _ in packet.beats()] == expected.beats
        assert [last for _, last in packet.beats()] == [False] * (len(expected.beats) - 1) + [True]


def test_global_order_and_window():
    config = Config(beams=2, channels=256, delay=256, span=8)
    stream = PacketStream(beams=2, channels=256, span=8, seed=5)
    packets = stream.ordered(4)
    indices = [model_packets.global_index(config, p.sequence, p.beam, p.first_channel // 32)
               for p in packets]
    assert indices == list(range(len(packets)))
    shuffled = stream.reorder(list(packets))
    assert shuffled != packets
    for position, packet in enumerate(shuffled):
        assert abs(position - packet.index) < 16


def test_fault_bookkeeping():
    stream = PacketStream(beams=1, channels=64, span=8, seed=6)
    packets = stream.ordered(4)
    kept = stream.lose(packets, indices={1})
    kept = stream.duplicate(kept, indices={0})
    stream.sent.extend(kept)
    delivered = stream.delivered()
    lost = packets[1]
    assert (0, lost.first_channel, lost.sequence * 8) not in delivered
    assert len(delivered) == (len(packets) - 1) * 32 * 8
    assert sum("duplicate" in p.faults for p in stream.sent) == 1


def test_memory_model():
    run_loopback("tb_memory_model")


def test_packet_driver():
    run_loopback("tb_packet_driver")
