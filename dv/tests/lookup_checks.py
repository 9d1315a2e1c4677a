from skmodel import regs


async def check_identity(test, control):
    """ID, CONFIG0 and CONFIG1 against the test's own geometry."""
    geometry = test.reference.geometry
    assert await control.read(regs.ID) == regs.ID_VALUE
    config0 = await control.read(regs.CONFIG0)
    assert config0 == geometry.config0(), f"CONFIG0 {config0:#x}, expected {geometry.config0():#x}"
    config1 = await control.read(regs.CONFIG1)
    assert config1 == geometry.config1(), f"CONFIG1 {config1:#x}, expected {geometry.config1():#x}"


async def check_counters(test, control, keys):
    """Counters 0 to 6 and 13 to 15 against the keys sent and the results the
    scoreboard checked."""
    kinds = test.env.scoreboard.kinds
    wanted = {
        regs.COUNT_KEYS: len(keys),
        regs.COUNT_RESULTS: kinds["results"],
        regs.COUNT_HITS: kinds["hit"],
        regs.COUNT_SPILL_HITS: kinds["spill_hit"],
        regs.COUNT_MISSES: kinds["miss"],
        regs.COUNT_UNCORRECTABLE: kinds["uncorrectable"],
        regs.COUNT_BAD_KEYS: kinds["bad_key"],
        regs.COUNT_GREEN: kinds["green"],
        regs.COUNT_YELLOW: kinds["yellow"],
        regs.COUNT_RED: kinds["red"],
    }
    for index, value in wanted.items():
        actual = await control.counter(index)
        assert actual == value, f"COUNTER[{index}] is {actual}, expected {value}"
