"""Candidate and trigger comparison"""

import struct

from nspmodel.boxcar import snr_matches

DESCRIPTOR_BYTES = 64
DESCRIPTOR_FORMAT = "<IBBHHBBIQIIQQII8x"
DESCRIPTOR_FIELDS = ("sequence", "type", "level", "beam", "snr", "width", "flags", "sweep",
                     "sample_time", "sweep_low", "sweep_high", "time_low", "time_high", "hits",
                     "lost")
TRIGGER_FIELDS = ("beam", "level", "sweep", "sample_time", "width", "snr", "dump_start",
                  "dump_length")
NORMAL_TYPE = 0


def raw_bytes(descriptor):
    """Bytes of a descriptor as the ring reader or the model gives it."""
    if isinstance(descriptor, dict):
        return descriptor["raw"].to_bytes(DESCRIPTOR_BYTES, "little")
    return bytes(descriptor)


def fields_of(descriptor):
    """Decode a descriptor into its named fields."""
    return dict(zip(DESCRIPTOR_FIELDS, struct.unpack(DESCRIPTOR_FORMAT, raw_bytes(descriptor))))


def snr_agrees(code, model_code, value):
    """The S/N contract of *Search*: within 0.2% plus one LSB of the floating-point value of
    the model's hit. A model without that value is held to its own code."""
    if value is None:
        return code == model_code
    return snr_matches(code, value)


def descriptor_differences(want, got, skip=()):
    """Fields in which a ring descriptor differs from the model's, S/N held to its contract.

    want is the model's packed descriptor, got the ring's. skip names fields left out, such
    as the sequence number when only some beams are compared."""
    expected, seen = fields_of(want), fields_of(got)
    value = getattr(want, "snr_value", None)
    differences = []
    for name in DESCRIPTOR_FIELDS:
        if name in skip:
            continue
        if name == "snr" and expected["type"] == NORMAL_TYPE:
            agree = snr_agrees(seen[name], expected[name], value)
        else:
            agree = seen[name] == expected[name]
        if not agree:
            differences.append(f"{name} {seen[name]}, model {expected[name]}")
    return differences


def trigger_differences(want, got):
    """Fields in which a trigger port record differs from the model's TriggerRecord."""
    differences = []
    for name in TRIGGER_FIELDS:
        model = getattr(want, name)
        if name == "snr":
            agree = snr_agrees(got[name], model, want.value)
        else:
            agree = got[name] == model
        if not agree:
            differences.append(f"{name} {got[name]}, model {model}")
    return differences
