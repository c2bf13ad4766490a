"""Identification and reset values"""

import cocotb

from nsptb.bench import Bench
from nsptb.regdoc import REGISTER_DOC, reset_values

LOOKUP_WAIT = {"BEAM_STATE": 7, "BEAM_PRIME_START": 7}


async def started(dut, seed=1):
    bench = Bench(dut, seed=seed, apb_idle=(0, 3))
    bench.start()
    await bench.reset()
    return bench


@cocotb.test()
async def id_and_version(dut):
    """ID and VERSION read their fixed values."""
    bench = await started(dut)
    registers = bench.registers
    identifier = await registers.read("ID")
    version = await registers.read("VERSION")
    dut._log.info("ID 0x%08x, VERSION 0x%08x", identifier, version)
    assert identifier == registers.const("IdValue"), f"ID 0x{identifier:08x}"
    assert version == registers.const("VersionValue"), f"VERSION 0x{version:08x}"
    documented = reset_values() if REGISTER_DOC.exists() else {}
    for name in ("ID", "VERSION"):
        if name in documented:
            assert documented[name] == registers.const(f"{name.title()}Value"), \
                f"{name} in the register document differs from the register package"


@cocotb.test()
async def registers_hold_reset_values(dut):
    """Every plain register reads its documented reset value right after reset."""
    assert REGISTER_DOC.exists(), "the register document is not written yet, so reset values cannot be checked"
    documented = reset_values()
    assert documented, "the register document has no table with a reset column"
    bench = await started(dut, seed=2)
    mismatches = []
    checked = 0
    for name in bench.plain_registers():
        base = name.partition("+")[0]
        if base not in documented or name in ("STATUS", "IRQ_STATUS", "IRQ_RAW"):
            continue
        base_address = bench.registers.address(base)
        offset = int(name.partition("+")[2] or 0)
        result = await bench.apb.transfer(base_address + offset, write=False)
        value = result.data
        checked += 1
        expected_wait = LOOKUP_WAIT.get(base, 2)
        if result.wait_cycles != expected_wait:
            mismatches.append(f"{name} answered with {result.wait_cycles} wait states, "
                              f"not {expected_wait}")
        if value != documented[base]:
            mismatches.append(f"{name} 0x{value:08x}, documented 0x{documented[base]:08x}")
    dut._log.info("checked %d reset values", checked)
    missing = [name for name in bench.registers.addresses if name not in documented]
    if missing:
        dut._log.warning("no documented reset value for %s", ", ".join(missing))
    assert not mismatches, "; ".join(mismatches)
    assert checked > 0

    # Check the status registers once initialization has ended
    await bench.wait_init()
    init_bit = bench.init_done_bit()
    status = await bench.registers.read("STATUS")
    assert status & ~(1 << init_bit) == documented.get("STATUS", 0) & ~(1 << init_bit), \
        f"STATUS 0x{status:08x} after initialization"


@cocotb.test()
async def unmapped_addresses_error(dut):
    """Reads and writes outside the register map end with PSLVERR."""
    bench = await started(dut, seed=3)
    await bench.wait_init()
    addresses = bench.registers.unmapped(count=12)
    for address in addresses:
        read = await bench.apb.transfer(address, write=False, expect_error=True)
        write = await bench.apb.transfer(address, write=True, data=0xA5A5_5A5A, expect_error=True)
        dut._log.info("0x%04x: read PSLVERR %d, write PSLVERR %d", address, read.error, write.error)

    # Check the map still answers after the errors
    assert await bench.registers.read("ID") == bench.registers.const("IdValue")


@cocotb.test()
async def byte_strobes_on_plain_registers(dut):
    """A plain write changes only the bytes whose strobe is set."""
    bench = await started(dut, seed=4)
    await bench.wait_init()
    address = bench.registers.address("FLUSH_TIMEOUT")
    await bench.apb.write(address, 0x1122_3344)
    await bench.apb.write(address, 0xAABB_CCDD, strobe=0b0101)
    value = await bench.apb.read(address)
    assert value == 0x11BB_33DD, f"FLUSH_TIMEOUT 0x{value:08x} after a strobed write"
