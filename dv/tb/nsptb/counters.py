"""Counter window reads"""


async def read_counter(registers, name, beam=0):
    """Read one counter of a beam through COUNTER_SELECT and COUNTER_DATA."""
    select = beam << registers.const("CounterBeamLsb") \
        | registers.const(name) << registers.const("CounterIndexLsb")
    await registers.write("COUNTER_SELECT", select)
    return await registers.read("COUNTER_DATA")


async def read_counters(registers, names, beams):
    """Read counters of several beams as {beam: {name: value}}."""
    return {beam: {name: await read_counter(registers, name, beam) for name in names}
            for beam in beams}
