"""Uncorrectable word in ingest's payload store"""

import cocotb

from nsptb.invariants import Injected, close_log, compare_rows
from nspmodel import Model
from tb_fault_run import FaultRun, finish_checks, items_of

GRAINS = 8
HELD_GRAIN = 3
POISONED_BEAM = 1
POISONED_GROUP = 0
POISONED_SAMPLE = 5
DOUBLE_BIT = 0b11
STORE_WAIT = 200
HALVES = 2
BANKS = 4
MACRO_WORDS = 256


def payload_columns(dut):
    """The first 32-bit column of every payload word, as (half, bank, address, handle)."""
    for half in range(HALVES):
        for bank in range(BANKS):
            ram = dut.u_ingest.u_store.gen_half[half].gen_bank[bank].u_ram.u_ram
            for row_index, row in enumerate(ram.gen_macro.gen_row):
                macro = row.gen_column[0].gen_256x32.u_macro.mem
                for word in range(MACRO_WORDS):
                    yield half, bank, row_index * MACRO_WORDS + word, macro[word]


def find_payload_word(dut, power):
    """The stored column that holds channels 0 and 1 of one sample, given the sample's 32
    powers. Each of the sample's eight words must be found exactly once, so that the flip
    hits that sample and no other."""
    patterns = {}
    for quad in range(8):
        low, high = int(power[4 * quad]), int(power[4 * quad + 1])
        patterns[low | high << 16] = quad
    matches = {}
    for half, bank, address, handle in payload_columns(dut):
        value = handle.value
        if value.is_resolvable and int(value) in patterns:
            matches.setdefault(patterns[int(value)], []).append((half, bank, address, handle))
    found = {quad: len(places) for quad, places in matches.items()}
    assert sorted(found) == list(range(8)) and set(found.values()) == {1}, \
        f"payload columns holding each word of the poisoned sample: {found}"
    return matches[0][0]


@cocotb.test()
async def payload_word_double_bit(dut):
    """Hold the head packet of grain 3 back so that the packets behind it wait in the window,
    flip two bits of one payload word of beam 1's sample 5, then send the head. The sample's
    32 channels are flagged and counted as rejected, one ErrUncorrectable entry of ingest is
    logged, every row grain equals the model, and the accounting holds with the lost
    channel-samples as the extra term."""
    run = FaultRun(dut, seed=57, grains=GRAINS, search=False)
    await run.start()
    await run.send_until(HELD_GRAIN)

    # Send the round behind its held head packet
    run.stream.power = run.power()
    packets = run.stream.ordered(1)
    head, behind = packets[0], packets[1:]
    target = next(packet for packet in behind
                  if (packet.beam, packet.first_channel // 32) == (POISONED_BEAM, POISONED_GROUP))
    run.packets += behind + [head]
    run.sent = HELD_GRAIN + 1
    assert await run.bench.axis.send(behind, run.stream), "reset cut the packet input short"
    await run.bench.clock.cycles(STORE_WAIT)

    # Poison one word of the waiting packet
    half, bank, address, handle = find_payload_word(dut, target.power[POISONED_SAMPLE])
    handle.value = int(handle.value) ^ DOUBLE_BIT
    run.log.info("flipped two bits of payload half %d bank %d word %d, beam %d sequence %d "
                 "sample %d", half, bank, address, POISONED_BEAM, target.sequence,
                 POISONED_SAMPLE)
    assert await run.bench.axis.send([head], run.stream), "reset cut the packet input short"
    await run.send_until(GRAINS)

    # Compare with the model of the poisoned sample
    poisoned = {(target.sequence, POISONED_BEAM, POISONED_GROUP, POISONED_SAMPLE)}
    words = [[word for word, _ in packet.beats()] for packet in run.good_packets()]
    results = Model(run.config, plan=run.plan, epoch=run.epoch).run(words, poisoned=poisoned)
    expected = items_of(results)
    items = await run.finish(expected)
    problems = compare_rows(expected, items, {0, 1}, run.log)
    await close_log(run.bench)
    grain = target.sequence * run.config.span // 8 + POISONED_SAMPLE // 8
    injected = [Injected("ErrUncorrectable", "UnitIngest", POISONED_BEAM, grain, grain, 1)]
    lost = {POISONED_BEAM: 32}
    more, entries = await run.invariants(items, injected, lost=lost)
    problems += more
    logged = [entry for entry in entries if entry.kind == "ErrUncorrectable"]
    want_detail = POISONED_GROUP << 5 | POISONED_SAMPLE
    if logged and logged[0].detail != want_detail:
        problems.append(f"ErrUncorrectable detail 0x{logged[0].detail:04x}, expected "
                        f"0x{want_detail:04x}")
    finish_checks(run, problems)
