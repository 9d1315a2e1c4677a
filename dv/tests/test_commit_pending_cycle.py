from dataclasses import dataclass, field

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb.utils import get_sim_time
from skmodel import regs, rulegen
from skmodel.builder import image_address
from skmodel.fields import TARGET_ACTION, TARGET_BEATS, TARGET_CUT0, TARGET_LEAF, TARGET_SPLIT0
from skmodel.geometry import even_bounds

from env import coverage
from env.axi_agents import OKAY, SLVERR
from env.base_test import SkBaseTest
from env.clocking import CLOCK_PERIOD_PS, cycle_now, wait_cycles
from env.control import Control
from env.key_agent import LANE_KEEP
from env.sampling import is_high

RULES_PER_IMAGE = 40
PRIORITY_STEP = 4000
BEAT_BYTES = 16
# image handshakes swept from this many cycles before the COMMIT handshake to this
# many cycles after the commit point
START_BEFORE = 6
START_AFTER = 4
# COMMIT handshakes swept around the B handshake of an earlier burst
END_BEFORE = 12
END_AFTER = 3
# commit evaluations swept around the handshake of a held write
HELD_BEFORE = 6
HELD_AFTER = 2
# keys accepted just before the commit point keep the retired region draining
KEY_RUN = 12
# a retired region is FREE no earlier than T + 3 and no later than T + 35
DRAIN_FIRST = 3
DRAIN_LAST = 35
COMMIT_ACK_LIMIT = 8
# raw accesses are scheduled at least this many cycles ahead, on an 8-cycle boundary
# so that every replay meets the admission slots in the same phase
LEAD = 6
ALIGN = 8
HANDSHAKE_LIMIT = 200

BURST_KINDS = ("cut0", "split", "leaf", "action")
END_KINDS = ("split", "leaf")


def edge_index():
    """Index of the last rising clock edge, the cycle number that the monitors use."""
    return (int(get_sim_time("ps")) - CLOCK_PERIOD_PS // 2) // CLOCK_PERIOD_PS


@dataclass
class Subject:
    name: str
    pipeline: int
    profile: int
    helper: int
    regions: tuple
    first_priority: int
    images: dict = field(default_factory=dict)
    rules: dict = field(default_factory=dict)
    active: int = 0

    @property
    def mask(self):
        return 1 << self.pipeline

    @property
    def live(self):
        return self.regions[self.active]

    @property
    def shadow(self):
        return self.regions[self.active ^ 1]


@dataclass
class Race:
    commits: list
    probe: tuple | None
    burst: object
    resp: int | None
    b_first: int | None


@pyuvm.test()
class CommitPendingCycle(SkBaseTest):
    """Pins the cycles in which a commit finds image rows of the region it names
    unwritten."""

    async def body(self):
        self.control = Control(self.env)
        await self.wait_init()
        await RisingEdge(self.dut.clk)
        assert edge_index() == cycle_now(), "cycle count off the rising edges"
        self.layout()
        await self.setup()

        for subject in self.subjects:
            await self.start_edge(subject)
        for subject in self.subjects:
            for kind in END_KINDS:
                await self.end_edge(subject, kind)
        for subject in self.subjects:
            await self.held_write(subject)
        await self.isolation()
        await self.final_traffic()

        since = self.coverage_start
        coverage.require_bins("sk.image.commit_offset", [-1, 0, 1], since)
        coverage.require_bins("sk.image.held_release", ["held", "released_at_drain"], since)

    # layout

    def layout(self):
        profiles = self.parameters["PROFILES"]
        regions = self.parameters["REGIONS"]
        trees = self.parameters["TREES"]
        self.low = Subject("low", 0, 0, 1, (1, 2), 0)
        self.subjects = [self.low]
        # regions that only take bursts and are never named by a descriptor
        spare = {0: {3}}
        self.high = self.tree1 = None
        if regions > 32:
            self.high = Subject("high", 0, profiles - 1, profiles - 2, (36, 37), PRIORITY_STEP)
            self.subjects.append(self.high)
            spare[0] |= {4, 5, 33, 34}
        if trees > 1:
            self.tree1 = Subject("tree1", 1, 0, 1, (3, 4), 2 * PRIORITY_STEP)
            self.subjects.append(self.tree1)
            spare[0] |= {3, 4}
            spare[1] = {1, 2}
        self.spare = spare
        self.used = {}
        for subject in self.subjects:
            self.used.setdefault(subject.pipeline, []).extend(subject.regions)
        for pipeline, items in sorted(spare.items()):
            self.used.setdefault(pipeline, []).extend(sorted(items))

    async def setup(self):
        control = self.control
        geometry = self.reference.geometry
        rules = self.parameters["RULES"]
        slots = max(len(items) for items in self.used.values())
        self.bounds = {}
        for pipeline, items in sorted(self.used.items()):
            for slot, region in enumerate(items):
                bounds = even_bounds(geometry, pipeline, slot, slots)
                self.bounds[(pipeline, region)] = bounds
                await control.set_bounds(pipeline, region, bounds)

        latencies = set()
        for number, subject in enumerate(self.subjects):
            for index, region in enumerate(subject.regions):
                name = f"acl-small-{901 + 2 * number + index}"
                priority = subject.first_priority
                pairs = rulegen.generate(name, id_space=rules, first_priority=priority)
                pairs = pairs[:RULES_PER_IMAGE]
                subject.rules[region] = pairs
                subject.images[region] = await control.load_tree(
                    pairs, subject.pipeline, region, self.bounds[(subject.pipeline, region)]
                )
            live = subject.images[subject.live]
            await control.arm(subject.profile, subject.pipeline, live.descriptor)
            record = await control.commit_ok(subject.profile, subject.mask)
            latencies.add(record.b_cycle - max(record.aw_cycle, record.w_cycle))
        assert len(latencies) == 1, f"commit points {sorted(latencies)} cycles after the handshake"
        self.latency = latencies.pop()
        assert 1 <= self.latency <= COMMIT_ACK_LIMIT, f"commit point after {self.latency} cycles"
        self.logger.info(f"commit point {self.latency} cycles after the COMMIT handshake")
        # the image port raises AWREADY a fixed number of cycles after AWVALID, so an
        # address meant for cycle h is offered that many cycles earlier
        waits = {burst.aw_wait for burst in self.env.image.bursts}
        assert len(waits) == 1, f"image addresses taken after {sorted(waits)} cycles"
        self.aw_wait = waits.pop()
        self.logger.info(f"image address taken {self.aw_wait} cycles after it is offered")

    # pin-level accesses

    async def reach(self, cycle):
        now = edge_index()
        assert now < cycle, f"access for cycle {cycle} scheduled in cycle {now}"
        edge = RisingEdge(self.dut.clk)
        while edge_index() < cycle:
            await edge

    def base(self, *handshakes):
        """An aligned cycle that leaves LEAD cycles before the earliest of the
        handshakes, given relative to it, is driven."""
        earliest = edge_index() + LEAD + 2 - min(handshakes)
        return -(-earliest // ALIGN) * ALIGN

    async def raw_write(self, cycle, address, value):
        """A control write whose handshake is meant for ``cycle``; returns that cycle."""
        dut = self.dut
        await self.reach(cycle - 1)
        dut.s_csr_awaddr.value = address
        dut.s_csr_awprot.value = 0
        dut.s_csr_wdata.value = value
        dut.s_csr_wstrb.value = 0xF
        dut.s_csr_awvalid.value = 1
        dut.s_csr_wvalid.value = 1
        edge = RisingEdge(dut.clk)
        handshake = None
        while True:
            await edge
            now = edge_index()
            if handshake is None and is_high(dut.s_csr_awready):
                assert is_high(dut.s_csr_wready), f"cycle {now}: AWREADY without WREADY"
                handshake = now
                dut.s_csr_awvalid.value = 0
                dut.s_csr_wvalid.value = 0
            if handshake is not None and is_high(dut.s_csr_bvalid) and is_high(dut.s_csr_bready):
                return handshake
            assert now - cycle < HANDSHAKE_LIMIT, f"write to {address:#06x} still open"

    async def raw_read(self, cycle, address):
        """A control read whose address handshake is meant for ``cycle``."""
        dut = self.dut
        await self.reach(cycle - 1)
        dut.s_csr_araddr.value = address
        dut.s_csr_arprot.value = 0
        dut.s_csr_arvalid.value = 1
        edge = RisingEdge(dut.clk)
        handshake = None
        while True:
            await edge
            now = edge_index()
            if handshake is None and is_high(dut.s_csr_arready):
                handshake = now
                dut.s_csr_arvalid.value = 0
            if handshake is not None and is_high(dut.s_csr_rvalid) and is_high(dut.s_csr_rready):
                return handshake, int(dut.s_csr_rdata.value)
            assert now - cycle < HANDSHAKE_LIMIT, f"read of {address:#06x} still open"

    async def release(self, channels, cycle):
        # the source drives at the edge after the pause clears, so the handshake
        # falls in the edge after that one
        await self.reach(cycle - 2)
        await FallingEdge(self.dut.clk)
        for channel in channels:
            channel.pause = False

    async def drive_keys(self, first, last, keys):
        dut = self.dut
        await self.reach(first - 1)
        index = 0
        dut.key_tdata.value = keys[0].to_int()
        dut.key_tkeep.value = LANE_KEEP
        dut.key_tvalid.value = 1
        edge = RisingEdge(dut.clk)
        while edge_index() < last:
            await edge
            if is_high(dut.key_tready):
                index += 1
                dut.key_tdata.value = keys[index % len(keys)].to_int()
        dut.key_tvalid.value = 0

    async def watch_b(self, found):
        edge = RisingEdge(self.dut.clk)
        while not found:
            await edge
            if is_high(self.dut.s_img_bvalid):
                found.append(edge_index())

    async def race(self, commits=(), probe=None, burst=None, keys=None):
        """Commits (cycle, word), a REGION_STATE read with its address in cycle
        ``probe``, one image burst (cycle, address, data) first offered in that
        cycle and keys (first, last, list) offered in those cycles, all at the pins."""
        tasks = []
        writer = None
        found = []
        if burst is not None:
            cycle, address, data = burst
            write_if = self.env.image.master.write_if
            channels = (write_if.aw_channel, write_if.w_channel)
            for channel in channels:
                channel.pause = True
            count = len(self.env.image.bursts)
            writer = cocotb.start_soon(self.env.image.write(address, data))
            tasks.append(cocotb.start_soon(self.release(channels, cycle)))
            watcher = cocotb.start_soon(self.watch_b(found))
        if keys is not None:
            tasks.append(cocotb.start_soon(self.drive_keys(*keys)))
        commit_tasks = [
            cocotb.start_soon(self.raw_write(cycle, regs.COMMIT, word)) for cycle, word in commits
        ]
        probe_task = None
        if probe is not None:
            probe_task = cocotb.start_soon(self.raw_read(probe, regs.REGION_STATE))

        handshakes = [await task for task in commit_tasks]
        probed = await probe_task if probe_task is not None else None
        for task in tasks:
            await task
        taken = resp = None
        if writer is not None:
            resp = await writer
            await watcher
            taken = self.env.image.bursts[count]
            assert taken.address == address, f"burst at {taken.address:#012x} recorded"
        await wait_cycles(self.dut, 2)
        master = self.env.csr.master
        master.write_if.b_channel.clear()
        master.read_if.r_channel.clear()

        records = []
        for (cycle, _), handshake in zip(commits, handshakes):
            assert handshake == cycle, f"COMMIT meant for cycle {cycle} taken in cycle {handshake}"
            record = next(
                item for item in reversed(self.env.csr.writes)
                if item.address == regs.COMMIT and item.aw_cycle == handshake
            )
            record.claimed = True
            assert record.b_cycle - handshake == self.latency, (
                f"COMMIT taken in cycle {handshake} reached its commit point "
                f"{record.b_cycle - handshake} cycles later, not {self.latency}"
            )
            records.append(record)
        if probed is not None:
            assert probed[0] == probe, f"REGION_STATE read meant for {probe} taken in {probed[0]}"
            probed = (regs.REGION_STATE_STATE(probed[1]), regs.REGION_STATE_PENDING(probed[1]))
        return Race(records, probed, taken, resp, found[0] if found else None)

    # expected outcomes

    def expected(self, commit, probe, pipeline, region, bursts, held=False):
        """Code of a commit naming (pipeline, region), from the region's state and
        unwritten rows read in its evaluation cycle and the bursts to that region,
        which with ``held`` were held on the region while it drained."""
        evaluation = commit.b_cycle - 1
        state, pending = probe
        if state != regs.REGION_FREE:
            return regs.COMMIT_REGION_BUSY
        for burst in bursts:
            if split_address(burst.address)[1:] != (pipeline, region):
                continue
            if commit.aw_cycle <= burst.aw_cycle <= evaluation:
                return regs.COMMIT_ROWS_PENDING
            if held and burst.aw_cycle - burst.aw_wait <= evaluation <= burst.aw_cycle:
                return regs.COMMIT_ROWS_PENDING
        if pending:
            return regs.COMMIT_ROWS_PENDING
        return regs.COMMIT_OK

    async def outcome(self, race, before):
        """COMMIT_STATUS code after the race; checks the B of the last commit and
        the refusal count."""
        status = await self.control.read(regs.COMMIT_STATUS)
        code = regs.COMMIT_STATUS_CODE(status)
        record = race.commits[-1]
        want = OKAY if code == regs.COMMIT_OK else SLVERR
        assert record.resp == want, f"COMMIT answered {record.resp}, COMMIT_STATUS code {code}"
        counted = regs.COMMIT_STATUS_REFUSED(status) - regs.COMMIT_STATUS_REFUSED(before)
        assert counted == (code != regs.COMMIT_OK), (
            f"refusal count moved by {counted} for code {code}"
        )
        return code

    # helpers

    async def select(self, pipeline, region, target):
        word = regs.REGION_SELECT_WORD(region, pipeline, target)
        await self.control.write(regs.REGION_SELECT, word)

    def rewrite(self, pipeline, region, kind, image=None):
        """A burst that writes rows of a region with the data they already hold."""
        bounds = self.bounds[(pipeline, region)]
        leaf_size = self.reference.geometry.leaf_size
        if kind == "cut0":
            target, rows = TARGET_CUT0, 1
        elif kind == "split":
            target, rows = TARGET_SPLIT0, 1
        elif kind == "leaf":
            target, rows = TARGET_LEAF, leaf_size
        else:
            target, rows = TARGET_ACTION, 4
        first = bounds.range(target)[0]
        if target == TARGET_LEAF:
            first *= leaf_size
        memory = image.memory if image is not None else {}
        beats = TARGET_BEATS[target]
        data = b"".join(
            memory.get((target, row), 0).to_bytes(beats * BEAT_BYTES, "little")
            for row in range(first, first + rows)
        )
        return image_address(target, pipeline, region, first), data, target

    def commit_word(self, subject, profile=None):
        return regs.COMMIT_WORD(subject.profile if profile is None else profile, subject.mask, 0)

    async def settle(self, subject, point):
        """Follows a commit of the subject that took effect at ``point``: the retired
        region drains within the window and the new one is ACTIVE with nothing pending."""
        retired = subject.live
        subject.active ^= 1
        wait = point + DRAIN_LAST + 1 - edge_index()
        if wait > 0:
            await wait_cycles(self.dut, wait)
        state = await self.control.region_state(subject.pipeline, retired)
        assert state == (regs.REGION_FREE, 0), (
            f"{subject.name}: region {retired} reads {state} {DRAIN_LAST + 1} cycles after "
            f"its retirement at {point}"
        )
        state = await self.control.region_state(subject.pipeline, subject.live)
        assert state == (regs.REGION_ACTIVE, 0), (
            f"{subject.name}: region {subject.live} reads {state} after its commit at {point}"
        )

    # image handshake around the COMMIT handshake and the commit point

    async def start_edge(self, subject):
        control = self.control
        table = []
        for index, offset in enumerate(range(-START_BEFORE, self.latency + START_AFTER + 1)):
            region = subject.shadow
            kind = BURST_KINDS[index % len(BURST_KINDS)]
            address, data, target = self.rewrite(
                subject.pipeline, region, kind, subject.images[region]
            )
            await control.arm(subject.profile, subject.pipeline, subject.images[region].descriptor)
            await self.select(subject.pipeline, region, target)
            before = await control.read(regs.COMMIT_STATUS)

            commit_delay = max(0, -offset)
            base = self.base(
                commit_delay, commit_delay + offset - self.aw_wait, commit_delay + self.latency - 2
            )
            commit_cycle = base + commit_delay
            handshake = commit_cycle + offset
            race = await self.race(
                commits=[(commit_cycle, self.commit_word(subject))],
                probe=commit_cycle + self.latency - 2,
                burst=(handshake - self.aw_wait, address, data),
            )
            commit, burst = race.commits[0], race.burst
            point = commit.b_cycle
            offered = burst.aw_cycle - burst.aw_wait
            # AWREADY timing is not specified, and the port may hold an address
            # meant for the commit point past it, which is then judged by its own
            # handshake
            slipped = handshake == point and offered == handshake - self.aw_wait
            assert burst.aw_cycle == handshake or (slipped and burst.aw_cycle > point), (
                f"{subject.name}: image address meant for cycle {handshake} taken in cycle "
                f"{burst.aw_cycle} after {burst.aw_wait} cycles held"
            )
            handshake = burst.aw_cycle
            code = await self.outcome(race, before)
            expected = self.expected(commit, race.probe, subject.pipeline, region, [burst])
            self.logger.info(
                f"{subject.name} start edge: {kind} burst offered at C{offset - self.aw_wait:+d}, "
                f"taken at C{handshake - commit.aw_cycle:+d} = T{handshake - point:+d}, "
                f"REGION_STATE at T-1 {race.probe}, code {code}, burst {race.resp}"
            )
            assert code == expected, (
                f"{subject.name}: image handshake at C{handshake - commit.aw_cycle:+d} "
                f"(T{handshake - point:+d}) to region {region}: commit code {code}, "
                f"expected {expected}"
            )
            resp = SLVERR if code == regs.COMMIT_OK and handshake >= point else OKAY
            assert race.resp == resp, (
                f"{subject.name}: burst at T{handshake - point:+d} answered {race.resp}, "
                f"expected {resp}"
            )
            coverage.sample_image_commit_offset(handshake - commit.aw_cycle)
            table.append((handshake - commit.aw_cycle, handshake - point, code))
            if code == regs.COMMIT_OK:
                await self.settle(subject, point)

        relative = {item[1] for item in table}
        swept = set(range(-START_BEFORE - self.latency, START_AFTER + 1))
        missing = swept - relative
        assert missing <= {0}, f"{subject.name}: no image handshake at T{sorted(missing)}"
        if missing:
            self.logger.info(f"{subject.name}: no image address taken in the commit point cycle")
        assert {-1, 0} <= {item[0] for item in table}
        assert any(
            item[0] < 0 and item[2] == regs.COMMIT_ROWS_PENDING for item in table
        ), f"{subject.name}: no earlier burst still unwritten at evaluation"
        self.logger.info(f"{subject.name} start edge (C offset, T offset, code): {table}")

    # COMMIT handshake around the B of an earlier burst

    async def end_edge(self, subject, kind):
        control = self.control
        timing = {}
        table = []
        for offset in range(-END_BEFORE, END_AFTER + 1):
            region = subject.shadow
            if region not in timing:
                timing[region] = await self.burst_timing(subject, region, kind)
            to_b, to_first = timing[region]
            if to_b + offset < 1:
                continue
            image = subject.images[region]
            address, data, target = self.rewrite(subject.pipeline, region, kind, image)
            await control.arm(subject.profile, subject.pipeline, subject.images[region].descriptor)
            await self.select(subject.pipeline, region, target)
            before = await control.read(regs.COMMIT_STATUS)

            base = self.base(-self.aw_wait, to_b + offset, to_b + offset + self.latency - 2)
            commit_cycle = base + to_b + offset
            race = await self.race(
                commits=[(commit_cycle, self.commit_word(subject))],
                probe=commit_cycle + self.latency - 2,
                burst=(base - self.aw_wait, address, data),
            )
            commit, burst = race.commits[0], race.burst
            assert burst.aw_cycle == base and burst.b_cycle == base + to_b, (
                f"{subject.name}: {kind} burst replay moved, address in cycle {burst.aw_cycle} "
                f"for {base}, B after {burst.b_cycle - burst.aw_cycle} cycles, not {to_b}"
            )
            assert race.b_first == base + to_first
            assert race.resp == OKAY, f"{subject.name}: {kind} burst answered {race.resp}"
            code = await self.outcome(race, before)
            expected = self.expected(commit, race.probe, subject.pipeline, region, [burst])
            evaluation = commit.b_cycle - 1
            self.logger.info(
                f"{subject.name} end edge, {kind}: COMMIT at B{offset:+d}, evaluated at "
                f"B{evaluation - burst.b_cycle:+d}, REGION_STATE then {race.probe}, code {code}"
            )
            if evaluation >= race.b_first:
                assert race.probe[1] == 0, (
                    f"{subject.name}: {race.probe[1]} rows unwritten in cycle {evaluation}, after "
                    f"the B offered in cycle {race.b_first}"
                )
            if commit.aw_cycle > burst.b_cycle:
                assert code == regs.COMMIT_OK, (
                    f"{subject.name}: COMMIT {offset} cycles after the {kind} burst's B refused "
                    f"with code {code}"
                )
            assert code == expected, (
                f"{subject.name}: COMMIT at B{offset:+d} after a {kind} burst: code {code} with "
                f"REGION_STATE {race.probe} at evaluation, expected {expected}"
            )
            table.append((offset, code))
            if code == regs.COMMIT_OK:
                await self.settle(subject, commit.b_cycle)

        codes = [code for _, code in table]
        assert regs.COMMIT_ROWS_PENDING in codes and regs.COMMIT_OK in codes, (
            f"{subject.name}: {kind} sweep never crossed the last row: {table}"
        )
        first_ok = codes.index(regs.COMMIT_OK)
        assert all(code == regs.COMMIT_OK for code in codes[first_ok:]), (
            f"{subject.name}: {kind} sweep refused a commit after one was taken: {table}"
        )
        self.logger.info(f"{subject.name} end edge, {kind} (B offset, code): {table}")

    async def burst_timing(self, subject, region, kind):
        """Cycles from the address handshake of a lone burst to its B handshake and to
        the first cycle its B is offered."""
        address, data, _ = self.rewrite(subject.pipeline, region, kind, subject.images[region])
        base = self.base(-self.aw_wait)
        race = await self.race(burst=(base - self.aw_wait, address, data))
        assert race.resp == OKAY and race.burst.aw_cycle == base, (
            f"{subject.name}: {kind} burst to region {region} answered {race.resp} "
            f"with its address in cycle {race.burst.aw_cycle} for {base}"
        )
        return race.burst.b_cycle - base, race.b_first - base

    # a held write released on a drained region, against a commit naming that region

    async def held_write(self, subject):
        # each round evaluates the helper's commit one cycle later, from before the
        # region drains to after the write's handshake in the first round
        race, _, point = await self.held_round(subject, None)
        first = race.burst.aw_cycle - point
        self.logger.info(f"{subject.name}: held write taken at T{first:+d}")
        table = []
        for evaluation in range(first - HELD_BEFORE, first + HELD_AFTER + 1):
            race, code, point = await self.held_round(subject, evaluation)
            table.append((evaluation, race.burst.aw_cycle - point, race.probe, code))

        states = {evaluation: probe[0] for evaluation, _, probe, _ in table}
        assert regs.REGION_DRAINING in states.values() and regs.REGION_FREE in states.values(), (
            f"{subject.name}: sweep did not cross the drain: {table}"
        )
        free = min(evaluation for evaluation, state in states.items() if state == regs.REGION_FREE)
        assert all(
            state == (regs.REGION_FREE if evaluation >= free else regs.REGION_DRAINING)
            for evaluation, state in states.items()
        ), f"{subject.name}: region state not monotonic over the sweep: {table}"
        assert DRAIN_FIRST <= free <= DRAIN_LAST, f"{subject.name}: region FREE at T{free:+d}"
        for evaluation, taken, _, _ in table:
            assert taken > free, (
                f"{subject.name}: held write taken at T{taken:+d}, the region read FREE from "
                f"T{free:+d}"
            )
        assert any(
            free <= evaluation < taken and code == regs.COMMIT_ROWS_PENDING
            for evaluation, taken, _, code in table
        ), f"{subject.name}: no commit met the held write between FREE and its handshake"
        assert any(evaluation == free - 1 for evaluation, *_ in table)
        coverage.sample_image_held("released_at_drain")
        self.logger.info(
            f"{subject.name} held write (evaluation, handshake, REGION_STATE, code) from T: {table}"
        )

    async def held_round(self, subject, evaluation):
        """Commits the subject's shadow while keys still read its live region, offers
        a write to the retired region from the commit point on and, with
        ``evaluation`` given, evaluates the helper's commit naming that region
        ``evaluation`` cycles after the commit point."""
        control = self.control
        retired = subject.live
        image = subject.images[retired]
        address, data, target = self.rewrite(subject.pipeline, retired, "split", image)
        shadow = subject.images[subject.shadow]
        await control.arm(subject.profile, subject.pipeline, shadow.descriptor)
        await control.arm(subject.helper, subject.pipeline, image.descriptor)
        await self.select(subject.pipeline, retired, target)
        before = await control.read(regs.COMMIT_STATUS)

        seed = f"{self.seed}/{edge_index()}"
        keys = rulegen.hit_keys(subject.rules[retired], KEY_RUN, seed, subject.profile)
        commit_cycle = self.base(self.latency - KEY_RUN, 0)
        point = commit_cycle + self.latency
        commits = [(commit_cycle, self.commit_word(subject))]
        probe = None
        if evaluation is not None:
            helper_cycle = point + evaluation - self.latency + 1
            assert helper_cycle > point + 2, f"helper commit in cycle {helper_cycle} too close to T"
            commits.append((helper_cycle, self.commit_word(subject, subject.helper)))
            probe = point + evaluation - 1
        race = await self.race(
            commits=commits,
            probe=probe,
            burst=(point, address, data),
            keys=(point - KEY_RUN, point - 1, keys),
        )
        burst = race.burst
        assert race.commits[0].b_cycle == point and race.commits[0].resp == OKAY
        offered = burst.aw_cycle - burst.aw_wait
        assert offered == point, f"{subject.name}: write offered at T{offered - point:+d}, not at T"
        assert burst.aw_wait > self.aw_wait, (
            f"{subject.name}: write to the retired region taken at T{burst.aw_cycle - point:+d}"
        )
        coverage.sample_image_held("held")
        assert race.resp == OKAY, f"{subject.name}: held write answered {race.resp}"

        code = regs.COMMIT_OK
        if evaluation is not None:
            code = await self.outcome(race, before)
            expected = self.expected(
                race.commits[1], race.probe, subject.pipeline, retired, [burst], held=True
            )
            self.logger.info(
                f"{subject.name} held write: taken at T{burst.aw_cycle - point:+d}, helper commit "
                f"evaluated at T{evaluation:+d}, REGION_STATE then {race.probe}, code {code}"
            )
            assert code == expected, (
                f"{subject.name}: helper commit evaluated {evaluation - (burst.aw_cycle - point)} "
                f"cycles from the held write's handshake: code {code} with REGION_STATE "
                f"{race.probe}, expected {expected}"
            )
        subject.active ^= 1
        state = await control.region_state(subject.pipeline, retired)
        assert state == (regs.REGION_FREE, 0), f"{subject.name}: region {retired} reads {state}"
        return race, code, point

    # bursts to regions that the commit does not name

    async def isolation(self):
        cases = [(self.low, lambda region: (0, 3), "another region")]
        if self.high is not None:
            cases.append((self.low, lambda region: (0, region + 32), "region 32 above"))
            cases.append((self.high, lambda region: (0, region - 32), "region 32 below"))
        if self.tree1 is not None:
            cases.append((self.low, lambda region: (1, region), "same region of tree 1"))
            cases.append((self.tree1, lambda region: (0, region), "same region of tree 0"))
        control = self.control
        for subject, other, label in cases:
            for offset in range(self.latency):
                region = subject.shadow
                pipeline, neighbour = other(region)
                assert neighbour in self.spare[pipeline]
                address, data, _ = self.rewrite(pipeline, neighbour, "cut0")
                descriptor = subject.images[region].descriptor
                await control.arm(subject.profile, subject.pipeline, descriptor)
                await self.select(pipeline, neighbour, TARGET_CUT0)
                before = await control.read(regs.COMMIT_STATUS)

                commit_cycle = self.base(0, offset - self.aw_wait, self.latency - 2)
                race = await self.race(
                    commits=[(commit_cycle, self.commit_word(subject))],
                    probe=commit_cycle + self.latency - 2,
                    burst=(commit_cycle + offset - self.aw_wait, address, data),
                )
                commit, burst = race.commits[0], race.burst
                assert burst.aw_cycle == commit_cycle + offset and burst.aw_wait == self.aw_wait
                code = await self.outcome(race, before)
                self.logger.info(
                    f"{subject.name}, {label}: burst to pipeline {pipeline} region {neighbour} at "
                    f"C{offset:+d}, its REGION_STATE at T-1 {race.probe}, commit of region "
                    f"{region} code {code}, burst {race.resp}"
                )
                # the neighbour's count does not yet hold a row taken in the evaluation cycle
                assert race.probe[1] > 0 or burst.aw_cycle == commit.b_cycle - 1, (
                    f"{subject.name}: the burst to {label} was not pending at the evaluation"
                )
                assert code == regs.COMMIT_OK, (
                    f"{subject.name}: commit of pipeline {subject.pipeline} region {region} "
                    f"refused with code {code} by a burst to pipeline {pipeline} region "
                    f"{neighbour} taken at C{offset:+d}"
                )
                assert race.resp == OKAY, f"{subject.name}: burst to {label} answered {race.resp}"
                await self.settle(subject, commit.b_cycle)
                state = await control.region_state(pipeline, neighbour)
                assert state == (regs.REGION_FREE, 0), (
                    f"pipeline {pipeline} region {neighbour} reads {state} after its burst"
                )

    # keys against the versions left in place

    async def final_traffic(self):
        checked = self.env.scoreboard.checked
        keys = []
        for subject in self.subjects:
            for region in subject.regions:
                seed = f"{self.seed}/{region}"
                keys += rulegen.hit_keys(subject.rules[region], 100, seed, subject.profile)
            keys += rulegen.hit_keys(subject.rules[subject.live], 50, self.seed, subject.helper)
        self.rng.shuffle(keys)
        await self.send_keys([(key, key.to_int()) for key in keys])
        await self.drain()
        assert self.env.scoreboard.checked - checked == len(keys), "final keys not all checked"


def split_address(address):
    return address >> 36 & 0xF, address >> 34 & 0x3, address >> 27 & 0x7F
