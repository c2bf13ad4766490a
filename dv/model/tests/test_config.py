"""Register-level configuration self-checks"""

import pytest

from nspmodel.config import (REGISTERS, Config, from_register_values, plan_writes,
                             register_values)
from nspmodel.plan import compute_plan, plan_entries, unpack_entry


def test_mode_fields():
    config = Config(beams=4, channels=1024, delay=256, span=16, plan_bank=1)
    values = register_values(config)
    assert values["MODE"] == 0x2 | (10 << 4) | (8 << 8) | (1 << 12) | (1 << 16)
    assert values["BEAM_ENABLE0"] == 0xF


def test_register_round_trip():
    config = Config(beams=2, channels=256, delay=64, span=32, far_shift=0x030201,
                    clip_threshold=90, mean_shift=4, spread_shift=5, spread_low=2,
                    spread_high=900, excision_limit=6, mask_hold=12, cand_threshold=400,
                    trigger_threshold=700, min_count=100, link_sweep=8, link_time=40,
                    link_width=2, noise_var_seed=1 << 24, noise_mean_seed=0xFF80,
                    trigger_holdoff=500, dump_pre=64, dump_post=32, enabled=(1,))
    values = register_values(config)
    assert values["LINK"] == 8 | (40 << 16)
    assert values["RFI_SHIFT"] == 4 | (5 << 8)
    rebuilt = from_register_values(values, top_frequency=config.top_frequency,
                                   bottom_frequency=config.bottom_frequency)
    assert rebuilt == config


def test_field_range_is_checked():
    with pytest.raises(ValueError):
        register_values(Config(beams=2, channels=64, delay=64, min_count=1 << 18))


def test_plan_writes_rebuild_entries():
    plan = compute_plan(128, 64, 1500.0, 1200.0)
    entries = plan_entries(plan)
    writes = plan_writes(entries, 1)
    assert writes[0] == (REGISTERS["PLAN_ADDRESS"], 1 << 16)
    data = [value for _, value in writes[1:]]
    assert len(data) == 4 * 127
    rebuilt = [sum(data[4 * index + word] << (32 * word) for word in range(4))
               for index in range(127)]
    assert rebuilt == entries
    assert unpack_entry(entries[-1])["max_row"] == 63
