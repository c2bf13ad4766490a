"""Stream beats"""

from dataclasses import dataclass, field

from .config import GRAIN_SAMPLES

STATE_CODES = {"off": 0, "prime": 1, "run": 2, "quarantine": 3, "rejoin": 4}

BUILDS = {
    "full": {"beams": 256, "channels": 16384, "delay": 4096},
    "reduced": {"beams": 4, "channels": 1024, "delay": 1024},
}


def clog2(value):
    """$clog2 of SystemVerilog."""
    return max(0, (value - 1).bit_length())


@dataclass
class ItemHeader:
    """item_header_t. Follows "Work-item header" in the Design section."""

    beam: int
    grain: int
    level: int
    epoch: int = 0
    state: str = "run"
    prime_start: int = 0
    flush: bool = False


@dataclass
class RowBeat:
    """row_beat_t on the far-to-boxcar stream.

    Follows "Row stream to the boxcar" in the Transform section of the
    Novara-SPS specification. A header beat has header set and every row
    field zero, a row beat has header None.
    """

    is_header: bool
    header: ItemHeader = None
    subband: int = 0
    row: int = 0
    sample: list = field(default_factory=lambda: [0] * GRAIN_SAMPLES)
    count: int = 0
    last: bool = False


def header_fields(build):
    """Field (name, width) list of item_header_t, most significant first."""
    sizes = BUILDS[build]
    return [("beam", max(1, clog2(sizes["beams"]))), ("grain", 32), ("level", 2),
            ("epoch", 2), ("state", 3), ("prime_start", 32), ("flush", 1)]


def pack_header(header, build="reduced"):
    """Pack an ItemHeader into the bits of item_header_t."""
    word = 0
    for name, width in header_fields(build):
        value = getattr(header, name) if header is not None else 0
        if name == "state" and header is not None:
            value = STATE_CODES[value]
        word = (word << width) | (int(value) & ((1 << width) - 1))
    return word


def pack_row_beat(beat, build="reduced"):
    """Pack a RowBeat into the integer value of row_beat_t for a build.

    Follows row_beat_t in the shared package: fields from is_header (most
    significant) to last, sample[7] above sample[0].
    """
    sizes = BUILDS[build]
    header_width = sum(width for _, width in header_fields(build))
    subband_width = clog2(sizes["channels"] - 1)
    row_width = clog2(sizes["delay"])
    samples = 0
    for index in reversed(range(GRAIN_SAMPLES)):
        samples = (samples << 16) | (beat.sample[index] & 0xFFFF)
    fields = [(int(beat.is_header), 1), (pack_header(beat.header, build), header_width),
              (beat.subband, subband_width), (beat.row, row_width),
              (samples, 16 * GRAIN_SAMPLES), (beat.count, 18), (int(beat.last), 1)]
    word = 0
    for value, width in fields:
        word = (word << width) | (int(value) & ((1 << width) - 1))
    return word


def row_beats(header, rows, counts, first_row):
    """Build one item's beats: the header beat, then every searched row in order."""
    beats = [RowBeat(True, header)]
    delay = len(counts)
    for row in range(first_row, delay):
        sample = [int(value) for value in rows[row]] + [0] * (GRAIN_SAMPLES - rows.shape[1])
        beats.append(RowBeat(False, None, 0, row, sample, int(counts[row]), row == delay - 1))
    return beats
