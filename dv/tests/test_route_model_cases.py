import cocotb
import pyuvm
from route_helpers import full_rate, hit_keys
from route_update_helpers import (
    CODE_MASK,
    RouteLog,
    Schedule,
    commit_route,
    entry_winner,
    expect_refused,
    expect_taken,
    select_word,
)
from skmodel import regs, rulegen
from skmodel.builder import image_address
from skmodel.fields import TARGET_BEATS, Descriptor, Result, row_bytes
from skmodel.geometry import even_bounds
from update_helpers import (
    check_after_commit,
    check_commit_ack,
    check_every_latency,
    keys_in_flight,
    region_state,
)

from env.axi_agents import OKAY, SLVERR
from env.base_test import SkBaseTest
from env.clocking import cycle_now, wait_cycles
from env.control import Control

TABLE = 0
SPARE_TABLE = 1
# profiles: a rule tree that gives way to the table, a rule tree whose region
# the table takes over, a profile that routes and then takes a tree, and one
# that only changes its route select
TREE_PROFILE = 0
HANDOVER_PROFILE = 1
ROUTING_PROFILE = 2
SELECT_PROFILE = 3
# regions of the last pipeline, each an eighth of its memories
SLOTS = 8
TREE_REGION = 0
HANDOVER_REGION = 1
FIRST_REGION = 2
SECOND_REGION = 3
SPARE_REGION = 4
ROUTES = 16
RULES_PER_TREE = 24
RULE_SETS = {
    TREE_PROFILE: "fw-small-901",
    HANDOVER_PROFILE: "acl-small-902",
    "spare": "ipc-small-903",
}
DEFAULT_HOPS = {
    TREE_PROFILE: 0x0A00,
    HANDOVER_PROFILE: 0x0A01,
    ROUTING_PROFILE: 0x0A02,
    SELECT_PROFILE: 0x0A03,
}
POOL = 60
# a retired region is FREE by this many cycles after the commit point
FREE_BY = 35
# cycles between the deadline and the start of the read that checks it
READ_SLACK = 4
WINDOW = 8
# keys of one profile looked at on either side of a commit point
SIDE = 24
SETTLE = 32
SELECT_ATTEMPTS = 8
COMMIT_LIMIT = 12
FREE_POLLS = 20


@pyuvm.test()
class RouteModelCases(SkBaseTest):
    """The route commit cases of the protocol models, each driven at the ports
    in a short phase with keys at full rate around its commit points."""

    async def body(self):
        self.control = control = Control(self.env)
        self.log = RouteLog(self.env.scoreboard)
        await self.wait_init()
        assert self.parameters["TREES"] == 2, "the regions below are laid out for two pipelines"
        assert self.parameters["REGIONS"] > SPARE_REGION, "too few regions for the cases"
        self.last = last = self.parameters["TREES"] - 1
        geometry = self.reference.geometry
        rules = self.parameters["RULES"]
        quarter = rules // 4

        self.trees = {profile: Schedule(0, None) for profile in DEFAULT_HOPS}
        self.selects = {profile: Schedule(0, None) for profile in DEFAULT_HOPS}
        self.defaults = {profile: Schedule(0, 0) for profile in DEFAULT_HOPS}
        self.table = Schedule(0, None)
        self.staged_select = {profile: None for profile in DEFAULT_HOPS}
        self.staged_hop = {profile: 0 for profile in DEFAULT_HOPS}
        self.armed_trees = {}
        self.armed_table = None
        self.points = {}
        self.spans = {}
        self.held_from = 0

        # bounds, the handover region split between a rule tree and a table
        bounds = {}
        for region in range(SPARE_REGION + 1):
            bounds[region] = even_bounds(geometry, last, region, SLOTS)
            await control.set_bounds(last, region, bounds[region])
        halves = [
            even_bounds(geometry, last, 2 * HANDOVER_REGION + half, 2 * SLOTS) for half in (0, 1)
        ]

        # route tables
        self.routes = {}
        for index, name in enumerate(("first", "second", "handover")):
            self.routes[name] = rulegen.route_set(
                f"{self.seed}/{name}", "ipv4", ROUTES, default_route=False, host_routes=True,
                id_space=rules, first_id=3 * quarter + index * ROUTES,
            )
        self.images = {
            "first": await control.load_route_table(
                self.routes["first"], FIRST_REGION, bounds[FIRST_REGION]
            ),
            "second": await control.load_route_table(
                self.routes["second"], SECOND_REGION, bounds[SECOND_REGION]
            ),
            "handover": await control.load_route_table(
                self.routes["handover"], HANDOVER_REGION, halves[1]
            ),
        }

        # rule trees, the handover tree written last so that the reference names it
        self.tree_images = {}
        for index, (owner, region, part) in enumerate(
            (
                (TREE_PROFILE, TREE_REGION, bounds[TREE_REGION]),
                (HANDOVER_PROFILE, HANDOVER_REGION, halves[0]),
                ("spare", SPARE_REGION, bounds[SPARE_REGION]),
            )
        ):
            pairs = rulegen.generate(RULE_SETS[owner], id_space=quarter, catch_all=False)
            pairs = [
                (rule.replace(rule_id=rule.rule_id + index * quarter), action)
                for rule, action in pairs[:RULES_PER_TREE]
            ]
            self.tree_images[owner] = await control.load_tree(pairs, last, region, part)

        # first versions
        await self.arm_table("first")
        await self.commit_table()
        for profile in (TREE_PROFILE, HANDOVER_PROFILE):
            await self.arm(profile, self.tree_images[profile])
            await self.next_hop(profile, DEFAULT_HOPS[profile])
            await self.commit(profile, 1 << last)
        await self.select(ROUTING_PROFILE, TABLE)
        await self.next_hop(ROUTING_PROFILE, DEFAULT_HOPS[ROUTING_PROFILE])
        await self.commit(ROUTING_PROFILE, 0, spill=True)
        await self.next_hop(SELECT_PROFILE, DEFAULT_HOPS[SELECT_PROFILE])

        # one phase a case, keys at full rate only while it runs
        keys = self.acl_keys(TREE_PROFILE) + self.acl_keys(HANDOVER_PROFILE)
        keys += self.route_keys(ROUTING_PROFILE, "first")
        await self.phase("foreign", self.foreign_region(), keys)

        keys = self.acl_keys(TREE_PROFILE) + self.route_keys(TREE_PROFILE, "first")
        keys += self.route_keys(ROUTING_PROFILE, "first") + self.acl_keys(ROUTING_PROFILE, "spare")
        await self.phase("conflict", self.route_conflict(), keys)

        keys = self.route_keys(SELECT_PROFILE, "first")
        await self.phase("select", self.select_point(), keys)

        keys = self.acl_keys(HANDOVER_PROFILE) + self.route_keys(HANDOVER_PROFILE, "first")
        keys += self.route_keys(HANDOVER_PROFILE, "handover")
        await self.phase("handover", self.handover(), keys)

        keys = []
        for profile in (TREE_PROFILE, HANDOVER_PROFILE, SELECT_PROFILE):
            keys += self.route_keys(profile, "handover")
        await self.phase("retire", self.keep_and_retire(), keys)

        keys = self.route_keys(TREE_PROFILE, "first") + self.route_keys(HANDOVER_PROFILE, "second")
        await self.phase("held", self.held_release(), keys)
        await self.phase("pair", self.commit_pair(), keys)

        await self.drain()
        check_every_latency(self.env.scoreboard)
        self.check_results()
        self.check_foreign()
        self.check_conflict()
        self.check_select()
        self.check_handover()
        self.check_retire()

    # stimulus

    def acl_keys(self, profile, owner=None):
        rules = self.tree_images[profile if owner is None else owner].rules
        return rulegen.hit_keys(rules, POOL, f"{self.seed}/acl/{profile}/{owner}", profile)

    def route_keys(self, profile, name):
        return hit_keys(self.routes[name], POOL, f"{self.seed}/{name}/{profile}", profile, "ipv4")

    async def phase(self, name, during, keys):
        start = cycle_now()
        await full_rate(self, lambda: self.rng.choice(keys), during, settle=SETTLE)
        self.spans[name] = (start, cycle_now())
        self.logger.info(f"phase {name}: cycles {start} to {cycle_now()}")

    # staged values and commits, mirrored in schedules that the final check reads

    async def select(self, profile, table):
        await self.control.route_select(profile, table, None)
        self.staged_select[profile] = table

    async def next_hop(self, profile, hop):
        await self.control.default_next_hop(profile, hop)
        self.staged_hop[profile] = hop

    async def arm(self, profile, image):
        descriptor = Descriptor() if image is None else image.descriptor
        await self.control.arm(profile, self.last, descriptor)
        self.armed_trees[profile] = None if image is None else image.rules

    async def arm_table(self, name):
        image = None if name is None else self.images[name]
        await self.control.arm_route(TABLE, Descriptor() if image is None else image.descriptor)
        self.armed_table = None if name is None else self.routes[name]

    def profile_taken(self, profile, mask, point):
        self.selects[profile].add(point, self.staged_select[profile])
        self.defaults[profile].add(point, self.staged_hop[profile])
        if mask >> self.last & 1:
            self.trees[profile].add(point, self.armed_trees.pop(profile))

    async def commit(self, profile, mask, spill=False):
        record = await expect_taken(self.control, lambda: self.control.commit(profile, mask, spill))
        self.profile_taken(profile, mask, record.b_cycle)
        return record.b_cycle

    async def commit_table(self):
        record = await expect_taken(self.control, lambda: commit_route(self.control, TABLE))
        self.table.add(record.b_cycle, self.armed_table)
        return record.b_cycle

    async def refused(self, write, code):
        record = await expect_refused(self, write, code, 0)
        return record.b_cycle

    async def state(self, region):
        state, _ = await region_state(self.control, self.last, region)
        return state

    async def expect_state(self, region, wanted, text):
        state = await self.state(region)
        assert state in wanted, f"{text}: region {region} in state {state}, expected {wanted}"

    async def free_by(self, region, deadline):
        """Reads the region's state from the deadline cycle on; it must be FREE."""
        await self.control.write(
            regs.REGION_SELECT, regs.REGION_SELECT_WORD(region, self.last, 0)
        )
        await wait_cycles(self.dut, max(0, deadline - cycle_now()))
        start = cycle_now()
        value = await self.control.read(regs.REGION_STATE)
        self.logger.info(f"region {region} read {value & 3} from T{start - deadline + FREE_BY:+d}")
        assert start - deadline <= READ_SLACK, (
            f"state of region {region} read {start - deadline} cycles after its deadline"
        )
        assert value & 3 == regs.REGION_FREE, (
            f"region {region} in state {value & 3} {FREE_BY} cycles after its retirement"
        )

    async def wait_free(self, region):
        for _ in range(FREE_POLLS):
            if await self.state(region) == regs.REGION_FREE:
                return
        raise AssertionError(f"region {region} never read FREE")

    async def commits_until_taken(self, deadline, held=None):
        """Route commits of the table while its region drains. Once the next
        commit would come after the deadline, the last one is delayed so that it
        is evaluated in the deadline cycle. Returns (evaluation cycle, code) of
        each, up to the first that is not REGION_BUSY."""
        outcomes = []
        lag = period = 0
        while True:
            start = cycle_now()
            if outcomes and start + period + lag > deadline:
                await wait_cycles(self.dut, max(0, deadline - lag - start))
                start = cycle_now()
            record = await commit_route(self.control, TABLE)
            check_commit_ack(record)
            code = await self.control.read(regs.COMMIT_STATUS) & CODE_MASK
            evaluated = record.b_cycle - 1
            outcomes.append((evaluated, code))

            # the reference learns of a held write only at its address
            # handshake, so it cannot judge a commit answered before it
            waiting = held is not None and not any(
                burst.address == held and burst.aw_cycle < record.b_cycle
                for burst in self.env.image.bursts[self.held_from:]
            )
            if not (waiting and code == regs.COMMIT_ROWS_PENDING):
                self.reference.commit_code(record, code)

            if code == regs.COMMIT_OK:
                self.table.add(record.b_cycle, self.armed_table)
            if code != regs.COMMIT_REGION_BUSY:
                break
            lag = max(lag, evaluated - start)
            period = max(period, cycle_now() - start)
            assert len(outcomes) < COMMIT_LIMIT, f"route commits still refused: {outcomes}"
        await self.control.write(regs.INT_STATUS, regs.INT_COMMIT_REFUSED)
        return outcomes

    # cases

    async def foreign_region(self):
        """A route descriptor naming the current region of a profile's tree,
        with the ignored profile field of the route form naming that profile."""
        control = self.control
        points = []
        for profile in (TREE_PROFILE, HANDOVER_PROFILE):
            descriptor = self.tree_images[profile].descriptor
            await control.arm_route(TABLE, descriptor)
            points.append(
                await self.refused(
                    lambda: commit_route(control, TABLE, profile), regs.COMMIT_REGION_BUSY
                )
            )
            for region in (descriptor.region, FIRST_REGION):
                await self.expect_state(region, {regs.REGION_ACTIVE}, "after a foreign commit")
        self.points["foreign"] = points

    async def route_conflict(self):
        control = self.control
        last = self.last
        spare = self.tree_images["spare"]
        points = {}

        # a select staged beside the current last tree
        await self.select(TREE_PROFILE, TABLE)
        await self.refused(
            lambda: control.commit(TREE_PROFILE, 0, True), regs.COMMIT_ROUTE_CONFLICT
        )
        await control.arm(TREE_PROFILE, 0, Descriptor())
        await self.refused(lambda: control.commit(TREE_PROFILE, 0b01), regs.COMMIT_ROUTE_CONFLICT)
        await self.refused(lambda: control.commit(TREE_PROFILE, 1 << last), regs.COMMIT_NOT_ARMED)
        staged = await control.read(regs.ROUTE_SELECT(TREE_PROFILE))
        assert staged == select_word(TABLE), f"ROUTE_SELECT {staged:#x} after refused commits"

        # a valid last tree armed by a profile that routes
        await control.arm(ROUTING_PROFILE, last, spare.descriptor)
        points["routing"] = await self.refused(
            lambda: control.commit(ROUTING_PROFILE, 1 << last), regs.COMMIT_ROUTE_CONFLICT
        )
        staged = await control.read(regs.ROUTE_SELECT(ROUTING_PROFILE))
        assert staged == select_word(TABLE), f"ROUTE_SELECT {staged:#x} after a refused commit"
        await self.refused(lambda: control.commit(ROUTING_PROFILE, 0b11), regs.COMMIT_NOT_ARMED)
        await self.expect_state(SPARE_REGION, {regs.REGION_FREE}, "after a refused commit")

        # the last tree named by the commit, current with a clear select or
        # armed over an empty one
        await control.arm(TREE_PROFILE, last, self.tree_images[TREE_PROFILE].descriptor)
        points["tree"] = await self.refused(
            lambda: control.commit(TREE_PROFILE, 1 << last), regs.COMMIT_ROUTE_CONFLICT
        )
        await self.select(SELECT_PROFILE, TABLE)
        await control.arm(SELECT_PROFILE, last, spare.descriptor)
        await self.refused(
            lambda: control.commit(SELECT_PROFILE, 1 << last), regs.COMMIT_ROUTE_CONFLICT
        )
        for profile in (TREE_PROFILE, SELECT_PROFILE):
            staged = await control.read(regs.ROUTE_SELECT(profile))
            assert staged == select_word(TABLE), f"ROUTE_SELECT[{profile}] {staged:#x} refused"
        await self.expect_state(TREE_REGION, {regs.REGION_ACTIVE}, "after refused commits")
        await self.expect_state(SPARE_REGION, {regs.REGION_FREE}, "after refused commits")

        # the profile leaves its tree for the table
        await self.arm(TREE_PROFILE, None)
        await self.next_hop(TREE_PROFILE, DEFAULT_HOPS[TREE_PROFILE] | 0x10)
        points["leave_tree"] = await self.commit(TREE_PROFILE, 1 << last)
        await self.expect_state(
            TREE_REGION, {regs.REGION_DRAINING, regs.REGION_FREE}, "after the tree was left"
        )

        # and the routing profile leaves the table for a tree
        await self.select(ROUTING_PROFILE, None)
        await self.next_hop(ROUTING_PROFILE, DEFAULT_HOPS[ROUTING_PROFILE] | 0x10)
        await self.arm(ROUTING_PROFILE, spare)
        points["leave_table"] = await self.commit(ROUTING_PROFILE, 1 << last)
        await self.expect_state(SPARE_REGION, {regs.REGION_ACTIVE}, "after the table was left")
        self.points["conflict"] = points

    async def select_point(self):
        """A route select made current by a commit with the spill flag alone,
        retried until keys of the profile were accepted in T - 1 and in T."""
        control = self.control
        points = []
        for attempt in range(SELECT_ATTEMPTS):
            table = TABLE if attempt % 2 == 0 else None
            await self.select(SELECT_PROFILE, table)
            await wait_cycles(self.dut, self.rng.randrange(WINDOW))
            point = await self.commit(SELECT_PROFILE, 0, spill=True)
            points.append(point)
            accepted = {
                accept.cycle
                for accept in self.env.scoreboard.accepted
                if accept.key.profile == SELECT_PROFILE and accept.cycle >= point - 1
            }
            if table is not None and {point - 1, point} <= accepted:
                break
        else:
            raise AssertionError(f"no commit point of {points} met keys in T - 1 and T")
        self.logger.info(f"route select commit points {points}")
        self.points["select"] = points[-2:]

        # a second select whose commit is refused
        await self.select(SELECT_PROFILE, SPARE_TABLE)
        refused = await self.refused(
            lambda: control.commit(SELECT_PROFILE, 0b01), regs.COMMIT_NOT_ARMED
        )
        staged = await control.read(regs.ROUTE_SELECT(SELECT_PROFILE))
        assert staged == select_word(SPARE_TABLE), f"ROUTE_SELECT {staged:#x} after the refusal"
        await wait_cycles(self.dut, 2 * WINDOW)
        self.points["select_refused"] = refused

    async def handover(self):
        """A profile leaves its last tree to route, and the table takes the
        region that the tree left as soon as it drains."""
        control = self.control
        await self.select(HANDOVER_PROFILE, TABLE)
        await self.next_hop(HANDOVER_PROFILE, DEFAULT_HOPS[HANDOVER_PROFILE] | 0x10)
        await self.arm(HANDOVER_PROFILE, None)
        await self.arm_table("handover")
        await wait_cycles(self.dut, 2 * WINDOW)

        record = await control.commit(HANDOVER_PROFILE, 1 << self.last)
        check_commit_ack(record)
        assert record.resp == OKAY, f"commit leaving the tree answered {record.resp}"
        point = record.b_cycle
        self.profile_taken(HANDOVER_PROFILE, 1 << self.last, point)
        assert keys_in_flight(self.env.scoreboard, point), "no key in flight at the retirement"

        # the reference keeps one image for each region, and the table's is next
        self.reference.image_written(self.images["handover"])
        outcomes = await self.commits_until_taken(point + FREE_BY)
        self.logger.info(f"route commits after the tree left at {point}: {outcomes}")

        busy = [evaluated for evaluated, code in outcomes if code == regs.COMMIT_REGION_BUSY]
        evaluated, code = outcomes[-1]
        assert busy, "the first route commit found the region already FREE"
        assert code == regs.COMMIT_OK, f"route commit into the drained region refused with {code}"
        assert evaluated - point <= FREE_BY, (
            f"route commit first accepted when evaluated at T{evaluated - point:+d}"
        )
        await self.expect_state(HANDOVER_REGION, {regs.REGION_ACTIVE}, "after the handover")
        self.points["handover"] = point

    async def keep_and_retire(self):
        image = self.images["handover"]

        # the table's own current region, named again
        await self.arm_table("handover")
        kept = await self.commit_table()
        await self.expect_state(HANDOVER_REGION, {regs.REGION_ACTIVE}, "after a keeping commit")
        target, row, data = image.rows()[0]
        address = image_address(target, self.last, HANDOVER_REGION, row)
        resp = await self.env.image.write(address, row_bytes(data, TARGET_BEATS[target]))
        assert resp == SLVERR, f"image write to the kept region answered {resp}"
        await wait_cycles(self.dut, max(0, kept + FREE_BY - cycle_now()))
        await self.expect_state(HANDOVER_REGION, {regs.REGION_ACTIVE}, "35 cycles after keeping")

        # an empty descriptor retires it
        await self.arm_table(None)
        point = await self.commit_table()
        await self.expect_state(
            HANDOVER_REGION, {regs.REGION_DRAINING, regs.REGION_FREE}, "after the empty commit"
        )
        await self.free_by(HANDOVER_REGION, point + FREE_BY)
        self.points["retire"] = point

    async def held_release(self):
        """A write held on the table's retired region, and route commits naming
        that region until the first one after it drains."""
        control = self.control
        await self.arm_table("first")
        await self.commit_table()
        await wait_cycles(self.dut, 3 * WINDOW)

        await self.arm_table("second")
        record = await commit_route(control, TABLE)
        check_commit_ack(record)
        assert record.resp == OKAY, f"route commit to the second region answered {record.resp}"
        point = record.b_cycle
        self.table.add(point, self.armed_table)
        assert keys_in_flight(self.env.scoreboard, point), "no key in flight at the retirement"

        # the longest burst of the retired table, offered while the region drains
        address, data = max(self.images["first"].writes(), key=lambda write: len(write[1]))
        self.held_from = len(self.env.image.bursts)
        writer = cocotb.start_soon(self.env.image.write(address, data))
        await self.arm_table("first")
        outcomes = await self.commits_until_taken(point + FREE_BY, held=address)
        resp = await writer
        burst = next(
            burst for burst in self.env.image.bursts[self.held_from:] if burst.address == address
        )
        self.logger.info(
            f"route commits after the retirement at {point}: {outcomes}; held write offered at "
            f"T{burst.aw_cycle - burst.aw_wait - point:+d}, taken at T{burst.aw_cycle - point:+d}, "
            f"B at T{burst.b_cycle - point:+d}"
        )

        assert resp == OKAY, f"held image write answered {resp}"
        assert burst.aw_wait > 0, "the image write to the draining region was taken at once"
        busy = [evaluated for evaluated, code in outcomes if code == regs.COMMIT_REGION_BUSY]
        assert busy, "no route commit was evaluated while the region drained"
        assert max(busy) <= burst.aw_cycle - 2, (
            f"REGION_BUSY for a commit evaluated at T{max(busy) - point:+d}, after the region "
            f"read FREE (held write taken at T{burst.aw_cycle - point:+d})"
        )
        evaluated, code = outcomes[-1]
        assert code == regs.COMMIT_ROWS_PENDING, (
            f"route commit evaluated at T{evaluated - point:+d} with the write held or pending "
            f"answered code {code}"
        )
        assert evaluated < burst.b_cycle, "the pending commit was evaluated after the write's B"
        self.logger.info(
            "route commit evaluated "
            + ("within the release window" if evaluated <= burst.aw_cycle else "with rows pending")
        )

        # once the write's B is in, the commit is accepted
        taken = await self.commit_table()
        assert taken > burst.b_cycle
        await self.expect_state(FIRST_REGION, {regs.REGION_ACTIVE}, "after the accepted commit")
        self.points["held"] = point

    async def commit_pair(self):
        """A route commit, a route descriptor write as soon as the control port
        takes it, and a second route commit that retires the first one's region."""
        control = self.control
        await self.wait_free(SECOND_REGION)
        await wait_cycles(self.dut, 3 * WINDOW)

        await self.arm_table("second")
        for address in (regs.DESC_DATA0, regs.DESC_DATA1):
            await control.write(address, 0)
        records = await control.burst_writes(
            [
                (regs.COMMIT, regs.COMMIT_ROUTE_WORD(TABLE)),
                (regs.DESC_WRITE, regs.DESC_WRITE_ROUTE_WORD(TABLE)),
                (regs.COMMIT, regs.COMMIT_ROUTE_WORD(TABLE)),
            ]
        )
        first, write, second = records
        assert all(record.resp == OKAY for record in records), (
            f"responses {[record.resp for record in records]}"
        )
        for record in (first, second):
            check_commit_ack(record)
        check_after_commit(first, records[1:])
        code = await control.read(regs.COMMIT_STATUS) & CODE_MASK
        self.reference.commit_code(second, code)
        assert code == regs.COMMIT_OK, f"second route commit left code {code}"
        self.table.add(first.b_cycle, self.routes["second"])
        self.table.add(second.b_cycle, None)
        self.logger.info(
            f"route commit points {first.b_cycle} and {second.b_cycle}, descriptor write "
            f"answered at T{write.b_cycle - first.b_cycle:+d}"
        )
        assert second.b_cycle - first.b_cycle <= 3 * WINDOW, "second route commit not right after"
        for point in (first.b_cycle, second.b_cycle):
            assert keys_in_flight(self.env.scoreboard, point), f"no key in flight at {point}"

        await self.free_by(FIRST_REGION, first.b_cycle + FREE_BY)
        await self.free_by(SECOND_REGION, second.b_cycle + FREE_BY)

    # checks on the logged results

    def results(self, first, last, profiles):
        """(cycle, key, result) of the keys of ``profiles`` accepted in [first, last)."""
        return [
            (cycle, key, Result.from_int(tdata, tuser))
            for cycle, key, tdata, tuser in self.log.entries
            if first <= cycle < last and key.profile in profiles
        ]

    def check_results(self):
        """Rule and route fields of every result by plain search over the trees
        and tables current at the key's acceptance, apart from the reference."""
        faults = []
        results = self.results(0, float("inf"), DEFAULT_HOPS)
        assert len(results) == self.env.scoreboard.checked, "results missing from the log"
        for cycle, key, result in results:
            tree = self.trees[key.profile].at(cycle)
            rule = entry_winner(tree, key) if tree else None
            wanted = (1, rule[0].rule_id) if rule else (0, 0)
            table = self.selects[key.profile].at(cycle) if key.ipv4 else None
            entries = self.table.at(cycle) if table is not None else None
            route = entry_winner(entries, key) if entries else None
            if route:
                wanted += (1, route[0].rule_id, route[1])
            else:
                wanted += (0, 0, self.defaults[key.profile].at(cycle))
            seen = (result.hit, result.rule_id, result.route_hit, result.route_id, result.next_hop)
            if seen != wanted:
                faults.append(
                    f"profile {key.profile} key accepted in {cycle}: {seen}, expected {wanted}"
                )
        assert not faults, f"{len(faults)} results differ from plain search, first: {faults[0]}"

    def check_foreign(self):
        after = self.results(self.points["foreign"][-1], self.spans["foreign"][1], DEFAULT_HOPS)
        for profile in (TREE_PROFILE, HANDOVER_PROFILE):
            assert any(
                key.profile == profile and result.hit for _, key, result in after
            ), f"no rule hit of profile {profile} after the refused route commits"
        assert any(
            key.profile == ROUTING_PROFILE and result.route_hit for _, key, result in after
        ), "no route hit after the refused route commits"

    def check_conflict(self):
        points = self.points["conflict"]
        before = self.results(points["tree"], points["leave_tree"], {TREE_PROFILE})
        assert any(result.hit for _, _, result in before), "no rule hit after the refusals"
        assert not any(result.route_hit for _, _, result in before), "route hit before the commit"
        after = self.results(points["leave_tree"], points["leave_tree"] + SIDE, {TREE_PROFILE})
        assert any(result.route_hit for _, _, result in after), "no route hit after the tree left"
        assert not any(result.hit for _, _, result in after), "rule hit after the tree was left"

        before = self.results(points["routing"], points["leave_table"], {ROUTING_PROFILE})
        assert any(result.route_hit for _, _, result in before), "no route hit after the refusal"
        after = self.results(points["leave_table"], points["leave_table"] + SIDE, {ROUTING_PROFILE})
        assert after and not any(result.route_hit for _, _, result in after), (
            "route hit after the table was left"
        )
        assert any(result.hit for _, _, result in after), "no rule hit from the new tree"

    def check_select(self):
        point = self.points["select"][-1]
        previous = self.points["select"][0] if len(self.points["select"]) > 1 else 0
        refused = self.points["select_refused"]
        around = {
            cycle - point: result
            for cycle, _, result in self.results(point - 1, point + 1, {SELECT_PROFILE})
        }
        assert not around[-1].route_hit, "key accepted in T - 1 routed"
        assert around[0].route_hit, "key accepted in T did not route"
        before = self.results(max(previous, point - SIDE), point, {SELECT_PROFILE})
        assert not any(result.route_hit for _, _, result in before), "key routed before T"
        after = self.results(point, refused, {SELECT_PROFILE})
        assert all(result.route_hit for _, _, result in after), "key from T did not route"
        after = self.results(refused, refused + 2 * WINDOW, {SELECT_PROFILE})
        assert after and all(result.route_hit for _, _, result in after), (
            "keys after the refused commit left the current select"
        )

    def check_handover(self):
        point = self.points["handover"]
        before = self.results(point - SIDE, point, {HANDOVER_PROFILE})
        assert any(result.hit for _, _, result in before), "no rule hit before the tree was left"
        assert not any(result.route_hit for _, _, result in before), "route hit before the commit"
        after = self.results(point, point + SIDE, {HANDOVER_PROFILE})
        assert any(result.route_hit for _, _, result in after), "no route hit after the commit"
        assert not any(result.hit for _, _, result in after), "rule hit after the tree was left"

    def check_retire(self):
        point = self.points["retire"]
        profiles = {TREE_PROFILE, HANDOVER_PROFILE, SELECT_PROFILE}
        before = self.results(point - SIDE, point, profiles)
        assert any(result.route_hit for _, _, result in before), "no route hit before retiring"
        after = self.results(point, point + FREE_BY, profiles)
        assert any(cycle - point < 2 for cycle, _, _ in after), "no key accepted in T or T + 1"
        for cycle, key, result in after:
            wanted = (0, self.defaults[key.profile].at(cycle))
            assert (result.route_hit, result.next_hop) == wanted, (
                f"key accepted at T{cycle - point:+d} of the empty table: route_hit "
                f"{result.route_hit}, next hop {result.next_hop:#x}"
            )
