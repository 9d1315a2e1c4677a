from collections import deque
from dataclasses import dataclass

import cocotb
from harness import RandomBench, expect

ROOT_STAGE = 2
LAST_READ_STAGE = 34
# the commit engine answers three cycles after the request and takes no command for four
RESPONSE_DELAY = 3
EVALUATE_DELAY = 2
COMMAND_GAP = 4
EARLIEST_FREE = 3
LATEST_FREE = 35
PROFILE_LIMIT = 64

FREE, ACTIVE, DRAINING, RETIRING = 0, 1, 2, 3
OK, NOT_ARMED, REGION_BUSY, ROWS_PENDING, BAD_PROFILE, BAD_MASK = 0, 1, 2, 3, 4, 5
CODES = (OK, NOT_ARMED, REGION_BUSY, ROWS_PENDING, BAD_PROFILE, BAD_MASK)


@dataclass
class Descriptor:
    present: bool = False
    region: int = 0


@dataclass
class Key:
    root_cycle: int
    region: int


@dataclass
class Commit:
    request: int
    profile: int
    mask: int
    spill: bool


class RegionModel:
    """Descriptor banks and region states as the interface specification states them."""

    def __init__(self, profiles, regions):
        self.profiles = profiles
        self.regions = regions
        self.reset()

    def reset(self):
        self.current = [Descriptor() for _ in range(self.profiles)]
        self.shadow = [Descriptor() for _ in range(self.profiles)]
        self.armed = [False] * self.profiles
        # visible descriptor of each profile from a root cycle on
        self.visible = [deque([(0, Descriptor())]) for _ in range(self.profiles)]
        self.state = [FREE] * self.regions
        self.retired_at = [None] * self.regions

    def write(self, profile, region, present):
        if profile < self.profiles:
            self.shadow[profile] = Descriptor(present, region)
            self.armed[profile] = True

    def code(self, commit, observed, pending):
        """Expected status, with draining regions judged by the state the design shows."""
        if commit.profile >= self.profiles:
            return BAD_PROFILE
        if commit.mask & ~1 or (commit.mask == 0 and not commit.spill):
            return BAD_MASK
        if not commit.mask:
            return OK
        if not self.armed[commit.profile]:
            return NOT_ARMED
        shadow = self.shadow[commit.profile]
        current = self.current[commit.profile]
        if not shadow.present:
            return OK
        if shadow.region >= self.regions:
            return REGION_BUSY
        own = current.present and current.region == shadow.region
        state = self.state[shadow.region]
        if state == DRAINING:
            state = FREE if observed[shadow.region] == FREE else DRAINING
        if state != FREE and not own:
            return REGION_BUSY
        if pending >> shadow.region & 1:
            return ROWS_PENDING
        return OK

    def apply(self, commit, point):
        if not commit.mask:
            return
        profile = commit.profile
        new, old = self.shadow[profile], self.current[profile]
        if new.present:
            self.state[new.region] = ACTIVE
            self.retired_at[new.region] = None
        if old.present and not (new.present and new.region == old.region):
            self.state[old.region] = DRAINING
            self.retired_at[old.region] = point
        self.current[profile], self.shadow[profile] = new, old
        self.armed[profile] = False
        self.visible[profile].append((point + ROOT_STAGE, new))

    def sample(self, profile, cycle):
        """Descriptor that a key at the root stage in this cycle samples."""
        versions = self.visible[profile]
        while len(versions) > 1 and versions[1][0] <= cycle:
            versions.popleft()
        return versions[0][1]


class Bench(RandomBench):
    INPUTS = ("i_key_valid", "i_key_bad", "i_key_profile", "i_desc_write", "i_desc_profile",
              "i_desc_region", "i_desc_present", "i_commit", "i_commit_profile",
              "i_commit_mask", "i_commit_spill", "i_pending")

    def __init__(self, dut):
        super().__init__(dut)
        self.profiles = int(dut.PROFILES.value)
        self.regions = int(dut.REGIONS.value)
        self.lanes = int(dut.LANES.value)
        self.model = RegionModel(self.profiles, self.regions)
        self.keys = deque()
        self.commit = None
        self.last_commit = -COMMAND_GAP - 1
        self.pending_at = 0
        self.observed_at = []
        self.count = {"ok": 0, "reclaims": 0, "held_at_last_read": 0, "keys": 0}
        self.codes = set()
        self.slowest = 0
        self.key_rate = 0.9
        self.command_rate = 0.3

    async def restart(self):
        self.model.reset()
        self.keys.clear()
        self.commit = None
        self.last_commit = -COMMAND_GAP - 1

    def observed(self):
        packed = int(self.dut.o_state.value)
        return [packed >> (2 * region) & 3 for region in range(self.regions)]

    def check_regions(self, observed):
        for region, state in enumerate(observed):
            model = self.model.state[region]
            if model in (FREE, ACTIVE):
                expect(state == model,
                       f"cycle {self.cycle}: region {region} is {state}, model {model}")
                continue
            age = self.cycle - self.model.retired_at[region]
            if age < EARLIEST_FREE - 1:
                expect(state == RETIRING,
                       f"cycle {self.cycle}: region {region} is {state} {age} cycles after retiring")
            elif state == FREE:
                expect(age >= EARLIEST_FREE,
                       f"cycle {self.cycle}: region {region} free {age} cycles after its commit point")
                self.model.state[region] = FREE
                self.count["reclaims"] += 1
                self.slowest = max(self.slowest, age)
            else:
                expect(state == DRAINING and age <= LATEST_FREE,
                       f"cycle {self.cycle}: region {region} is {state} {age} cycles after retiring")

    def check_keys(self, observed):
        while self.keys and self.keys[0].root_cycle + LAST_READ_STAGE - ROOT_STAGE < self.cycle:
            self.keys.popleft()
        for key in self.keys:
            expect(observed[key.region] != FREE,
                   f"cycle {self.cycle}: region {key.region} is free while a key from root "
                   f"cycle {key.root_cycle} holds it")
            expect(self.model.state[key.region] != FREE,
                   f"cycle {self.cycle}: model frees region {key.region} under a key")
            if (key.root_cycle + LAST_READ_STAGE - ROOT_STAGE == self.cycle and
                    observed[key.region] == DRAINING):
                self.count["held_at_last_read"] += 1

    def check_commit(self, observed):
        commit = self.commit
        if commit is None:
            return
        if self.cycle == commit.request + EVALUATE_DELAY:
            self.observed_at = observed
        if self.cycle != commit.request + RESPONSE_DELAY:
            expect(int(self.dut.o_commit_done.value) == 0,
                   f"cycle {self.cycle}: commit response out of turn")
            return
        expect(int(self.dut.o_commit_done.value) == 1,
               f"cycle {self.cycle}: no commit response {RESPONSE_DELAY} cycles after the request")
        code = int(self.dut.o_commit_code.value)
        wanted = self.model.code(commit, self.observed_at, self.pending_at)
        expect(code == wanted, f"cycle {self.cycle}: commit {commit} answered {code}, model {wanted}")
        expect(int(self.dut.o_commit_point.value) == (code == OK),
               f"cycle {self.cycle}: commit point does not follow the response")
        self.codes.add(code)
        if code == OK:
            self.count["ok"] += 1
            self.model.apply(commit, self.cycle)
        self.commit = None

    def stimulate(self):
        self.idle()
        rng = self.rng

        # each lane of a beat holds a key of its own profile, or none
        valid = bad_keys = profiles = 0
        for lane in range(self.lanes):
            if rng.random() >= self.key_rate:
                continue
            profile = rng.randrange(self.profiles) if rng.random() < 0.95 else \
                rng.randrange(PROFILE_LIMIT)
            bad = profile >= self.profiles
            valid |= 1 << lane
            bad_keys |= int(bad) << lane
            profiles |= profile << (6 * lane)
            self.count["keys"] += 1
            if not bad:
                descriptor = self.model.sample(profile, self.cycle)
                if descriptor.present:
                    self.keys.append(Key(self.cycle, descriptor.region))
        self.drive("i_key_valid", valid)
        self.drive("i_key_profile", profiles)
        self.drive("i_key_bad", bad_keys)

        if self.cycle == self.last_commit + EVALUATE_DELAY:
            self.pending_at = rng.getrandbits(self.regions) if rng.random() < 0.15 else 0
            self.drive("i_pending", self.pending_at)
        elif rng.random() < 0.05:
            self.drive("i_pending", rng.getrandbits(self.regions))

        if self.cycle - self.last_commit <= COMMAND_GAP or rng.random() >= self.command_rate:
            return
        if rng.random() < 0.5:
            profile = rng.randrange(self.profiles) if rng.random() < 0.95 else \
                rng.randrange(PROFILE_LIMIT)
            region = rng.randrange(self.regions) if rng.random() < 0.95 else \
                rng.randrange(self.regions, 1 << 7)
            present = rng.random() < 0.9
            self.drive("i_desc_write", 1)
            self.drive("i_desc_profile", profile)
            self.drive("i_desc_region", region)
            self.drive("i_desc_present", int(present))
            self.model.write(profile, region, present)
        else:
            profile = rng.randrange(self.profiles) if rng.random() < 0.95 else \
                rng.randrange(PROFILE_LIMIT)
            roll = rng.random()
            mask = 1 if roll < 0.9 else (0 if roll < 0.95 else rng.randrange(16))
            spill = rng.random() < 0.5
            self.drive("i_commit", 1)
            self.drive("i_commit_profile", profile)
            self.drive("i_commit_mask", mask)
            self.drive("i_commit_spill", int(spill))
            self.commit = Commit(self.cycle, profile, mask, spill)
            self.last_commit = self.cycle

    def check(self):
        observed = self.observed()
        self.check_commit(observed)
        self.check_regions(observed)
        self.check_keys(observed)


@cocotb.test()
async def test_reclaim_random(dut):
    """Regions are never freed under a key, and every retired region is freed in time."""
    bench = Bench(dut)
    await bench.start()

    # full key rate, then sparse keys with frequent commands, then a reset in traffic
    await bench.run(3000)
    bench.key_rate, bench.command_rate = 0.3, 0.6
    await bench.run(1500)
    bench.key_rate, bench.command_rate = 1.0, 0.3
    await bench.run(700)
    await bench.reset(2)
    await bench.run(2000)

    dut._log.info("keys %d, commits %d, reclaims %d, keys at the last read of a draining "
                  "region %d, slowest reclaim %d cycles, codes %s",
                  bench.count["keys"], bench.count["ok"], bench.count["reclaims"],
                  bench.count["held_at_last_read"], bench.slowest, sorted(bench.codes))
    expect(bench.count["ok"] >= 50, "too few successful commits")
    expect(bench.count["reclaims"] >= 20, "too few reclaims")
    expect(bench.count["held_at_last_read"] >= 10, "no reclaim waited for a key at the last read")
    expect(bench.slowest >= LAST_READ_STAGE - ROOT_STAGE, "no reclaim waited for a full drain")
    expect(bench.codes == set(CODES), f"commit codes seen {sorted(bench.codes)}")
