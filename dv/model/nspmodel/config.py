"""Run-time configuration"""

from dataclasses import dataclass, field

# Build geometry
GRAIN_SAMPLES = 8
GROUP_CHANNELS = 32
WINDOW_SLOTS = 16
NEAR_STAGES = 6
NUM_LEVELS = 3
MIN_CHANNELS = 64
MIN_DELAY = 64
COUNT_BITS = 18
ROW_SAMPLE_BITS = 16
WIDTHS = (1, 2, 4, 8, 16, 32, 64, 128, 256)
SPANS = (8, 16, 32)


@dataclass
class Config:
    """One epoch of run-time configuration, as the units see it.

    Follows the Registers section of the Novara-SPS specification (MODE and
    the shadowed run-time registers). Band edges are software inputs to the
    plan and never reach the block.
    """

    beams: int = 2
    channels: int = 256
    delay: int = 256
    span: int = 8
    plan_bank: int = 0
    far_shift: int = 0
    top_frequency: float = 1500.0
    bottom_frequency: float = 1200.0
    clip_threshold: int = 0
    mean_shift: int = 0
    spread_shift: int = 0
    spread_low: int = 0
    spread_high: int = 0
    excision_limit: int = 0
    mask_hold: int = 0
    cand_threshold: int = 0
    trigger_threshold: int = 0
    min_count: int = 0
    link_sweep: int = 0
    link_time: int = 0
    link_width: int = 0
    noise_var_seed: int = 0
    noise_mean_seed: int = 0
    noise_shift: int = 4
    rfi_settle: int = 0
    noise_settle: int = 0
    trigger_holdoff: int = 0
    dump_pre: int = 0
    dump_post: int = 0
    enabled: tuple = field(default=())

    def __post_init__(self):
        for name in ("beams", "channels", "delay"):
            value = getattr(self, name)
            if value <= 0 or value & (value - 1):
                raise ValueError(f"{name} must be a power of two, got {value}")
        if self.channels < MIN_CHANNELS or self.delay < MIN_DELAY:
            raise ValueError("channels and delay must be at least 64")
        if self.span not in SPANS:
            raise ValueError(f"span must be one of {SPANS}, got {self.span}")
        if not self.enabled:
            self.enabled = tuple(range(self.beams))

    @property
    def groups(self):
        """Channel groups of 32 per beam."""
        return self.channels // GROUP_CHANNELS

    @property
    def stages(self):
        """Transform stages, log2 of the channel count."""
        return self.channels.bit_length() - 1

    @property
    def far_stages(self):
        """Stages past the near engine."""
        return max(0, self.stages - NEAR_STAGES)

    @property
    def grains_per_span(self):
        """Grain periods per packet span."""
        return self.span // GRAIN_SAMPLES

    def far_shift_bit(self, level, far_stage):
        """Shift bit of one far stage (0 is the first far stage) of one level."""
        return (self.far_shift >> (8 * level + far_stage)) & 1


# Register addresses
REGISTERS = {
    "CONTROL": 0x008, "MODE": 0x010, "FRAME_GRAINS": 0x014, "FAR_SHIFT": 0x018,
    "RFI_CLIP": 0x01C, "RFI_SHIFT": 0x020, "RFI_SPREAD": 0x024, "RFI_MASK": 0x028,
    "CAND_THRESHOLD": 0x02C, "TRIG_THRESHOLD": 0x030, "MIN_COUNT": 0x034, "LINK": 0x038,
    "LINK_WIDTH": 0x03C, "NOISE_VAR_SEED": 0x040, "NOISE_MEAN_SEED": 0x044,
    "TRIG_HOLDOFF": 0x048, "DUMP_WINDOW": 0x04C, "BEAM_ENABLE0": 0x060,
    "PLAN_ADDRESS": 0x100, "PLAN_DATA": 0x104,
}
SPAN_CODES = {8: 0, 16: 1, 32: 2}


def log2(value):
    return value.bit_length() - 1


def register_values(config):
    """Return {register: value} of the shadowed run-time registers for a configuration.

    Follows the register map in the Registers section of the Novara-SPS
    specification. Every field is range-checked.
    """
    def field(value, width):
        if not 0 <= value < (1 << width):
            raise ValueError(f"register field {value} does not fit {width} bits")
        return value

    values = {
        "MODE": (field(log2(config.beams), 4) | field(log2(config.channels), 4) << 4
                 | field(log2(config.delay), 4) << 8 | SPAN_CODES[config.span] << 12
                 | field(config.plan_bank, 1) << 16),
        "FAR_SHIFT": field(config.far_shift, 24),
        "RFI_CLIP": field(config.clip_threshold, 16),
        "RFI_SHIFT": (field(config.mean_shift, 8) | field(config.spread_shift, 8) << 8
                      | field(config.rfi_settle, 4) << 16),
        "RFI_SPREAD": field(config.spread_low, 16) | field(config.spread_high, 16) << 16,
        "RFI_MASK": field(config.excision_limit, 8) | field(config.mask_hold, 8) << 8,
        "CAND_THRESHOLD": field(config.cand_threshold, 16),
        "TRIG_THRESHOLD": field(config.trigger_threshold, 16),
        "MIN_COUNT": field(config.min_count, 18),
        "LINK": field(config.link_sweep, 16) | field(config.link_time, 16) << 16,
        "LINK_WIDTH": field(config.link_width, 4),
        "NOISE_VAR_SEED": field(config.noise_var_seed, 32),
        "NOISE_MEAN_SEED": field(config.noise_mean_seed & 0xFFFF, 16)
        | field(min(config.noise_shift, 255), 8) << 16 | field(config.noise_settle, 4) << 24,
        "TRIG_HOLDOFF": field(config.trigger_holdoff, 16),
        "DUMP_WINDOW": field(config.dump_pre, 16) | field(config.dump_post, 16) << 16,
    }
    for word in range(8):
        bits = sum(1 << (beam - 32 * word) for beam in config.enabled
                   if 32 * word <= beam < 32 * word + 32)
        values[f"BEAM_ENABLE{word}"] = bits
    return values


def from_register_values(values, **software):
    """Build a Config from shadow register values (inverse of register_values).

    software carries what the block never sees, such as the band edges.
    """
    mode = values["MODE"]
    spans = {code: span for span, code in SPAN_CODES.items()}
    beams = 1 << (mode & 0xF)
    enabled = tuple(beam for beam in range(beams)
                    if (values.get(f"BEAM_ENABLE{beam // 32}", 0) >> (beam % 32)) & 1)
    return Config(
        beams=beams, channels=1 << ((mode >> 4) & 0xF), delay=1 << ((mode >> 8) & 0xF),
        span=spans[(mode >> 12) & 0x3], plan_bank=(mode >> 16) & 1,
        far_shift=values["FAR_SHIFT"] & 0xFFFFFF, clip_threshold=values["RFI_CLIP"] & 0xFFFF,
        mean_shift=values["RFI_SHIFT"] & 0xFF, spread_shift=(values["RFI_SHIFT"] >> 8) & 0xFF,
        rfi_settle=(values["RFI_SHIFT"] >> 16) & 0xF,
        spread_low=values["RFI_SPREAD"] & 0xFFFF, spread_high=values["RFI_SPREAD"] >> 16,
        excision_limit=values["RFI_MASK"] & 0xFF, mask_hold=(values["RFI_MASK"] >> 8) & 0xFF,
        cand_threshold=values["CAND_THRESHOLD"] & 0xFFFF,
        trigger_threshold=values["TRIG_THRESHOLD"] & 0xFFFF,
        min_count=values["MIN_COUNT"] & 0x3FFFF, link_sweep=values["LINK"] & 0xFFFF,
        link_time=values["LINK"] >> 16, link_width=values["LINK_WIDTH"] & 0xF,
        noise_var_seed=values["NOISE_VAR_SEED"], noise_mean_seed=values["NOISE_MEAN_SEED"] & 0xFFFF,
        noise_shift=(values["NOISE_MEAN_SEED"] >> 16) & 0xFF,
        noise_settle=(values["NOISE_MEAN_SEED"] >> 24) & 0xF,
        trigger_holdoff=values["TRIG_HOLDOFF"] & 0xFFFF, dump_pre=values["DUMP_WINDOW"] & 0xFFFF,
        dump_post=values["DUMP_WINDOW"] >> 16, enabled=enabled or (), **software)


def plan_writes(entries, bank):
    """APB writes that load a packed plan into one bank: (address, data) pairs.

    Follows "Plan banks" in the Registers section: PLAN_ADDRESS selects
    entry 0, word 0 of the bank and every PLAN_DATA write advances the word.
    """
    writes = [(REGISTERS["PLAN_ADDRESS"], bank << 16)]
    for entry in entries:
        for word in range(4):
            writes.append((REGISTERS["PLAN_DATA"], (entry >> (32 * word)) & 0xFFFF_FFFF))
    return writes
