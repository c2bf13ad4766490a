"""Control unit benches: nsp_ctrl alone, and nsp_top around it."""

import pathlib
import re

import pytest

import nsp_sim
from ctrl_bench import COUNTER_INDEXES, REGISTERS, sources

HERE = pathlib.Path(__file__).resolve().parent

CTRL_TESTS = [
    "reset_values",
    "access_types",
    "unmapped_addresses",
    "shadow_commit",
    "epochs_and_inflight",
    "prime_on_shape_change",
    "prime_on_layout_move",
    "plan_banks",
    "host_mask",
    "counters",
    "init_sequence",
    "reset_mid_transfer",
    "wait_states",
]

FAULT_TESTS = [
    "beam_states_random",
    "jump_after_quarantine",
    "jump_behind_release",
    "long_search_follows",
    "error_limit_burst",
    "stall_and_rejoin",
    "quarantine_serves_looked_up_spans",
    "log_coalescing_random",
    "log_queue_overflow",
    "log_every_key",
    "log_events_every_cycle",
    "log_store_word_errors",
    "log_close_command",
    "log_close_at_first_key",
    "log_copy_word_errors",
    "log_close_waits_for_room",
    "log_far_history_span",
    "log_retired_grain_exact",
    "log_retired_grain_idle",
    "log_retired_grain_pending",
    "log_retired_grain_idle_far",
    "log_full_queue_ages",
    "log_large_moves",
    "log_ingest_drops_counted",
    "log_cand_drops_counted",
    "scrub_pacing",
    "scrub_repairs_mask_word",
    "reset_mid_events",
]

TOP_TESTS = [
    "top_init_and_quiet_ports",
    "top_reset_mid_transfer",
]


@pytest.mark.parametrize("testcase", CTRL_TESTS)
def test_ctrl(testcase):
    print(f"running nsp_ctrl test {testcase}")
    nsp_sim.run("ctrl_unit", "nsp_ctrl", sources("common.f", "common_sim.f", "ctrl.f"),
                "ctrl_tests", HERE, testcase=testcase)


@pytest.mark.parametrize("testcase", FAULT_TESTS)
def test_fault(testcase):
    print(f"running nsp_ctrl fault test {testcase}")
    nsp_sim.run("ctrl_fault", "nsp_ctrl", sources("common.f", "common_sim.f", "ctrl.f"),
                "fault_tests", HERE, testcase=testcase, public=True)


@pytest.mark.parametrize("testcase", TOP_TESTS)
def test_top(testcase):
    print(f"running nsp_top test {testcase}")
    nsp_sim.run("ctrl_top", "nsp_top",
                nsp_sim.file_list("rtl/nsp_reduced.f") + nsp_sim.file_list("rtl/common_sim.f"),
                "top_tests", HERE, testcase=testcase, public=True)


def snake(name):
    return re.sub(r"(?<!^)(?=[A-Z])", "_", name).upper()


def test_header_matches_package():
    """The C header, the register package and the bench table agree on every address and code."""
    package = (nsp_sim.ROOT / "rtl/pkg/nsp_reg_pkg.sv").read_text()
    header = (nsp_sim.ROOT / "sw/nsp_regs.h").read_text()
    defines = {name: int(number, 16) for name, number in
               re.findall(r"#define (NSP_\w+)\s+0x([0-9A-Fa-f]+)u", header)}
    defines.update({name: int(number) for name, number in
                    re.findall(r"#define (NSP_\w+)\s+(\d+)u\b", header)})
    shifts = {name: int(bit) for name, bit in
              re.findall(r"#define (NSP_\w+)\s+\(1u << (\d+)\)", header)}

    addresses = {snake(name): int(number, 16) for name, number in
                 re.findall(r"localparam logic \[RegAddrW-1:0\] Reg(\w+) = 16'h([0-9A-Fa-f]+);",
                            package)}
    print(f"checking {len(addresses)} register addresses")
    assert len(addresses) == len(REGISTERS) - 7
    for name, address in addresses.items():
        if name == "BEAM_ENABLE":
            assert REGISTERS["BEAM_ENABLE0"][0] == address
            assert "0x0060u + 4u" in header
            continue
        assert defines[f"NSP_REG_{name}"] == address, f"header address of {name}"
        assert REGISTERS[name][0] == address, f"bench address of {name}"

    counters = {snake(name): int(number) for name, number in
                re.findall(r"Count(\w+)\s+= 8'd(\d+)", package)}
    assert sorted(counters.values()) == COUNTER_INDEXES
    for name, index in counters.items():
        assert defines[f"NSP_COUNT_{name}"] == index, f"counter {name}"

    irqs = {snake(name): int(bit) for name, bit in
            re.findall(r"localparam int unsigned Irq(\w+) = (\d+);", package)}
    for name, bit in irqs.items():
        assert shifts[f"NSP_IRQ_{name}"] == bit, f"interrupt {name}"

    fields = {snake(name): int(number) for name, number in
              re.findall(r"localparam int unsigned (\w+(?:Lsb|Bit)) = (\d+);", package)}
    for name, lsb in fields.items():
        macro = {"CONTROL_COMMIT_BIT": "NSP_CONTROL_COMMIT",
                 "STATUS_INIT_DONE_BIT": "NSP_STATUS_INIT_DONE",
                 "STATUS_COMMIT_PENDING_BIT": "NSP_STATUS_COMMIT_PENDING",
                 "STATUS_COMMIT_BLOCKED_BIT": "NSP_STATUS_COMMIT_BLOCKED",
                 "MODE_PLAN_BANK_BIT": "NSP_MODE_PLAN_BANK",
                 "PLAN_BANK_BIT": "NSP_PLAN_BANK",
                 "RING_FAULT_BIT": "NSP_RING_FAULT",
                 "RAM_ID_LSB": None}.get(name, "NSP_" + name)
        if macro is None:
            continue
        got = shifts.get(macro, defines.get(macro))
        assert got == lsb, f"field {name}: header {got}, package {lsb}"
    print(f"checked {len(counters)} counters, {len(irqs)} interrupts, {len(fields)} fields")
