import pyuvm
from route_helpers import check_route_counters, family_tables, full_rate, load_table, route_region
from skmodel import regs, rulegen
from skmodel.builder import build_profile, build_tree, partition
from skmodel.fields import Descriptor, SpillEntry
from skmodel.geometry import even_bounds
from skmodel.refmodel import LATENCY
from update_helpers import check_commit_ack

from env import coverage
from env.axi_agents import SLVERR
from env.base_test import SkBaseTest
from env.clocking import wait_cycles
from env.control import Control

ACL_ONLY = 0
ROUTING = 1
IPV4_TABLE = 0
IPV6_TABLE = 1
DEFAULT_HOPS = {ACL_ONLY: 0x0A00, ROUTING: 0x0A01}
SLOTS = 4
# regions: the rule-only profile's trees in 0, the routing profile's in 1 of the
# pipelines before the last, the tables in 1 and 2 of the last pipeline and a
# spare rule tree in 3
ACL_REGION = 0
ROUTING_REGION = 1
TABLE_REGIONS = {IPV4_TABLE: 1, IPV6_TABLE: 2}
SPARE_REGION = 3
ROUTES = 120
RULES_PER_SET = 100
ACL_SETS = {ACL_ONLY: "mix-small-61", ROUTING: "mix-small-62", "spare": "acl-small-63"}
POOL = 300
CODE_MASK = 0xF
COUNT_SHIFT = 16


def rule_set(name, rules, first_id=0):
    pairs = rulegen.generate(name, id_space=rules // 3, catch_all=False)[:RULES_PER_SET]
    return [(rule.replace(rule_id=rule.rule_id + first_id), action) for rule, action in pairs]


@pyuvm.test()
class RouteConflict(SkBaseTest):
    """A profile with rule trees in every pipeline beside a profile that routes,
    which keeps its rules in the other pipelines and the spill bank. A profile
    commit that would leave a route select and a valid descriptor of the last
    pipeline current together is refused with ROUTE_CONFLICT and changes
    nothing; a profile gives up its last tree to route, and the reverse, only in
    one commit that does both."""

    async def body(self):
        self.control = control = Control(self.env)
        await self.wait_init()
        geometry = self.reference.geometry
        rules = self.parameters["RULES"]
        trees = self.parameters["TREES"]
        self.last = last = trees - 1
        spill = self.parameters["SPILL"]
        self.free_entries = list(range(spill))

        # route tables in the last pipeline
        tables = family_tables(self.seed, ROUTES, rules, IPV4_TABLE, IPV6_TABLE)
        for table, entries in tables.items():
            region = TABLE_REGIONS[table]
            bounds = await route_region(control, region, region, SLOTS)
            await load_table(control, table, entries, region, bounds)

        # bounds of the rule trees
        self.bounds = {}
        for pipeline in range(trees):
            for region in (ACL_REGION, ROUTING_REGION, SPARE_REGION):
                self.bounds[(pipeline, region)] = even_bounds(geometry, pipeline, region, SLOTS)
                if pipeline < last or region in (ACL_REGION, SPARE_REGION):
                    await control.set_bounds(pipeline, region, self.bounds[(pipeline, region)])
        pairs = {
            profile: rule_set(ACL_SETS[profile], rules, index * (rules // 3))
            for index, profile in enumerate((ACL_ONLY, ROUTING, "spare"))
        }

        # the rule-only profile over every pipeline
        image = build_profile(
            pairs[ACL_ONLY],
            geometry,
            [self.bounds[(pipeline, ACL_REGION)] for pipeline in range(trees)],
            [ACL_REGION] * trees,
            spill_limit=spill // 2,
        )
        self.acl_trees = image.trees
        for pipeline, tree in enumerate(image.trees):
            await control.write_image(tree)
            await control.arm(ACL_ONLY, pipeline, tree.descriptor)
        for rule, action in image.spill:
            await self.load_spill(ACL_ONLY, rule, action)

        # the routing profile: rule trees in the other pipelines, the rest spilled
        routing_mask = (1 << last) - 1
        leftover = pairs[ROUTING]
        if last:
            leftover = []
            for pipeline, group in enumerate(partition(pairs[ROUTING], last)):
                tree = build_tree(
                    group,
                    geometry.leaf_size,
                    geometry,
                    self.bounds[(pipeline, ROUTING_REGION)],
                    region=ROUTING_REGION,
                    pipeline=pipeline,
                )
                await control.write_image(tree)
                await control.arm(ROUTING, pipeline, tree.descriptor)
                leftover += tree.unplaced
        for rule, action in leftover[: len(self.free_entries) // 2]:
            await self.load_spill(ROUTING, rule, action)

        # a rule tree for the last pipeline that the routing profile will take later
        self.spare = await control.load_tree(
            pairs["spare"], last, SPARE_REGION, self.bounds[(last, SPARE_REGION)]
        )

        for profile, hop in DEFAULT_HOPS.items():
            await control.default_next_hop(profile, hop)
        await control.route_select(ROUTING, ipv4_table=IPV4_TABLE, ipv6_table=IPV6_TABLE)
        await control.commit_ok(ACL_ONLY, (1 << trees) - 1, spill=True)
        await control.commit_ok(ROUTING, routing_mask, spill=True)

        # keys of both profiles at the full rate through every refusal
        pool = []
        for profile in (ACL_ONLY, ROUTING):
            seed = f"{self.seed}/{profile}"
            pool += rulegen.hit_keys(pairs[profile], POOL // 2, f"{seed}/acl", profile)
            pool += rulegen.route_keys(tables[IPV4_TABLE], POOL // 2, f"{seed}/4", profile, "ipv4")
            pool += rulegen.route_keys(tables[IPV6_TABLE], POOL // 2, f"{seed}/6", profile, "ipv6")
        pool += rulegen.hit_keys(pairs["spare"], POOL // 2, f"{self.seed}/spare", ROUTING)
        await full_rate(self, lambda: self.rng.choice(pool), self.commits(), settle=LATENCY)
        await self.drain()

        await check_route_counters(control, self.env.scoreboard)
        start = self.coverage_start
        coverage.require_bins("sk.commit.route_conflict", ["refused"], start)
        coverage.require_bins("sk.route.result", coverage.ROUTE_RESULTS, start)

    async def commits(self):
        control = self.control
        last = self.last

        # a route select staged beside the current last tree
        await control.route_select(ACL_ONLY, ipv4_table=IPV4_TABLE)
        await self.refused(ACL_ONLY, 0, True, regs.COMMIT_ROUTE_CONFLICT)
        if last:
            # the mask leaves the last tree out, so its current descriptor counts
            await control.arm(ACL_ONLY, 0, self.acl_trees[0].descriptor)
            await self.refused(ACL_ONLY, 0b1, False, regs.COMMIT_ROUTE_CONFLICT)
        await control.arm(ACL_ONLY, last, self.acl_trees[last].descriptor)
        await self.refused(ACL_ONLY, 1 << last, True, regs.COMMIT_ROUTE_CONFLICT)
        await wait_cycles(self.dut, 2 * LATENCY)

        # a valid last tree armed for the routing profile, behind a busy region first
        busy = Descriptor(valid=1, region=TABLE_REGIONS[IPV4_TABLE])
        await control.arm(ROUTING, last, busy)
        await self.refused(ROUTING, 1 << last, False, regs.COMMIT_REGION_BUSY)
        await control.arm(ROUTING, last, self.spare.descriptor)
        await self.refused(ROUTING, 1 << last, True, regs.COMMIT_ROUTE_CONFLICT)
        await wait_cycles(self.dut, 2 * LATENCY)

        # the rule-only profile without a select commits as before
        await control.route_select(ACL_ONLY)
        await control.commit_ok(ACL_ONLY, 1 << last)
        await wait_cycles(self.dut, 2 * LATENCY)

        # the routing profile takes the spare tree and drops its select in one commit
        await control.route_select(ROUTING)
        await control.commit_ok(ROUTING, 1 << last)
        await wait_cycles(self.dut, 2 * LATENCY)

        # the rule-only profile gives up its last tree and routes in one commit
        await control.route_select(ACL_ONLY, ipv4_table=IPV4_TABLE, ipv6_table=IPV6_TABLE)
        await control.arm(ACL_ONLY, last, Descriptor())
        await control.commit_ok(ACL_ONLY, 1 << last)
        await wait_cycles(self.dut, 2 * LATENCY)

        # the profile that now holds a last tree cannot route again
        await control.route_select(ROUTING, ipv6_table=IPV6_TABLE)
        await self.refused(ROUTING, 0, True, regs.COMMIT_ROUTE_CONFLICT)
        await wait_cycles(self.dut, 2 * LATENCY)

    async def load_spill(self, profile, rule, action):
        entry = self.free_entries.pop()
        await self.control.load_spill(entry, profile, SpillEntry(rule, action))

    async def refused(self, profile, mask, spill, code):
        control = self.control
        status = await control.read(regs.COMMIT_STATUS)
        counter = await control.counter(regs.COUNT_COMMIT_REFUSALS)
        record = await control.commit(profile, mask, spill)
        check_commit_ack(record)
        assert record.resp == SLVERR, (
            f"commit of profile {profile} mask {mask:#x} answered {record.resp}, expected SLVERR "
            f"with code {code}"
        )
        after = await control.read(regs.COMMIT_STATUS)
        assert after & CODE_MASK == code, (
            f"commit of profile {profile} mask {mask:#x} refused with code {after & CODE_MASK}, "
            f"expected {code}"
        )
        assert after >> COUNT_SHIFT == (status >> COUNT_SHIFT) + 1, "refusal not counted"
        assert await control.counter(regs.COUNT_COMMIT_REFUSALS) == counter + 1, (
            "refused-commit counter did not move"
        )
        assert await control.read(regs.INT_STATUS) & regs.INT_COMMIT_REFUSED, (
            "INT_STATUS.COMMIT_REFUSED not set"
        )
        await control.write(regs.INT_STATUS, regs.INT_COMMIT_REFUSED)
