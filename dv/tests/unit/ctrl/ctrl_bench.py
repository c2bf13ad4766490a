"""Bus driver, port packing and register table for the control unit benches."""

import pathlib

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

ROOT = pathlib.Path(__file__).resolve().parents[4]

# Reduced-build sizes, taken from the project specification's build table
MAX_BEAMS = 4
BEAM_W = 2
MAX_CHANNELS = 1024
MAX_DELAY = 1024
MAX_BEAM_CHANNELS = 4096
PLAN_INDEX_W = 10
MAX_PLAN_ENTRIES = MAX_CHANNELS
MASK_WORDS = MAX_CHANNELS // 32
NUM_EPOCHS = 4
LOG_DEPTH = 64
TABLE_LATENCY = 3
COUNTER_LATENCY = 2
LOOKUP_LATENCY = 3

BEAM_OFF, BEAM_PRIME, BEAM_RUN, BEAM_QUARANTINE, BEAM_REJOIN = 0, 1, 2, 3, 4

# Register table: name -> (address, access, reset value, writable bits)
# Access: RO read only, RW read/write, WO write only (reads zero), W1C, W1S.
REGISTERS = {
    "ID": (0x000, "RO", 0x4E535053, 0),
    "VERSION": (0x004, "RO", 0x00010000, 0),
    "CONTROL": (0x008, "W1S", 0, 0),
    "STATUS": (0x00C, "RO", None, 0),
    "MODE": (0x010, "RW", 0x00000660, 0x00013FFF),
    "FRAME_GRAINS": (0x014, "RW", 16, 0xFFFF),
    "FAR_SHIFT": (0x018, "RW", 0, 0xFFFFFF),
    "RFI_CLIP": (0x01C, "RW", 0, 0xFFFF),
    "RFI_SHIFT": (0x020, "RW", 0, 0xFFFFF),
    "RFI_SPREAD": (0x024, "RW", 0, 0xFFFFFFFF),
    "RFI_MASK": (0x028, "RW", 0, 0xFFFF),
    "CAND_THRESHOLD": (0x02C, "RW", 0, 0xFFFF),
    "TRIG_THRESHOLD": (0x030, "RW", 0, 0xFFFF),
    "MIN_COUNT": (0x034, "RW", 0, 0x3FFFF),
    "LINK": (0x038, "RW", 0, 0xFFFFFFFF),
    "LINK_WIDTH": (0x03C, "RW", 0, 0xF),
    "NOISE_VAR_SEED": (0x040, "RW", 0, 0xFFFFFFFF),
    "NOISE_MEAN_SEED": (0x044, "RW", 0, 0xFFFFFFF),
    "TRIG_HOLDOFF": (0x048, "RW", 0, 0xFFFF),
    "DUMP_WINDOW": (0x04C, "RW", 0, 0xFFFFFFFF),
    "DATA_BASE_LOW": (0x050, "RW", 0, 0xFFFFFFC0),
    "DATA_BASE_HIGH": (0x054, "RW", 0, 0xFF),
    "BEAM_STRIDE_LOW": (0x058, "RW", 0, 0xFFFFFFC0),
    "BEAM_STRIDE_HIGH": (0x05C, "RW", 0, 0xFF),
    "BEAM_SELECT": (0x080, "RW", 0, (1 << BEAM_W) - 1),
    "BEAM_STATE": (0x084, "RO", BEAM_OFF, 0),
    "BEAM_COMMAND": (0x088, "WO", 0, 0),
    "BEAM_PRIME_START": (0x08C, "RO", 0, 0),
    "STALL_GRAINS": (0x090, "RW", 8, 0xFFFF),
    "QUAR_GRAINS": (0x094, "RW", 64, 0xFFFF),
    "ERR_LIMIT": (0x098, "RW", 16, 0xFFFF),
    "LOG_SPAN_MAX": (0x09C, "RW", 16, 0xFFFF),
    "FLUSH_TIMEOUT": (0x0A0, "RW", 0x00100000, 0xFFFFFFFF),
    "SCRUB_INTERVAL": (0x0A4, "RW", 0x00001000, 0xFFFFFFFF),
    "SCRUB_WORDS": (0x0A8, "RO", 0, 0),
    "RING_BASE_LOW": (0x0B0, "RW", 0, 0xFFFFFFC0),
    "RING_BASE_HIGH": (0x0B4, "RW", 0, 0xFF),
    "RING_SIZE": (0x0B8, "RW", 0, 0xFFFFFF),
    "RING_READ_INDEX": (0x0BC, "RW", 0, 0xFFFFFF),
    "RING_WRITE_INDEX": (0x0C0, "RO", 0, 0),
    "RING_STATUS": (0x0C4, "W1S", 0, 0),
    "RING_RETRIES": (0x0C8, "RW", 4, 0xFF),
    "IRQ_STATUS": (0x0D0, "W1C", None, 0),
    "IRQ_ENABLE": (0x0D4, "RW", 0, 0x7F),
    "IRQ_RAW": (0x0D8, "RO", 0, 0),
    "LOG_LEVEL": (0x0E0, "RO", 0, 0),
    "LOG_WORD0": (0x0E4, "RO", 0, 0),
    "LOG_WORD1": (0x0E8, "RO", 0, 0),
    "LOG_WORD2": (0x0EC, "RO", 0, 0),
    "LOG_WORD3": (0x0F0, "RO", 0, 0),
    "LOG_POP": (0x0F4, "WO", 0, 0),
    "LOG_OVERFLOW": (0x0F8, "RO", 0, 0),
    "LOG_CLOSE": (0x0FC, "W1S", 0, 0),
    "PLAN_ADDRESS": (0x100, "RW", 0, 0x00010000 | (((1 << PLAN_INDEX_W) - 1) << 2) | 0x3),
    "PLAN_DATA": (0x104, "WINDOW", None, 0),
    "MASK_ADDRESS": (0x108, "RW", 0, MASK_WORDS - 1),
    "MASK_DATA": (0x10C, "WINDOW", None, 0),
    "COUNTER_SELECT": (0x110, "RW", 0, 0x00FF0000 | ((1 << BEAM_W) - 1)),
    "COUNTER_DATA": (0x114, "WINDOW", None, 0),
}
for _word in range(8):
    REGISTERS[f"BEAM_ENABLE{_word}"] = (0x060 + 4 * _word, "RW", 0,
                                        0xF if _word == 0 else 0)

SHADOWED = {
    "MODE", "FRAME_GRAINS", "FAR_SHIFT", "RFI_CLIP", "RFI_SHIFT", "RFI_SPREAD", "RFI_MASK",
    "CAND_THRESHOLD", "TRIG_THRESHOLD", "MIN_COUNT", "LINK", "LINK_WIDTH", "NOISE_VAR_SEED",
    "NOISE_MEAN_SEED", "TRIG_HOLDOFF", "DUMP_WINDOW", "DATA_BASE_LOW", "DATA_BASE_HIGH",
    "BEAM_STRIDE_LOW", "BEAM_STRIDE_HIGH",
} | {f"BEAM_ENABLE{w}" for w in range(8)}

COUNTER_INDEXES = [0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 16, 17, 32, 48, 64, 65, 66, 67, 68]

UNMAPPED = [0x0002, 0x0062, 0x00AC, 0x00CC, 0x00DC, 0x0118, 0x0200, 0x1000,
            0x8000, 0xFFFC]

# Irq bits
IRQ_LOG_NOT_EMPTY, IRQ_LOG_OVERFLOW, IRQ_RING_FAULT, IRQ_QUARANTINE = 0, 1, 2, 3
IRQ_CAND_OVERFLOW, IRQ_INIT_DONE, IRQ_COMMIT_DONE = 4, 5, 6

# Applied configuration layout, most significant field first
CONFIG_FIELDS = [
    ("beams_log2", 4), ("channels_log2", 4), ("delay_log2", 4), ("span", 2), ("plan_bank", 1),
    ("far_shift", 24), ("clip_threshold", 16), ("mean_shift", 8), ("spread_shift", 8),
    ("rfi_settle", 4), ("spread_low", 16), ("spread_high", 16), ("excision_limit", 8),
    ("mask_hold", 8), ("cand_threshold", 16), ("trigger_threshold", 16), ("min_count", 18),
    ("link_sweep", 16), ("link_time", 16), ("link_width", 4), ("noise_var_seed", 32),
    ("noise_mean_seed", 16), ("noise_shift", 8), ("noise_settle", 4),
    ("trigger_holdoff", 16), ("dump_pre", 16), ("dump_post", 16), ("data_base", 40),
    ("beam_stride", 40),
]
CONFIG_W = sum(width for _, width in CONFIG_FIELDS)


def unpack(value, fields):
    """Split an integer into named fields, first field most significant."""
    out = {}
    shift = sum(width for _, width in fields)
    for name, width in fields:
        shift -= width
        out[name] = (value >> shift) & ((1 << width) - 1)
    return out


def pack(values, fields):
    """Join named fields into an integer, first field most significant."""
    out = 0
    for name, width in fields:
        out = (out << width) | (values.get(name, 0) & ((1 << width) - 1))
    return out


def config_from_registers(regs):
    """Expected applied configuration from register values written by the host."""
    mode = regs["MODE"]
    return {
        "beams_log2": mode & 0xF,
        "channels_log2": (mode >> 4) & 0xF,
        "delay_log2": (mode >> 8) & 0xF,
        "span": (mode >> 12) & 0x3,
        "plan_bank": (mode >> 16) & 1,
        "far_shift": regs["FAR_SHIFT"] & 0xFFFFFF,
        "clip_threshold": regs["RFI_CLIP"] & 0xFFFF,
        "mean_shift": regs["RFI_SHIFT"] & 0xFF,
        "spread_shift": (regs["RFI_SHIFT"] >> 8) & 0xFF,
        "rfi_settle": (regs["RFI_SHIFT"] >> 16) & 0xF,
        "spread_low": regs["RFI_SPREAD"] & 0xFFFF,
        "spread_high": regs["RFI_SPREAD"] >> 16,
        "excision_limit": regs["RFI_MASK"] & 0xFF,
        "mask_hold": (regs["RFI_MASK"] >> 8) & 0xFF,
        "cand_threshold": regs["CAND_THRESHOLD"] & 0xFFFF,
        "trigger_threshold": regs["TRIG_THRESHOLD"] & 0xFFFF,
        "min_count": regs["MIN_COUNT"] & 0x3FFFF,
        "link_sweep": regs["LINK"] & 0xFFFF,
        "link_time": regs["LINK"] >> 16,
        "link_width": regs["LINK_WIDTH"] & 0xF,
        "noise_var_seed": regs["NOISE_VAR_SEED"],
        "noise_mean_seed": regs["NOISE_MEAN_SEED"] & 0xFFFF,
        "noise_shift": (regs["NOISE_MEAN_SEED"] >> 16) & 0xFF,
        "noise_settle": (regs["NOISE_MEAN_SEED"] >> 24) & 0xF,
        "trigger_holdoff": regs["TRIG_HOLDOFF"] & 0xFFFF,
        "dump_pre": regs["DUMP_WINDOW"] & 0xFFFF,
        "dump_post": regs["DUMP_WINDOW"] >> 16,
        "data_base": ((regs["DATA_BASE_HIGH"] & 0xFF) << 32) | (regs["DATA_BASE_LOW"] & 0xFFFFFFC0),
        "beam_stride": ((regs["BEAM_STRIDE_HIGH"] & 0xFF) << 32)
        | (regs["BEAM_STRIDE_LOW"] & 0xFFFFFFC0),
    }


def reset_registers():
    """Register values a host sees after reset, for the shadowed set."""
    return {name: REGISTERS[name][2] for name in SHADOWED}


def value(handle):
    """Integer value of a signal."""
    return int(handle.value)


def sources(*lists):
    """Source files named by .f lists, paths from the repository root."""
    files = []
    for name in lists:
        for line in (ROOT / "rtl" / name).read_text().splitlines():
            line = line.strip()
            if line and not line.startswith(("+", "-", "//")):
                files.append(ROOT / line)
    return files


class Apb:
    """APB4 master that drives on the falling edge and samples before the rising edge."""

    def __init__(self, dut, log):
        self.dut = dut
        self.log = log
        self.idle()

    def idle(self):
        self.dut.psel_i.value = 0
        self.dut.penable_i.value = 0
        self.dut.pwrite_i.value = 0
        self.dut.paddr_i.value = 0
        self.dut.pwdata_i.value = 0
        self.dut.pstrb_i.value = 0
        self.dut.pprot_i.value = 0

    async def transfer(self, write, addr, data=0, strb=0xF, setup_now=False):
        """Run one transfer; return (read data, slave error, wait states)."""
        dut = self.dut
        if not setup_now:
            await FallingEdge(dut.clk_i)
        dut.psel_i.value = 1
        dut.penable_i.value = 0
        dut.pwrite_i.value = int(write)
        dut.paddr_i.value = addr
        dut.pwdata_i.value = data if write else 0
        dut.pstrb_i.value = strb if write else 0
        await FallingEdge(dut.clk_i)
        dut.penable_i.value = 1
        waits = 0
        while True:
            await ReadOnly()
            if value(dut.pready_o):
                rdata = value(dut.prdata_o)
                error = value(dut.pslverr_o)
                break
            waits += 1
            assert waits < 20000, f"no PREADY for address {addr:#06x}"
            await FallingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        self.idle()
        return rdata, error, waits

    async def read(self, addr, expect_error=False):
        data, error, _ = await self.transfer(False, addr)
        assert error == int(expect_error), \
            f"read {addr:#06x}: PSLVERR {error}, expected {int(expect_error)}"
        return data

    async def write(self, addr, data, strb=0xF, expect_error=False):
        _, error, _ = await self.transfer(True, addr, data, strb)
        assert error == int(expect_error), \
            f"write {addr:#06x} = {data:#x}: PSLVERR {error}, expected {int(expect_error)}"

    async def reg_read(self, name, expect_error=False):
        return await self.read(REGISTERS[name][0], expect_error)

    async def reg_write(self, name, data, strb=0xF, expect_error=False):
        await self.write(REGISTERS[name][0], data, strb, expect_error)


def start_clock(dut):
    """Start the 600 MHz clock, rounded to a 2 ns period in simulation."""
    import cocotb
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
