"""Model of the far item buffer: items, the stream it must pass on, and its error events"""

from nsptb.svpackage import nsp_pkg

PKG = nsp_pkg()
GRAIN_SAMPLES = PKG.constants["GrainSamples"]
ERR_UNCORRECTABLE = PKG.enums["error_kind_e"]["ErrUncorrectable"]
ERR_CORRECTABLE = PKG.enums["error_kind_e"]["ErrCorrectable"]
UNIT_FAR = PKG.enums["unit_e"]["UnitFar"]
BEAM_RUN = PKG.enums["beam_state_e"]["BeamRun"]
ITEM_BUFFER_BIT = 1 << 14
HALF_BIT = 1 << 15
WIDEST_WINDOW = 256


def first_row(level, delay):
    """First final row on the stream, from the Transform section."""
    return 0 if level == 0 else delay // 2


def make_item(rng, beam, grain, level, delay, flush=False):
    """One item of final rows with random sums and counts, or a header-only flush item."""
    header = {"beam": beam, "grain": grain, "level": level, "epoch": grain % 4,
              "state": BEAM_RUN, "prime_start": 0, "flush": int(flush)}
    rows = []
    if not flush:
        samples = GRAIN_SAMPLES >> level
        for row in range(first_row(level, delay), delay):
            values = [rng.getrandbits(16) for _ in range(samples)]
            rows.append((row, values + [0] * (GRAIN_SAMPLES - samples), rng.getrandbits(18)))
    return {"header": header, "rows": rows}


def item_beats(item):
    """The item as the Transform section puts it on the row stream."""
    beats = [{"is_header": 1, "header": item["header"], "last": int(not item["rows"])}]
    for index, (row, samples, count) in enumerate(item["rows"]):
        beats.append({"is_header": 0, "row": row, "sample": samples, "count": count,
                      "last": int(index == len(item["rows"]) - 1)})
    return beats


def expected_stream(items, poisoned=(), first_half=0):
    """Output beats and error events for `items`.

    `poisoned` maps (item index, row address) to "uncorrectable" or "correctable". Items
    alternate between the halves, starting with `first_half`. A poisoned row leaves with value 0
    and count 0 and one uncorrectable event whose span covers every grain whose windows reach
    the row. A corrected row leaves unchanged with one correctable event of span zero.
    """
    beats = []
    events = []
    poisoned = dict(poisoned)
    for number, item in enumerate(items):
        half = (first_half + number) % 2
        header = item["header"]
        for beat in item_beats(item):
            if not beat["is_header"]:
                address = beat["row"] - item["rows"][0][0]
                kind = poisoned.get((number, address))
                if kind == "uncorrectable":
                    beat = dict(beat, sample=[0] * GRAIN_SAMPLES, count=0)
                if kind:
                    span = WIDEST_WINDOW * (1 << header["level"]) // GRAIN_SAMPLES - 1
                    events.append({
                        "kind": ERR_UNCORRECTABLE if kind == "uncorrectable" else ERR_CORRECTABLE,
                        "unit": UNIT_FAR, "beam": header["beam"], "grain": header["grain"],
                        "detail": address | ITEM_BUFFER_BIT | (HALF_BIT if half else 0),
                        "span": span if kind == "uncorrectable" else 0})
            beats.append(beat)
    return beats, events


def stalled_intake(items, out_depth):
    """Beats taken while the output is held off from the start.

    The writer starts an item only in a free half. The reader moves beats of the oldest
    complete item into the output queue of `out_depth` beats and frees the item's half once its
    last beat is queued.
    """
    sizes = [len(item_beats(item)) for item in items]
    accepted = released = 0
    room = out_depth
    while True:
        if released < accepted and sizes[released] <= room:
            room -= sizes[released]
            released += 1
        elif accepted < len(sizes) and accepted - released < 2:
            accepted += 1
        else:
            return sum(sizes[:accepted])
