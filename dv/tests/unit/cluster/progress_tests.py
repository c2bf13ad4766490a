"""nsp_cluster progress after a pause"""

import random

import cocotb

from cluster_tests import BASE_CONFIG, Bench, item, run_items

GRAINS = 1 << 32
HALF = 1 << 31

# One event of three levels on sweep 20, at input samples 8g, 8g + 1 and 8g + 3
CONFIG = dict(BASE_CONFIG, link_sweep=0, link_time=2, link_width=1, trigger_threshold=3000)
EVENT = {0: [(20, 0, 1, 3100)], 1: [(10, 0, 0, 3300)], 2: [(5, 0, 0, 2000)]}

SEARCH, LEAVE, RESTART = "search", "leave", "restart"


def schedule(steps):
    """Items in work order from (grain, {beam: step}) pairs in time order.

    A search step sends the beam's three items without hits, a leave step the header-only
    flush item, and a restart step the prime-start flush item with the event's level-0 hit and
    the level-1 and level-2 items with theirs.
    """
    items = []
    for grain, beams in steps:
        for beam in sorted(beams):
            step = beams[beam]
            if step == LEAVE:
                items.append(item(beam, 0, grain % GRAINS, [], flush=1, config=CONFIG))
                continue
            for level in range(3):
                hits = EVENT[level] if step == RESTART else []
                flush = int(step == RESTART and level == 0)
                items.append(item(beam, level, grain % GRAINS, hits, flush=flush, config=CONFIG))
    return items


def every(beams, step):
    return {beam: step for beam in beams}


def restart(beams, grain):
    """The restart grain of the beams and the two grains that close their events."""
    return [(grain, every(beams, RESTART)), (grain + 1, every(beams, SEARCH)),
            (grain + 2, every(beams, SEARCH))]


async def check_one_candidate_per_event(dut, items, beams, seed, events=1):
    """Run the items against the model and check that each event of the restarted beams gave
    one candidate of its three hits, with the level-1 hit as its peak."""
    grains = list(dict.fromkeys(header["grain"] for header, _, _ in items))
    dut._log.info("%d items over grains %s", len(items), grains)
    bench = Bench(dut, seed=seed)
    await bench.start()
    await bench.drive(items)
    await bench.settle(len(items))

    # Report every beam's candidates before the model compare
    made = {}
    for beam in beams:
        made[beam] = [(c["level"], c["sample_time"], c["hits"]) for c in bench.candidates
                      if c["beam"] == beam]
        dut._log.info("beam %d candidates (level, sample time, hits): %s", beam, made[beam])
    bench.check()
    for beam in beams:
        assert [(level, hits) for level, _, hits in made[beam]] == [(1, 3)] * events, \
            f"beam {beam} events gave {made[beam]}"


@cocotb.test()
async def aged_progress(dut):
    """Beams that restart 2^31 grains or more after their last items of levels 1 and 2 hold the
    restart grain's level-0 hits for that grain's level-1 and level-2 items.

    Beam 0 leaves with a header-only flush item and beam 1 has no items, and both restart
    2^31 + 37 grains after their last search grain. Beam 2 searches on alone and restarts
    exactly 2^31 grains after its last items.
    """
    first = 1000
    again = first + 1 + HALF + 37
    steps = [(first, every(range(3), SEARCH)), (first + 1, every(range(3), SEARCH)),
             (first + 2, {0: LEAVE, 2: SEARCH})]
    steps += [(grain, {2: SEARCH}) for grain in range(first + 3, again - HALF + 1)]
    steps += restart(range(3), again)
    await check_one_candidate_per_event(dut, schedule(steps), range(3), seed=31)


@cocotb.test()
async def aged_progress_wrap(dut):
    """The aged restart across the wrap of the grain index.

    The three beams search two grains together. Beam 2 restarts at grain 2^32 - 1, 2^31 + 39
    grains after its last items, and searches on across the wrap. Beam 0 leaves with a
    header-only flush item and beam 1 has no items, and both restart at grain 0, whose flush
    item sets their progress to the last sample time before the wrap.
    """
    first = HALF - 41
    steps = [(first, every(range(3), SEARCH)), (first + 1, every(range(3), SEARCH)),
             (first + 2, {0: LEAVE}), (GRAINS - 1, {2: RESTART}),
             (0, {0: RESTART, 1: RESTART, 2: SEARCH}), (1, every(range(3), SEARCH)),
             (2, every(range(2), SEARCH))]
    await check_one_candidate_per_event(dut, schedule(steps), range(3), seed=32)


@cocotb.test()
async def pause_under_half(dut):
    """Beams that restart 2^31 - 1 grains after their last items behave as after a short pause.

    Beam 0 leaves with a header-only flush item and beam 1 has no items. The second pair of
    restarts crosses the wrap of the grain index.
    """
    steps = []
    for first in (77, GRAINS - 5):
        steps += [(first, every(range(2), SEARCH)), (first + 1, {0: LEAVE})]
        steps += restart(range(2), first + HALF - 1)
    items = schedule(steps)
    await check_one_candidate_per_event(dut, items, range(2), seed=33, events=2)


@cocotb.test()
async def short_pause(dut):
    """Beams that restart three grains after a header-only flush item or after no items hold
    the restart grain's level-0 hits for that grain's level-1 and level-2 items."""
    first = 5
    steps = [(first, every(range(4), SEARCH)), (first + 1, every(range(4), SEARCH)),
             (first + 2, {0: LEAVE, 2: LEAVE})]
    steps += restart(range(4), first + 4)
    await check_one_candidate_per_event(dut, schedule(steps), range(4), seed=34)


@cocotb.test()
async def earlier_restart(dut):
    """Beams that restart three grains before their last items, as after a backward move of
    the grain index, hold the restart grain's level-0 hits for that grain's level-1 and level-2
    items."""
    first = 400
    steps = [(first, every(range(2), SEARCH)), (first + 1, every(range(2), SEARCH)),
             (first + 2, {0: LEAVE})]
    steps += restart(range(2), first - 2)
    await check_one_candidate_per_event(dut, schedule(steps), range(2), seed=36)


@cocotb.test()
async def unseen_levels_at_flush(dut):
    """A flush item leaves levels without an item unseen, so a beam that has had only level-0
    items closes the hit of its flush item at the end of that item."""
    items = [item(0, 0, grain, [], config=CONFIG) for grain in range(3)]
    items.append(item(0, 0, 3, EVENT[0], flush=1, config=CONFIG))
    items.append(item(0, 0, 4, [], config=CONFIG))
    bench = await run_items(dut, items, seed=35)
    assert [(c["level"], c["hits"], c["flushed"]) for c in bench.candidates] == [(0, 1, 0)], \
        f"candidates {bench.candidates}"


def paused_traffic(rng, periods, config):
    """Items in work order for four beams with events and noise hits, where the search pauses
    now and then for a few grains, about half the wrap or nearly the whole wrap, which is a
    move back by a few grains, and beams leave with a header-only flush item or stop sending
    items, and come back.

    Every beam's first item after a pause or an absence carries the flush flag, and an event
    starts in that grain at half of the returns. S/N values of different levels never tie.
    Returns the items and the number of returns 2^31 grains or more after the beam's last
    items.
    """
    items = []
    grain = rng.randrange(GRAINS)
    last = {}
    away = {}
    returning = set(range(4))
    clumps = {beam: [] for beam in range(4)}
    aged = 0
    for _ in range(periods):
        # Pause the search now and then, and restart every beam after it
        if rng.random() < 0.12:
            pause = rng.choice([rng.randrange(2, 40), HALF - 1, HALF, HALF + rng.randrange(1, 40),
                                GRAINS - rng.randrange(2, 40)])
            grain += pause - 1
            returning = set(range(4))
        grain %= GRAINS
        for beam in range(4):
            if away.get(beam, 0) > 0:
                away[beam] -= 1
                continue

            # Leave now and then, with or without a flush item
            if beam not in returning and rng.random() < 0.06:
                away[beam] = rng.randrange(1, 4)
                returning.add(beam)
                if rng.random() < 0.5:
                    items.append(item(beam, 0, grain, [], flush=1, config=config))
                continue
            flush = int(beam in returning)
            returning.discard(beam)
            if flush:
                aged += beam in last and (grain - last[beam]) % GRAINS >= HALF
                if rng.random() < 0.5:
                    clumps[beam].append([rng.randrange(64), 0, rng.randrange(2, 5)])
            elif rng.random() < 0.2:
                clumps[beam].append([rng.randrange(64), rng.randrange(8), rng.randrange(2, 5)])
            for level in range(3):
                hits = []
                for centre, start, _ in clumps[beam]:
                    for _ in range(rng.randrange(1, 4)):
                        sample = min(7, start + rng.randrange(3)) >> level
                        hits.append(((centre >> level) + rng.randrange(-1, 2) + 1, sample,
                                     rng.randrange(3), 3 * rng.randrange(300, 1100) + level))
                if rng.random() < 0.3:
                    hits.append((rng.randrange(100, 200), rng.randrange(8 >> level),
                                 rng.randrange(9), 3 * rng.randrange(30, 1000) + level))
                rng.shuffle(hits)
                items.append(item(beam, level, grain, hits, flush=flush if level == 0 else 0,
                                  config=config))
            last[beam] = grain
            for clump in clumps[beam]:
                clump[1] = 0
                clump[2] -= 1
            clumps[beam] = [clump for clump in clumps[beam] if clump[2] > 0]
        grain += 1
    return items, aged


@cocotb.test()
async def random_pauses(dut):
    """Random events across pauses of the search and absences of beams, on the run's seed."""
    seed = cocotb.RANDOM_SEED
    rng = random.Random(seed)
    config = dict(BASE_CONFIG, link_sweep=rng.choice([2, 4, 8]), link_time=rng.choice([1, 2, 4]),
                  link_width=rng.choice([1, 2]))
    items, aged = paused_traffic(rng, 80, config)
    flushes = sum(header["flush"] for header, _, _ in items)
    dut._log.info("seed %d: %d items, %d hits, %d flush items, %d returns after 2^31 grains or "
                  "more", seed, len(items), sum(len(hits) for _, hits, _ in items), flushes, aged)
    bench = await run_items(dut, items, seed=seed, cand_ready=0.7, trigger_ready=0.7, gap=0.1)
    assert aged > 0, "no beam returned 2^31 grains or more after its last items"
    assert any(c["hits"] > 2 for c in bench.candidates), "the traffic formed multi-hit clusters"
