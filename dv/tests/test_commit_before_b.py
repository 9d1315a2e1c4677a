import cocotb
import pyuvm
from cocotb.triggers import RisingEdge
from skmodel import regs, rulegen
from skmodel.builder import IMAGE_TARGET_SHIFT, build_tree
from skmodel.fields import TARGET_ACTION, TARGET_BEATS, TARGET_LEAF
from skmodel.geometry import MEMORY_ID_ACTION, MEMORY_ID_LEAF0, memory_id
from skmodel.refmodel import LATENCY
from update_helpers import (
    NetworkMonitor,
    Pool,
    check_commit_ack,
    check_every_latency,
    longest_burst,
    write_bursts,
)

from env.axi_agents import OKAY, SLVERR
from env.base_test import SkBaseTest, full_rate_faults, switching_keys
from env.clocking import cycle_now, wait_cycles
from env.control import Control
from env.first_access import RawCsrAccess

PROFILE = 0
RULE_SETS = ("acl-small-701", "acl-small-702", "acl6-small-704", "acl-small-703")
# memory of the burst that races each commit
RACE_KINDS = ("split", "leaf", "action", "cut1")
OFFSET_MASK = (1 << 27) - 1
BEAT_BYTES = 16
CODE_MASK = 0xF
COUNT_SHIFT = 16
REGION_FREE = 0
REGION_ACTIVE = 1
# o_irq follows INT_STATUS within this many cycles of the B that sets it
IRQ_DELAY = 2
SETTLE = 100
BEAT_LIMIT = 20_000


def burst_rows(address, data, leaf_size):
    """Target, row count and memory IDs of one burst of pipeline 0."""
    target = address >> IMAGE_TARGET_SHIFT & 0xF
    row_size = BEAT_BYTES * TARGET_BEATS[target]
    first = (address & OFFSET_MASK) // row_size
    rows = len(data) // row_size
    if target == TARGET_ACTION:
        memories = {MEMORY_ID_ACTION}
    elif target == TARGET_LEAF:
        memories = {
            memory_id(0, MEMORY_ID_LEAF0 + slot % leaf_size) for slot in range(first, first + rows)
        }
    else:
        memories = {memory_id(0, target)}
    return target, rows, memories


@pyuvm.test()
class CommitBeforeB(SkBaseTest):
    """A COMMIT naming a FREE region, with its handshake in the cycle after the last W
    beat of a burst to that region, is refused with ROWS_PENDING and changes nothing.
    The same commit after the burst's B is taken."""

    async def body(self):
        self.control = Control(self.env)
        await self.wait_init()
        control = self.control
        geometry = self.reference.geometry
        rules = self.parameters["RULES"]
        bounds = [control.region_bounds(0, region, 2) for region in (0, 1)]
        for region in (0, 1):
            await control.set_bounds(0, region, bounds[region])
        await control.write(regs.INT_ENABLE, regs.INT_COMMIT_REFUSED)
        sets = [rulegen.generate(name, id_space=rules) for name in RULE_SETS]
        keys = []
        for index, pairs in enumerate(sets):
            keys += rulegen.hit_keys(pairs, 120, f"{self.seed}/{index}", PROFILE)
        pool = Pool(self.rng, keys)

        points = []
        for index, (pairs, kind) in enumerate(zip(sets, RACE_KINDS)):
            region = index % 2
            image = build_tree(
                pairs, geometry.leaf_size, geometry, bounds[region], region=region, pipeline=0
            )
            writes = image.writes()
            race = writes.pop(longest_burst(writes, kind))

            # the other bursts land while no key runs, and the race meets the full load
            responses = await write_bursts(self.env, writes, outstanding=2)
            assert all(resp == OKAY for resp in responses), f"round {index}: {responses}"
            self.reference.image_written(image)
            await control.arm(PROFILE, 0, image.descriptor)
            traffic = self.start_traffic(pool.draw)
            await wait_cycles(self.dut, SETTLE)
            points.append(await self.race(index, kind, region, *race))
            await wait_cycles(self.dut, 2 * LATENCY)
            await traffic.stop()

        await self.drain()
        check_every_latency(self.env.scoreboard)
        for point in points:
            assert switching_keys(
                self.reference, self.env.scoreboard.accepted, point, LATENCY
            ), f"no key near the commit point {point} saw the new image"

    async def race(self, index, kind, region, address, data):
        control = self.control
        target, rows, memories = burst_rows(address, data, self.reference.geometry.leaf_size)
        if kind == "leaf":
            assert len(memories) > 1, f"round {index}: leaf burst of {rows} slots in one column"
        status, counter = await self.counts()

        # burst and commit
        monitor = NetworkMonitor(self.dut, sorted(memories)).start()
        count = len(self.env.image.bursts)
        commit = cocotb.start_soon(self.commit_after_last_beat())
        resp = await self.env.image.write(address, data)
        await commit
        await monitor.stop()
        assert resp == OKAY, f"round {index}: {kind} burst answered {resp}"
        burst = self.env.image.bursts[count]
        assert burst.address == address
        record = self.env.csr.writes[-1]
        assert record.address == regs.COMMIT, f"last CSR write went to {record.address:#06x}"
        record.claimed = True
        check_commit_ack(record)

        # race from the recorded handshakes
        offset = record.aw_cycle - burst.w_cycles[-1]
        assert offset == 1, f"round {index}: commit handshake {offset} cycles after the last W beat"
        landed = sorted(
            cycle
            for memory in memories
            for cycle in monitor.reports(memory, "landed", burst.aw_cycle, burst.b_cycle)
        )
        assert len(landed) == rows, f"round {index}: {len(landed)} landed reports for {rows} rows"
        evaluated = record.b_cycle - 1
        self.logger.info(
            f"round {index} ({kind}, {rows} rows): last W beat {burst.w_cycles[-1]}, commit "
            f"handshake {record.aw_cycle}, evaluated {evaluated}, last row reported landed "
            f"{landed[-1]}, B {burst.b_cycle}, commit answered {record.resp}"
        )
        assert record.aw_cycle < burst.b_cycle, (
            f"round {index}: race not reached, commit handshake in cycle {record.aw_cycle} "
            f"and the burst's B in cycle {burst.b_cycle}"
        )
        if record.resp == OKAY:
            assert landed[-1] >= evaluated, (
                f"round {index}: race not reached, the last row was reported landed in cycle "
                f"{landed[-1]} and the commit evaluated in cycle {evaluated}"
            )
            raise AssertionError(
                f"round {index}: commit evaluated in cycle {evaluated} taken while its region "
                f"had a {kind} row unwritten until cycle {landed[-1]}"
            )
        assert record.resp == SLVERR, f"round {index}: commit answered {record.resp}"

        # refusal in registers and interrupt
        irq = int(self.dut.irq.value)
        after, counter_after = await self.counts()
        assert after & CODE_MASK == regs.COMMIT_ROWS_PENDING, (
            f"round {index}: commit refused with code {after & CODE_MASK}, expected "
            f"{regs.COMMIT_ROWS_PENDING}"
        )
        assert after >> COUNT_SHIFT == (status >> COUNT_SHIFT) + 1, (
            f"round {index}: COMMIT_STATUS count {after >> COUNT_SHIFT} after "
            f"{status >> COUNT_SHIFT}"
        )
        assert counter_after == counter + 1, (
            f"round {index}: refused-commit counter {counter_after} after {counter}"
        )
        pending = await control.read(regs.INT_STATUS)
        assert pending & regs.INT_COMMIT_REFUSED, f"round {index}: INT_STATUS {pending:#x}"
        assert irq == 1, f"round {index}: o_irq low after a refused commit"
        await control.write(regs.INT_STATUS, regs.INT_COMMIT_REFUSED)
        await wait_cycles(self.dut, IRQ_DELAY)
        assert int(self.dut.irq.value) == 0, f"round {index}: o_irq still high after the clear"

        # region states unchanged
        state, rows_pending = await control.region_state(0, region, target)
        assert (state, rows_pending) == (REGION_FREE, 0), (
            f"round {index}: region {region} state {state} with {rows_pending} rows pending "
            f"after the refusal and the B"
        )
        live, _ = await control.region_state(0, region ^ 1, target)
        expected = REGION_ACTIVE if index else REGION_FREE
        assert (
            live == expected
        ), f"round {index}: region {region ^ 1} state {live}, expected {expected}"

        # same commit after the B
        retry = await control.commit_ok(PROFILE, 0b1)
        check_commit_ack(retry)
        status_after, counter_final = await self.counts()
        assert status_after & CODE_MASK == regs.COMMIT_OK, (
            f"round {index}: COMMIT_STATUS {status_after:#x} after the commit was taken"
        )
        assert counter_final == counter_after, f"round {index}: refusal counter moved on the retry"
        state, _ = await control.region_state(0, region, target)
        assert (
            state == REGION_ACTIVE
        ), f"round {index}: region {region} state {state} after the retry"
        await wait_cycles(self.dut, LATENCY)

        # keys held on the old version
        between = [
            accept
            for accept in self.env.scoreboard.accepted
            if record.b_cycle <= accept.cycle < retry.b_cycle
        ]
        telling = switching_keys(self.reference, between, retry.b_cycle, retry.b_cycle)
        assert telling, (
            f"round {index}: no key between the refusal and the retry tells the versions apart"
        )
        faults = full_rate_faults(
            self.env.keys.monitor.cycles, burst.aw_cycle - SETTLE // 2, retry.b_cycle + LATENCY
        )
        assert not faults, f"round {index}: key load not full during the race, first {faults[0]}"
        self.logger.info(
            f"round {index}: retry point {retry.b_cycle}, {telling} of {len(between)} keys "
            f"between refusal and retry kept the old version"
        )
        return retry.b_cycle

    async def counts(self):
        status = await self.control.read(regs.COMMIT_STATUS)
        counter = await self.control.counter(regs.COUNT_COMMIT_REFUSALS)
        return status, counter

    async def commit_after_last_beat(self):
        """Drives a COMMIT at the pins after the next last-beat W handshake of the image
        port, so its handshake falls in the following cycle."""
        dut = self.dut
        start = cycle_now()
        while True:
            await RisingEdge(dut.clk)
            last = dut.s_img_wvalid.value == 1 and dut.s_img_wlast.value == 1
            if last and dut.s_img_wready.value == 1:
                break
            assert cycle_now() - start < BEAT_LIMIT, "no last W beat"
        access = RawCsrAccess(
            dut, self.env.csr.master, (regs.COMMIT, regs.COMMIT_WORD(PROFILE, 0b1, 0)),
            regs.COMMIT_STATUS,
        )
        access.drive()
        await access.finish()
