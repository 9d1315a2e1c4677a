from dataclasses import replace

import cocotb
import pyuvm
from skmodel import regs, rulegen
from skmodel.builder import image_address
from skmodel.fields import NEXT_HOP_MAX, TARGET_BEATS, Descriptor, row_bytes
from skmodel.refmodel import LATENCY
from route_update_helpers import (
    CODE_MASK,
    SELECT_FIELDS,
    commit_route,
    expect_refused,
    expect_taken,
    select_word,
)
from update_helpers import (
    Pool,
    check_commit_ack,
    check_every_latency,
    keys_in_flight,
    region_state,
    wait_until,
)

from env import coverage
from env.axi_agents import OKAY, SLVERR
from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control

SLOTS = 6
ROUTES = 150
OUT_OF_RANGE_REGION = 100
# image address handshakes from before to after the route commit's own handshake
RACE_DELAYS = range(-4, 10)
# regions of the last pipeline
TABLE0_FIRST = 0
TABLE0_SECOND = 1
PROFILE2_TREE = 2
TABLE1 = 3
PROFILE1_TREE = 4
# profile 3 takes no commit, so its staged registers can be written freely
SPARE_PROFILE = 3
TABLE_FAMILIES = ((TABLE0_FIRST, "ipv4"), (TABLE0_SECOND, "ipv4"), (TABLE1, "ipv6"))
# tables 9 and 10 with both enables clear, and ones in bits that hold no field
UNUSED_TABLES = 0xFFFF_7070 | 0x0A09
# bits that the route form of COMMIT and DESC_WRITE ignores
IGNORED = 0x0001_0F3F


@pyuvm.test()
class RouteCommitRefusals(SkBaseTest):
    """Every route commit refusal code and the refused profile commit
    ROUTE_CONFLICT, each with no change, the route form of DESC_WRITE and the
    ROUTE_SELECT and DEFAULT_NEXT_HOP write refusals."""

    async def body(self):
        self.control = control = Control(self.env)
        await self.wait_init()
        self.profiles = self.parameters["PROFILES"]
        self.regions = self.parameters["REGIONS"]
        trees = self.parameters["TREES"]
        rules = self.parameters["RULES"]
        self.last = last = trees - 1
        assert trees == 2, "the cases below are laid out for two tree pipelines"
        self.tables = regs.CONFIG1_ROUTE_TABLES(await control.read(regs.CONFIG1))
        assert 3 <= self.tables < 15, f"ROUTE_TABLES {self.tables} leaves no case for a table"
        self.enabled = 0

        bounds = {}
        for pipeline, regions in ((0, (0, 1)), (last, range(5))):
            for region in regions:
                bounds[(pipeline, region)] = control.region_bounds(pipeline, region, SLOTS)
                await control.set_bounds(pipeline, region, bounds[(pipeline, region)])

        # rule trees: profile 0 in pipeline 0, profiles 1 and 2 in the last pipeline
        quarter = rules // 4
        trees_of = {}
        pool = []
        for profile, pipeline, region, name in (
            (0, 0, 0, "fw-small-191"),
            (1, last, PROFILE1_TREE, "acl-small-192"),
            (2, last, PROFILE2_TREE, "ipc-small-193"),
        ):
            pairs = rulegen.generate(name, id_space=quarter, catch_all=False)
            pairs = [
                (rule.replace(rule_id=rule.rule_id + profile * quarter), action)
                for rule, action in pairs
            ]
            trees_of[profile] = await control.load_tree(
                pairs, pipeline, region, bounds[(pipeline, region)]
            )
            pool += rulegen.hit_keys(pairs, 150, f"{self.seed}/acl/{profile}", profile)

        # table 0 in two versions, table 1 for IPv6
        first_id = 3 * quarter
        self.route_sets = {}
        self.route_images = {}
        for region, family, seed in (
            (TABLE0_FIRST, "ipv4", "t0a"), (TABLE0_SECOND, "ipv4", "t0b"), (TABLE1, "ipv6", "t1"),
        ):
            entries = rulegen.route_set(
                f"{self.seed}/{seed}", family, ROUTES, default_route=family == "ipv6",
                host_routes=True, id_space=rules, first_id=first_id,
            )
            first_id += ROUTES
            self.route_sets[region] = entries
            self.route_images[region] = await control.load_route_table(
                entries, region, bounds[(last, region)]
            )
        await control.arm_route(0, self.route_images[TABLE0_FIRST].descriptor)
        await self.taken(lambda: commit_route(control, 0))
        await control.arm_route(1, self.route_images[TABLE1].descriptor)
        await self.taken(lambda: commit_route(control, 1))

        await control.arm(0, 0, trees_of[0].descriptor)
        await control.route_select(0, 0, 1)
        await control.default_next_hop(0, 0x40)
        await self.taken(lambda: control.commit(0, 0b01))
        await control.arm(1, last, trees_of[1].descriptor)
        await control.default_next_hop(1, 0x41)
        await self.taken(lambda: control.commit(1, 0b10))
        await control.arm(2, last, trees_of[2].descriptor)
        await self.taken(lambda: control.commit(2, 0b10))

        for profile in (0, 1, 2):
            for region, family in TABLE_FAMILIES:
                pool += rulegen.route_keys(
                    self.route_sets[region], 80, f"{self.seed}/{profile}/{region}", profile, family
                )
            pool += rulegen.random_keys(60, f"{self.seed}/random/{profile}", profile)
        traffic = self.start_traffic(Pool(self.rng, pool).draw)
        await wait_cycles(self.dut, 100)

        await self.table_range()
        await self.not_armed()
        await self.region_busy()
        await self.rows_pending()
        await self.rows_pending_race()
        self.enabled = regs.INT_COMMIT_REFUSED
        await control.write(regs.INT_ENABLE, self.enabled)
        await self.route_conflict(trees_of)
        await self.table_range()
        await self.register_refusals()

        await wait_cycles(self.dut, 2 * LATENCY)
        await traffic.stop()
        await self.drain()
        check_every_latency(self.env.scoreboard)
        coverage.require_bins("sk.route.commit", coverage.ROUTE_COMMITS, self.coverage_start)
        coverage.require_bins("sk.commit.route_conflict", ["refused"], self.coverage_start)

    async def taken(self, write):
        return await expect_taken(self.control, write)

    async def refused(self, write, code):
        return await expect_refused(self, write, code, self.enabled)

    async def arm_route_raw(self, table, descriptor, ignored=0, expect=OKAY):
        control = self.control
        low, high = descriptor.data_words()
        await control.write(regs.DESC_DATA0, low)
        await control.write(regs.DESC_DATA1, high)
        await control.write(regs.DESC_WRITE, regs.DESC_WRITE_ROUTE_WORD(table) | ignored, expect)

    async def table_range(self):
        control = self.control
        await self.refused(lambda: commit_route(control, self.tables), regs.COMMIT_BAD_TABLE)
        await self.refused(lambda: commit_route(control, 15, IGNORED), regs.COMMIT_BAD_TABLE)

        # a refused route descriptor write arms no table, whatever bits of its number are kept
        descriptor = self.route_images[TABLE0_SECOND].descriptor
        for table in (self.tables, 8, 12):
            await self.arm_route_raw(table, descriptor, expect=SLVERR)
        for table in range(self.tables):
            await self.refused(lambda: commit_route(control, table), regs.COMMIT_NOT_ARMED)

    async def not_armed(self):
        control = self.control

        # a profile-form descriptor write arms the profile's tree, never a table
        await control.arm(SPARE_PROFILE, self.last, self.route_images[TABLE1].descriptor)
        await self.refused(lambda: commit_route(control, 3), regs.COMMIT_NOT_ARMED)
        await self.refused(lambda: commit_route(control, 0, IGNORED), regs.COMMIT_NOT_ARMED)

        # a commit clears the armed state of its own table only
        await control.arm_route(0, self.route_images[TABLE0_FIRST].descriptor)
        await self.taken(lambda: commit_route(control, 0))
        await self.refused(lambda: commit_route(control, 0), regs.COMMIT_NOT_ARMED)
        await control.arm_route(2, Descriptor())
        await self.refused(lambda: commit_route(control, 0), regs.COMMIT_NOT_ARMED)
        await self.taken(lambda: commit_route(control, 2))

    async def region_busy(self):
        control = self.control
        first = self.route_images[TABLE0_FIRST].descriptor

        # the profile bits of a route-form write are ignored, so this arms table 2
        await self.arm_route_raw(2, self.route_images[TABLE1].descriptor, IGNORED)
        await self.refused(lambda: commit_route(control, 2), regs.COMMIT_REGION_BUSY)
        await control.arm_route(2, replace(first, region=PROFILE2_TREE))
        await self.refused(lambda: commit_route(control, 2), regs.COMMIT_REGION_BUSY)
        await control.arm_route(2, replace(first, region=OUT_OF_RANGE_REGION))
        assert OUT_OF_RANGE_REGION >= self.regions
        await self.refused(lambda: commit_route(control, 2), regs.COMMIT_REGION_BUSY)
        await control.arm_route(2, first)
        await self.refused(lambda: commit_route(control, 2), regs.COMMIT_REGION_BUSY)
        state, _ = await region_state(control, self.last, TABLE0_FIRST)
        assert state == regs.REGION_ACTIVE, f"region of table 0 in state {state}"

        # the region that table 0 has just retired is DRAINING for table 2
        await control.arm_route(0, self.route_images[TABLE0_SECOND].descriptor)
        records = []

        async def pair():
            records.extend(
                await control.burst_writes(
                    [
                        (regs.COMMIT, regs.COMMIT_ROUTE_WORD(0)),
                        (regs.COMMIT, regs.COMMIT_ROUTE_WORD(2)),
                    ]
                )
            )
            assert records[0].resp == OKAY, "route commit of table 0 refused"
            check_commit_ack(records[0])
            return records[1]

        await self.refused(pair, regs.COMMIT_REGION_BUSY)
        point = records[0].b_cycle
        assert keys_in_flight(self.env.scoreboard, point), "no key in flight at the retirement"
        assert records[1].b_cycle - point < LATENCY // 2, (
            f"second commit answered {records[1].b_cycle - point} cycles after the retirement"
        )

        # table 2 stays armed and takes the region once it has drained
        await wait_cycles(self.dut, LATENCY + 8)
        state, _ = await region_state(control, self.last, TABLE0_FIRST)
        assert state == regs.REGION_FREE, f"region retired by table 0 in state {state}"
        await self.taken(lambda: commit_route(control, 2))
        state, _ = await region_state(control, self.last, TABLE0_FIRST)
        assert state == regs.REGION_ACTIVE, f"region of table 2 in state {state}"

        # the same region named again by its own table keeps it
        await control.arm_route(2, first)
        await self.taken(lambda: commit_route(control, 2))
        await control.arm_route(2, Descriptor())
        await self.taken(lambda: commit_route(control, 2))

    async def rows_pending(self):
        control = self.control
        await wait_cycles(self.dut, LATENCY + 8)
        image = self.route_images[TABLE0_FIRST]
        await control.arm_route(0, image.descriptor)
        writes = image.writes()
        longest = max(writes, key=lambda write: len(write[1]))
        count = len(self.env.image.bursts)
        writer = cocotb.start_soon(self.env.image.write(*longest))
        await wait_until(
            self.dut, lambda: len(self.env.image.bursts) > count, 200, "rewrite burst never taken"
        )
        pending = await self.refused(lambda: commit_route(control, 0), regs.COMMIT_ROWS_PENDING)
        unarmed = await self.refused(lambda: commit_route(control, 3), regs.COMMIT_NOT_ARMED)
        assert await writer == OKAY, "rewrite burst refused"
        burst = self.env.image.bursts[count]
        for record in (pending, unarmed):
            assert burst.aw_cycle < record.aw_cycle and record.b_cycle < burst.w_cycles[-1], (
                f"commit (cycles {record.aw_cycle} to {record.b_cycle}) did not fall inside the "
                f"rewrite burst (address {burst.aw_cycle}, last beat {burst.w_cycles[-1]})"
            )
        state, pending_rows = await region_state(control, self.last, TABLE0_FIRST)
        assert (state, pending_rows) == (regs.REGION_FREE, 0), (
            f"region after the refused commit in state {state} with {pending_rows} rows"
        )

        # the refusal left table 0 armed
        await self.taken(lambda: commit_route(control, 0, IGNORED))

    async def rows_pending_race(self):
        """A one-row burst to the region that a route commit names, started some
        cycles before or after the commit write."""
        control = self.control
        active = TABLE0_FIRST
        offsets = set()
        for delay in RACE_DELAYS:
            shadow = TABLE0_SECOND if active == TABLE0_FIRST else TABLE0_FIRST
            image = self.route_images[shadow]
            await control.arm_route(0, image.descriptor)
            await wait_cycles(self.dut, LATENCY + 8)
            target, row, data = image.rows()[self.rng.randrange(len(image.rows()))]
            address = image_address(target, self.last, shadow, row)
            data = row_bytes(data, TARGET_BEATS[target])
            if delay < 0:
                writer = cocotb.start_soon(self.env.image.write(address, data))
                await wait_cycles(self.dut, -delay)
                committer = cocotb.start_soon(commit_route(control, 0))
            else:
                committer = cocotb.start_soon(commit_route(control, 0))
                await wait_cycles(self.dut, delay)
                writer = cocotb.start_soon(self.env.image.write(address, data))
            record = await committer
            resp = await writer
            burst = self.env.image.bursts[-1]
            assert burst.address == address
            code = await control.read(regs.COMMIT_STATUS) & CODE_MASK
            self.reference.commit_code(record, code)
            offset = burst.aw_cycle - max(record.aw_cycle, record.w_cycle)
            point = record.b_cycle - max(record.aw_cycle, record.w_cycle)
            offsets.add(offset)
            self.logger.info(
                f"delay {delay}: image address taken at {offset:+d} from the route commit, "
                f"commit point {point:+d}, code {code}, image {resp}"
            )
            if 0 <= offset < point:
                assert (record.resp, code, resp) == (SLVERR, regs.COMMIT_ROWS_PENDING, OKAY), (
                    f"image address taken {offset} cycles after the route commit: commit "
                    f"answered {record.resp} with code {code}, image {resp}"
                )
            elif offset >= point:
                assert (record.resp, code, resp) == (OKAY, regs.COMMIT_OK, SLVERR), (
                    f"image address taken at the commit point {offset - point:+d}: commit "
                    f"answered {record.resp} with code {code}, image {resp}"
                )
            else:
                assert resp == OKAY and code in (regs.COMMIT_OK, regs.COMMIT_ROWS_PENDING)
            if record.resp == OKAY:
                active = shadow
            await control.write(regs.INT_STATUS, regs.INT_COMMIT_REFUSED | regs.INT_IMAGE_ERROR)
        self.logger.info(f"image address offsets from the route commit: {sorted(offsets)}")
        assert 0 in offsets, "no image address taken in the cycle of the route commit"

        # a refusal leaves the table armed for the checks that follow
        if record.resp != OKAY:
            await self.taken(lambda: commit_route(control, 0))

    async def route_conflict(self, trees_of):
        control = self.control
        last = self.last
        tree1 = trees_of[1].descriptor

        # profile 1 holds a rule tree in the last pipeline
        await control.route_select(1, 0, None)
        await control.default_next_hop(1, 0x51)
        await self.refused(lambda: control.commit(1, 0, True), regs.COMMIT_ROUTE_CONFLICT)
        await control.arm(1, last, tree1)
        await self.refused(lambda: control.commit(1, 0b10), regs.COMMIT_ROUTE_CONFLICT)

        # earlier reasons come first
        await self.refused(lambda: control.commit(1, 0b11), regs.COMMIT_NOT_ARMED)
        await control.arm(1, last, replace(tree1, region=TABLE1))
        await self.refused(lambda: control.commit(1, 0b10), regs.COMMIT_REGION_BUSY)
        await self.refused(lambda: control.commit(1, 0b100), regs.COMMIT_BAD_MASK)

        # an invalid descriptor for the last pipeline lets the profile route
        await control.arm(1, last, Descriptor())
        await self.taken(lambda: control.commit(1, 0b10))
        await wait_cycles(self.dut, LATENCY + 8)
        state, _ = await region_state(control, last, PROFILE1_TREE)
        assert state == regs.REGION_FREE, f"retired tree region in state {state}"

        # profile 0 routes, so a rule tree in the last pipeline conflicts with its staged select
        await control.arm(0, last, tree1)
        await self.refused(lambda: control.commit(0, 0b10), regs.COMMIT_ROUTE_CONFLICT)
        await control.route_select(0, None, None)
        await control.default_next_hop(0, 0x52)
        await self.taken(lambda: control.commit(0, 0b10))

        # and now its current tree conflicts with a staged select
        await control.route_select(0, None, 1)
        await self.refused(lambda: control.commit(0, 0, True), regs.COMMIT_ROUTE_CONFLICT)
        await control.arm(0, last, Descriptor())
        await control.route_select(0, 0, 1)
        await self.taken(lambda: control.commit(0, 0b10))

    async def register_refusals(self):
        control = self.control
        profile = SPARE_PROFILE
        address = regs.ROUTE_SELECT(profile)

        # staged route select: fields kept, other bits zero, tables past the range kept unused
        for word in (select_word(1, 0), select_word(self.tables - 1, None), UNUSED_TABLES):
            await control.write(address, word)
            value = await control.read(address)
            assert (
                value == word & SELECT_FIELDS
            ), f"ROUTE_SELECT[{profile}] {value:#x} after {word:#x}"
        held = word & SELECT_FIELDS
        for bad in (
            select_word(self.tables, None),
            select_word(None, 15),
            select_word(0, self.tables),
        ):
            await control.write(address, bad, SLVERR)
            value = await control.read(address)
            assert value == held, f"ROUTE_SELECT[{profile}] {value:#x} after a refused {bad:#x}"

        for outside in (self.profiles, 63):
            await control.write(regs.ROUTE_SELECT(outside), select_word(0, 1), SLVERR)
            await control.write(regs.DEFAULT_NEXT_HOP(outside), 0x1234, SLVERR)
            for read_address in (regs.ROUTE_SELECT(outside), regs.DEFAULT_NEXT_HOP(outside)):
                value, resp = await control.csr.read(read_address)
                assert (resp, value) == (SLVERR, 0), (
                    f"read of {read_address:#06x} answered {resp} with {value:#x}"
                )

        for hop in (0xFFFF, 0x1234):
            await control.write(regs.DEFAULT_NEXT_HOP(profile), hop)
            value = await control.read(regs.DEFAULT_NEXT_HOP(profile))
            assert (
                value & NEXT_HOP_MAX == hop
            ), f"DEFAULT_NEXT_HOP[{profile}] {value:#x} after {hop:#x}"
        fail = await control.read(regs.FAIL_NEXT_HOP)
        assert fail & NEXT_HOP_MAX == 0, f"FAIL_NEXT_HOP {fail:#x} without a write"

        # the word past the route registers is the write-only METER_CMD
        assert regs.DEFAULT_NEXT_HOP(64) == regs.METER_CMD
        value, resp = await control.csr.read(regs.DEFAULT_NEXT_HOP(64))
        assert resp == SLVERR, f"read of METER_CMD past DEFAULT_NEXT_HOP answered {resp}"
