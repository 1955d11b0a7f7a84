import cocotb

from .registers import COUNTERS


def counter_reads(env):
    """The last value read from every counter in the final segment, which finish reads after the last frame."""
    values = {}
    for access in env.segment.apb:
        if not access[1]:
            values[access[2]] = access[5]
    return {name: values.get(address) for name, address in COUNTERS.items()}


def table_test(module, name, run, doc):
    """A cocotb test called name that awaits run(dut, name)."""

    async def test(dut):
        await run(dut, name)

    # Register it under the calling module, because cocotb seeds a test's random state from its full name
    test.__module__ = module
    test.__name__ = name
    test.__qualname__ = name
    test.__doc__ = doc
    return cocotb.test()(test)
