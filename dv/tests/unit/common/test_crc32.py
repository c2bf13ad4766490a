"""CRC-32 engine against zlib."""

import zlib

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from common_bench import bench_random, run_bench, start, value


@cocotb.test()
async def crc32_packets(dut):
    """Random packets with idle gaps; the CRC after every beat matches zlib.crc32."""
    rng = bench_random(31)
    dut.start_i.value = 0
    dut.valid_i.value = 0
    await start(dut)
    await ReadOnly()
    assert value(dut.crc_o) == zlib.crc32(b""), "CRC after reset is not that of no bytes"
    beats_checked = 0
    for packet in range(300):
        length = rng.choice([1, 2, 3, rng.randrange(1, 66)])
        payload = b""
        for beat in range(length):
            while rng.random() < 0.3:
                await FallingEdge(dut.clk_i)
                dut.valid_i.value = 0
                dut.start_i.value = int(rng.random() < 0.5)
            data = rng.getrandbits(256)
            await FallingEdge(dut.clk_i)
            dut.valid_i.value = 1
            dut.start_i.value = int(beat == 0)
            dut.data_i.value = data
            payload += data.to_bytes(32, "little")
            await FallingEdge(dut.clk_i)
            dut.valid_i.value = 0
            dut.start_i.value = 0
            await ReadOnly()
            got = value(dut.crc_o)
            want = zlib.crc32(payload)
            assert got == want, f"packet {packet} beat {beat}: CRC {got:#010x}, zlib {want:#010x}"
            beats_checked += 1
        if packet % 50 == 0:
            dut._log.info("packet %d: %d beats, CRC %#010x", packet, length, zlib.crc32(payload))
    dut._log.info("checked %d beats over 300 packets", beats_checked)


@cocotb.test()
async def crc32_back_to_back(dut):
    """Packets one beat a cycle with no gap between them."""
    rng = bench_random(32)
    dut.start_i.value = 0
    dut.valid_i.value = 0
    await start(dut)
    packets = [[rng.getrandbits(256) for _ in range(rng.randrange(1, 9))] for _ in range(200)]
    checked = 0
    await FallingEdge(dut.clk_i)
    for packet in packets:
        payload = b""
        for index, data in enumerate(packet):
            dut.valid_i.value = 1
            dut.start_i.value = int(index == 0)
            dut.data_i.value = data
            payload += data.to_bytes(32, "little")
            await FallingEdge(dut.clk_i)
            got = value(dut.crc_o)
            assert got == zlib.crc32(payload), f"CRC {got:#010x} after {index + 1} beats"
            checked += 1
    dut._log.info("checked %d back-to-back beats", checked)


def test_crc32():
    run_bench("crc32", "nsp_crc32", "test_crc32")
