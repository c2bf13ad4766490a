"""Top-level register access, initialization and quiet ports."""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from ctrl_bench import Apb, IRQ_INIT_DONE, REGISTERS, start_clock, value

QUIET_OUTPUTS = ["m_axi_awvalid_o", "m_axi_wvalid_o", "m_axi_arvalid_o", "trig_valid_o",
                 "s_axis_tready_o"]
RESET_OUTPUTS = QUIET_OUTPUTS + ["m_axi_bready_o", "m_axi_rready_o"]


def idle_inputs(dut):
    dut.s_axis_tvalid_i.value = 0
    dut.s_axis_tdata_i.value = 0
    dut.s_axis_tlast_i.value = 0
    for name in ("awready", "wready", "bvalid", "bid", "bresp", "arready", "rvalid", "rid",
                 "rdata", "rresp", "rlast"):
        getattr(dut, f"m_axi_{name}_i").value = 0
    dut.trig_ready_i.value = 1


def offer_traffic(dut):
    """Offer a packet beat and memory readiness that the top must ignore while it initializes."""
    dut.s_axis_tvalid_i.value = 1
    dut.s_axis_tdata_i.value = random.getrandbits(256)
    dut.m_axi_awready_i.value = 1
    dut.m_axi_arready_i.value = 1
    dut.m_axi_wready_i.value = 1


async def watch_quiet(dut, cycles):
    """Check every cycle of initialization that no port accepts or starts a transfer."""
    started = False
    for _ in range(cycles):
        await FallingEdge(dut.clk_i)
        busy = value(dut.u_ctrl.init_busy_o)
        started = started or busy
        if started and not busy:
            idle_inputs(dut)
            return
        for name in QUIET_OUTPUTS:
            assert value(getattr(dut, name)) == 0, f"{name} asserted during initialization"


async def reset(dut, apb, cycles=4):
    idle_inputs(dut)
    apb.idle()
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, cycles)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


@cocotb.test()
async def top_init_and_quiet_ports(dut):
    """Access right after reset and right after init, with every port quiet during init."""
    start_clock(dut)
    apb = Apb(dut, dut._log)
    dut.rst_ni.value = 0
    await reset(dut, apb)
    offer_traffic(dut)
    watcher = cocotb.start_soon(watch_quiet(dut, 4000))

    # Access in the first cycle after reset ends, while the synchronizer still holds the core
    data, error, waits = await apb.transfer(False, REGISTERS["ID"][0], setup_now=True)
    assert (data, error) == (REGISTERS["ID"][2], 0), f"ID {data:#x} error {error}"
    dut._log.info("first access after reset done in %d wait states", waits)
    assert value(dut.u_ctrl.init_busy_o), "init not running"

    # Table windows refuse access while init runs
    for name in ("PLAN_DATA", "MASK_DATA", "COUNTER_DATA"):
        await apb.reg_read(name, expect_error=True)
    assert await apb.reg_read("STATUS") == 0

    # Access a table window in the first cycle after init ends
    while True:
        await FallingEdge(dut.clk_i)
        if not value(dut.u_ctrl.init_busy_o):
            break
    data, error, _ = await apb.transfer(False, REGISTERS["MASK_DATA"][0], setup_now=True)
    assert (data, error) == (0, 0), f"first access after init: {data:#x} error {error}"
    assert await apb.reg_read("STATUS") == 1
    dut._log.info("init finished and table windows open")

    # The init-done interrupt reaches irq_o once enabled
    assert not value(dut.irq_o)
    await apb.reg_write("IRQ_ENABLE", 1 << IRQ_INIT_DONE)
    await ClockCycles(dut.clk_i, 2)
    assert value(dut.irq_o), "irq_o low with init-done enabled"
    await apb.reg_write("IRQ_STATUS", 1 << IRQ_INIT_DONE)
    await ClockCycles(dut.clk_i, 2)
    assert not value(dut.irq_o), "irq_o high after clearing"
    await watcher
    dut._log.info("packet, memory and trigger ports stayed quiet")


@cocotb.test()
async def top_reset_mid_transfer(dut):
    """Reset the top while an APB write waits, then access in the first cycle after."""
    start_clock(dut)
    apb = Apb(dut, dut._log)
    dut.rst_ni.value = 0
    await reset(dut, apb)
    await apb.reg_write("RING_RETRIES", 0x21)
    assert await apb.reg_read("RING_RETRIES") == 0x21

    await FallingEdge(dut.clk_i)
    dut.psel_i.value = 1
    dut.pwrite_i.value = 1
    dut.paddr_i.value = REGISTERS["RING_RETRIES"][0]
    dut.pwdata_i.value = 0x33
    dut.pstrb_i.value = 0xF
    await FallingEdge(dut.clk_i)
    dut.penable_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    offer_traffic(dut)
    for _ in range(4):
        await ReadOnly()
        assert not value(dut.pready_o) and not value(dut.pslverr_o), "response during reset"
        for name in RESET_OUTPUTS:
            assert value(getattr(dut, name)) == 0, f"{name} asserted in reset"
        await FallingEdge(dut.clk_i)
    apb.idle()
    dut.rst_ni.value = 1
    data, error, _ = await apb.transfer(False, REGISTERS["RING_RETRIES"][0], setup_now=True)
    assert (data, error) == (REGISTERS["RING_RETRIES"][2], 0), \
        f"RING_RETRIES after reset {data:#x} error {error}"
    dut._log.info("reset discarded the interrupted write")
