import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

import csr_model as m

COMMAND_SIGNALS = {
    "desc": (
        "desc_write_valid",
        (
            "desc_write_route",
            "desc_write_route_table",
            "desc_write_profile",
            "desc_write_tree",
            "desc_write_descriptor",
        ),
    ),
    "default": ("default_write_valid", ("default_write_profile", "default_write_action")),
    "fail": ("fail_write_valid", ("fail_write_action",)),
    "route_select": (
        "route_select_write_valid",
        (
            "route_select_write_profile",
            "route_select_write_ipv4_table",
            "route_select_write_ipv4_enable",
            "route_select_write_ipv6_table",
            "route_select_write_ipv6_enable",
        ),
    ),
    "next_hop": ("next_hop_write_valid", ("next_hop_write_profile", "next_hop_write_next_hop")),
    "fail_hop": ("fail_hop_write_valid", ("fail_hop_write_next_hop",)),
    "commit": (
        "commit_req_valid",
        (
            "commit_req_route",
            "commit_req_route_table",
            "commit_req_profile",
            "commit_req_tree_mask",
            "commit_req_spill",
        ),
    ),
    "bounds": (
        "bounds_write_valid",
        (
            "bounds_write_pipeline",
            "bounds_write_region",
            "bounds_write_mem",
            "bounds_write_bounds",
        ),
    ),
    "load": ("spill_load_valid", ("spill_load_entry", "spill_load_owner", "spill_load_data")),
    "disarm": ("spill_disarm_valid", ("spill_disarm_entry",)),
    "inject": (
        "inject",
        ("inject_arm", "inject_mem_id", "inject_two", "inject_pos0", "inject_pos1", "inject_lane"),
    ),
}

LOG_DEPTH = 8
METER_PROFILE_W = 113
METER_W = 32


class Stubs:
    """Stand-ins for the units behind the registers: the root, update, spill, ECC and
    statistics units."""

    def __init__(self, params, rng, lane_rng):
        self.params = params
        self.rng = rng
        # the lanes of error reports come from their own generator, so that the
        # other stimulus is the same for every lane count
        self.lane_rng = lane_rng
        self.region_bounds = {}
        self.region_states = {}
        self.spill_states = {}
        self.free = [rng.random() < 0.7 for _ in range(64)]
        self.commit_due = None
        self.bounds_due = None
        self.take_rate = 0.05
        self.log_rate = 0.05
        self.ecc_churn = True
        self.stats_busy_cycles = (1, 10)
        self.meter_ready_rate = 0.5
        self.meter_done_cycles = (1, 8)
        self.meter_error_rate = 0.2
        self.apply_ready_rate = 0.3
        self.reset()

    def reset(self):
        self.fail_action = m.ACTION_RESET
        self.default_staged = [m.ACTION_RESET] * 64
        self.fail_next_hop = 0
        self.route_select_staged = [(0, 0, 0, 0)] * 64
        self.next_hop_staged = [0] * 64
        self.commit_due = None
        self.bounds_due = None
        self.passes = 0
        self.armed = 0
        self.corr_last = (0, 0, 0, 0)
        self.log = []
        self.lost = 0
        self.snap_end = None
        self.snap_valid = 0
        self.snap_counts = (0, 0, 0)
        self.meter_done = None
        self.meter_passes = 0
        self.meter_clocks = [(0, 0)] * m.METER_PROFILES

    def meter_view(self):
        return {"passes": self.meter_passes, "clocks": list(self.meter_clocks)}

    def meter_take(self, cycle, op):
        """The meter takes a command and reports it done a few cycles later. A read
        of an uncorrectable row returns the full row, and a write or reset
        returns a row that the registers must ignore."""
        rng = self.rng
        low, high = self.meter_done_cycles
        uncorrectable = int(rng.random() < self.meter_error_rate)
        if op == m.METER_OP_READ and uncorrectable:
            row = (0, 0, 0)
        else:
            row = (rng.getrandbits(4), rng.getrandbits(32), rng.getrandbits(32))
        self.meter_done = (cycle + rng.randint(low, high), uncorrectable, row)

    def meter_churn(self):
        rng = self.rng
        if rng.random() < 0.05:
            self.meter_passes = (self.meter_passes + 1) & 0xFFFFFFFF
        self.meter_clocks = [
            (rng.getrandbits(32), rng.getrandbits(32)) if profile and rng.random() < 0.5 else clocks
            for profile, clocks in enumerate(self.meter_clocks)
        ]

    def ecc_view(self):
        return {
            "passes": self.passes,
            "armed": self.armed,
            "corr_last": self.corr_last,
            "log": list(self.log),
            "lost": self.lost,
        }

    def stats_view(self):
        packets, octets, flags = self.snap_counts
        return {
            "busy": int(self.snap_end is not None),
            "valid": self.snap_valid,
            "packets": packets,
            "bytes": octets,
            "flags": flags,
        }

    def start_snapshot(self, cycle):
        low, high = self.stats_busy_cycles
        self.snap_end = cycle + self.rng.randint(low, high)
        self.snap_valid = 0

    def stats_edge(self, cycle):
        """The snapshot ends at the edge after its last busy cycle."""
        if self.snap_end is not None and cycle >= self.snap_end:
            rng = self.rng
            self.snap_end = None
            self.snap_valid = 1
            self.snap_counts = (rng.getrandbits(32), rng.getrandbits(40), rng.getrandbits(2))

    def ecc_edge(self, pop):
        rng = self.rng
        if pop and self.log:
            self.log.pop(0)
        if not self.ecc_churn:
            return
        if self.armed and rng.random() < self.take_rate:
            self.armed = 0
        if rng.random() < self.log_rate:
            if len(self.log) < LOG_DEPTH:
                self.log.append((rng.getrandbits(1), rng.getrandbits(7), rng.getrandbits(16),
                                 self.lane_rng.getrandbits(1)))
            else:
                self.lost = min(self.lost + 1, 0xFFFF)
        if rng.random() < 0.05:
            self.corr_last = (1, rng.getrandbits(7), rng.getrandbits(16),
                              self.lane_rng.getrandbits(1))
        if rng.random() < 0.02:
            self.passes = (self.passes + 1) & 0xFFFFFFFF

    def region_bounds_of(self, key):
        if key not in self.region_bounds:
            self.region_bounds[key] = self.rng.getrandbits(32)
        return self.region_bounds[key]

    def region_state_of(self, key):
        if key not in self.region_states:
            self.region_states[key] = (self.rng.randrange(4), self.rng.getrandbits(16))
        return self.region_states[key][0]

    def region_pending_of(self, key):
        self.region_state_of(key)
        return self.region_states[key][1]

    def spill_state_of(self, entry):
        if entry not in self.spill_states:
            self.spill_states[entry] = self.rng.getrandbits(32)
        return self.spill_states[entry]

    def churn(self):
        rng = self.rng
        if rng.random() < 0.05 and self.region_states:
            key = rng.choice(list(self.region_states))
            self.region_states[key] = (rng.randrange(4), rng.getrandbits(16))
        if rng.random() < 0.05:
            self.spill_states[rng.randrange(64)] = rng.getrandbits(32)
        if rng.random() < 0.05:
            entry = rng.randrange(64)
            self.free[entry] = not self.free[entry]


class CsrBench:
    def __init__(self, dut, seed, bready=0.8, rready=0.8, event_rate=0.3):
        self.dut = dut
        self.rng = random.Random(seed)
        self.params = m.Params(
            profiles=int(dut.PROFILES.value),
            trees=int(dut.TREES.value),
            leaf_size=int(dut.LEAF_SIZE.value),
            rules=int(dut.RULES.value),
            spill=int(dut.SPILL.value),
            regions=int(dut.REGIONS.value),
            route_tables=int(dut.ROUTE_TABLES.value),
            lanes=int(dut.LANES.value),
        )
        self.model = m.CsrModel(self.params)
        self.stubs = Stubs(self.params, self.rng, random.Random(seed * 7919 + 1))
        self.cycle = 0
        self.rst_n = 0
        self.bready = bready
        self.rready = rready
        self.event_rate = event_rate
        self.commit_delay = (1, 6)
        self.write_queue = deque()
        self.read_queue = deque()
        self.reads_open = deque()
        self.read_results = []
        self.write_results = []
        self.writes_open = deque()
        self.current_write = None
        self.w_delay = 0
        self.ar_current = None
        self.snapshots = {}
        self.commit_b_cycles = []
        self.errors = []
        self.commands_seen = 0
        self.command_log = []
        self.handshake_cycles = []
        self.r_first = None
        self.status = {"init_done": 1, "update_idle": 1, "epoch": 0}
        self.quiet_events = False
        self.forced_events = None
        self.w_delays = [0, 0, 0, 1, 2]
        self.ar_rate = 0.8
        self.image_error_rate = 0.02
        self.ecc_event_rate = 0.02
        self.lost_counts = [1, 1, 2, 3, 130]
        self.pop_cycles = set()
        self.pop_due = set()
        self.pops = 0
        self.ue_reads = 0
        self.snap_cycles = []
        self.meter_takes = []
        self.meter_dones = []
        self.apply_cycles = []
        self.idle_inputs()
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())

    def idle_inputs(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in "awaddr awprot awvalid wdata wstrb wvalid bready araddr arprot arvalid rready".split():
            getattr(dut, "s_csr_" + name).value = 0
        for name in (
            "default_staged fail_action route_select_staged_ipv4_table "
            "route_select_staged_ipv4_enable route_select_staged_ipv6_table "
            "route_select_staged_ipv6_enable next_hop_staged fail_next_hop commit_rsp_valid commit_rsp_code bounds_done bounds_ok "
            "region_bounds region_state region_pending spill_load_ok spill_state init_done "
            "update_idle keys_accepted events image_error epoch scrub_passes inject_armed corrected "
            "corr_last_valid corr_last_mem_id corr_last_row corr_last_lane ue_head_valid "
            "ue_head_scrub ue_head_lane "
            "ue_head_mem_id ue_head_row ue_count ue_lost uncorrectable log_overflow lost_count "
            "snap_busy snap_valid snap_packets snap_bytes snap_flags stats_saturated "
            "meter_cmd_ready meter_done meter_uncorrectable meter_row_class meter_row_peak_finish "
            "meter_row_commit_finish meter_apply_ready meter_peak_clocks meter_commit_clocks "
            "meter_sweep_passes"
        ).split():
            getattr(dut, name).value = 0

    def check(self, condition, message):
        if not condition:
            self.errors.append(f"cycle {self.cycle}: {message}")
            if len(self.errors) > 20:
                raise AssertionError("\n".join(self.errors))

    # traffic
    def queue_write(self, address, data, strobe=0xF):
        record = {"address": address, "data": data, "strobe": strobe, "resp": None}
        self.write_queue.append(record)
        return record

    def queue_read(self, address):
        record = {"address": address, "data": None, "resp": None}
        self.read_queue.append(record)
        return record

    def idle(self):
        return (
            not self.write_queue
            and self.current_write is None
            and not self.writes_open
            and not self.read_queue
            and self.ar_current is None
            and not self.reads_open
        )

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=2000):
        for _ in range(limit):
            if self.idle():
                return
            await self.step()
        raise AssertionError("traffic did not drain")

    async def reset(self, cycles=4, busy=True):
        self.rst_n = 0
        for _ in range(cycles):
            await self.step(in_reset_busy=busy)
        self.rst_n = 1

    # one clock cycle, driven and checked at the falling edge
    async def step(self, in_reset_busy=False):
        dut = self.dut
        rng = self.rng
        model = self.model
        stubs = self.stubs
        await FallingEdge(dut.clk)
        self.cycle += 1
        cycle = self.cycle

        if self.rst_n:
            self.check_registered_outputs()

        # a bounds write lands in the cycle the update unit reports it done
        bounds_done, bounds_ok = 0, 0
        if stubs.bounds_due is not None and stubs.bounds_due[0] == cycle:
            bounds_done, bounds_ok = 1, stubs.bounds_due[1]
            if bounds_ok:
                stubs.region_bounds[stubs.bounds_due[2]] = stubs.bounds_due[3]
            stubs.bounds_due = None

        # stubs answer from the registered selections
        select = int(dut.default_select.value)
        dut.default_staged.value = stubs.default_staged[select]
        dut.fail_action.value = stubs.fail_action
        for name, value in zip(
            ("ipv4_table", "ipv4_enable", "ipv6_table", "ipv6_enable"),
            stubs.route_select_staged[select],
        ):
            getattr(dut, f"route_select_staged_{name}").value = value
        dut.next_hop_staged.value = stubs.next_hop_staged[select]
        dut.fail_next_hop.value = stubs.fail_next_hop
        key = (int(dut.region_pipeline.value), int(dut.region_index.value), int(dut.region_mem.value))
        dut.region_bounds.value = stubs.region_bounds_of(key)
        dut.region_state.value = stubs.region_state_of(key)
        dut.region_pending.value = stubs.region_pending_of(key)
        spill_select = int(dut.spill_select.value)
        dut.spill_state.value = stubs.spill_state_of(spill_select)
        entry = int(dut.spill_load_entry.value)
        owner = int(dut.spill_load_owner.value)
        load_ok = int(entry < self.params.spill and owner < self.params.profiles and stubs.free[entry])
        dut.spill_load_ok.value = load_ok

        commit_valid, commit_code = 0, 0
        if stubs.commit_due is not None and stubs.commit_due[0] == cycle:
            commit_valid, commit_code = 1, stubs.commit_due[1]
            stubs.commit_due = None
        dut.commit_rsp_valid.value = commit_valid
        dut.commit_rsp_code.value = commit_code
        dut.bounds_done.value = bounds_done
        dut.bounds_ok.value = bounds_ok

        # status and event sources
        if rng.random() < 0.02:
            self.status["init_done"] ^= 1
        if rng.random() < 0.05:
            self.status["update_idle"] ^= 1
        if rng.random() < 0.03:
            self.status["epoch"] = rng.getrandbits(8)
        for name, value in self.status.items():
            getattr(dut, name).value = value
        quiet = self.quiet_events
        lanes = self.params.lanes
        keys_accepted = sum(
            int(not quiet and rng.random() < self.event_rate) for _ in range(lanes)
        )
        events = 0 if quiet else sum(
            1 << bit for bit in range(m.EVENT_BITS * lanes) if rng.random() < self.event_rate / 2
        )
        image_error = int(not quiet and rng.random() < self.image_error_rate)
        if self.forced_events is not None:
            keys_accepted, events = self.forced_events
        dut.keys_accepted.value = keys_accepted
        dut.events.value = events
        dut.image_error.value = image_error

        # ecc and statistics units
        ecc = stubs.ecc_view()
        stats = stubs.stats_view()
        dut.scrub_passes.value = ecc["passes"]
        dut.inject_armed.value = ecc["armed"]
        (dut.corr_last_valid.value, dut.corr_last_mem_id.value, dut.corr_last_row.value,
         dut.corr_last_lane.value) = ecc["corr_last"]
        head = ecc["log"][0] if ecc["log"] else (0, 0, 0, 0)
        dut.ue_head_valid.value = int(bool(ecc["log"]))
        (dut.ue_head_scrub.value, dut.ue_head_mem_id.value, dut.ue_head_row.value,
         dut.ue_head_lane.value) = head
        dut.ue_count.value = len(ecc["log"])
        dut.ue_lost.value = ecc["lost"]
        dut.snap_busy.value = stats["busy"]
        dut.snap_valid.value = stats["valid"]
        dut.snap_packets.value = stats["packets"]
        dut.snap_bytes.value = stats["bytes"]
        dut.snap_flags.value = stats["flags"]
        rate = 0 if quiet else self.ecc_event_rate
        corrected = int(rng.random() < rate)
        uncorrectable = int(rng.random() < rate)
        log_overflow = int(rng.random() < rate)
        stats_saturated = int(rng.random() < rate)
        lost_count = rng.choice(self.lost_counts) if rng.random() < rate else 0
        dut.corrected.value = corrected
        dut.uncorrectable.value = uncorrectable
        dut.log_overflow.value = log_overflow
        dut.stats_saturated.value = stats_saturated
        dut.lost_count.value = lost_count

        # meter unit
        meter_ready = int(rng.random() < stubs.meter_ready_rate)
        apply_ready = int(rng.random() < stubs.apply_ready_rate)
        meter_done, meter_uncorrectable, meter_row = 0, 0, (0, 0, 0)
        if stubs.meter_done is not None and stubs.meter_done[0] == cycle:
            _, meter_uncorrectable, meter_row = stubs.meter_done
            meter_done = 1
            stubs.meter_done = None
            self.meter_dones.append(cycle)
        meter = stubs.meter_view()
        dut.meter_cmd_ready.value = meter_ready
        dut.meter_apply_ready.value = apply_ready
        dut.meter_done.value = meter_done
        dut.meter_uncorrectable.value = meter_uncorrectable
        (dut.meter_row_class.value, dut.meter_row_peak_finish.value,
         dut.meter_row_commit_finish.value) = meter_row
        dut.meter_sweep_passes.value = meter["passes"]
        dut.meter_peak_clocks.value = sum(
            peak << (METER_W * profile) for profile, (peak, _) in enumerate(meter["clocks"])
        )
        dut.meter_commit_clocks.value = sum(
            commit << (METER_W * profile) for profile, (_, commit) in enumerate(meter["clocks"])
        )

        # master: address and data together, or data a little late
        if self.current_write is None and self.write_queue:
            self.current_write = self.write_queue.popleft()
            self.w_delay = rng.choice(self.w_delays)
        write = self.current_write
        awvalid = int(write is not None)
        wvalid = int(write is not None and self.w_delay == 0)
        if write is not None and self.w_delay:
            self.w_delay -= 1
        dut.s_csr_awvalid.value = awvalid
        dut.s_csr_wvalid.value = wvalid
        dut.s_csr_awaddr.value = write["address"] if write else 0
        dut.s_csr_wdata.value = write["data"] if write else 0
        dut.s_csr_wstrb.value = write["strobe"] if write else 0
        dut.s_csr_awprot.value = rng.randrange(8)
        bready = int(rng.random() < self.bready)
        dut.s_csr_bready.value = bready

        if self.ar_current is None and self.read_queue and rng.random() < self.ar_rate:
            self.ar_current = self.read_queue.popleft()
        arvalid = int(self.ar_current is not None)
        dut.s_csr_arvalid.value = arvalid
        dut.s_csr_araddr.value = self.ar_current["address"] if self.ar_current else 0
        dut.s_csr_arprot.value = rng.randrange(8)
        rready = int(rng.random() < self.rready)
        dut.s_csr_rready.value = rready
        if in_reset_busy:
            dut.s_csr_awvalid.value = 1
            dut.s_csr_wvalid.value = 1
            dut.s_csr_arvalid.value = 1
            dut.s_csr_bready.value = 1
            dut.s_csr_rready.value = 1
        dut.rst_n.value = self.rst_n

        inputs = {
            "rst_n": self.rst_n,
            "commit_rsp_valid": commit_valid,
            "commit_rsp_code": commit_code,
            "bounds_done": bounds_done,
            "bounds_ok": bounds_ok,
            "spill_load_ok": load_ok,
            "bready": bready,
            "image_error": image_error,
            "keys_accepted": keys_accepted,
            "events": events,
            "corrected": corrected,
            "uncorrectable": uncorrectable,
            "log_overflow": log_overflow,
            "stats_saturated": stats_saturated,
            "lost_count": lost_count,
            "snap_busy": stats["busy"],
            "meter_cmd_ready": meter_ready,
            "meter_done": meter_done,
            "meter_uncorrectable": meter_uncorrectable,
            "meter_row": meter_row,
            "meter_apply_ready": apply_ready,
            **self.status,
        }
        snap = model.snapshot(stubs, inputs)
        self.snapshots[cycle] = snap
        self.snapshots.pop(cycle - 8, None)

        await ReadOnly()
        awready = int(dut.s_csr_awready.value)
        wready = int(dut.s_csr_wready.value)
        arready = int(dut.s_csr_arready.value)
        bvalid = int(dut.s_csr_bvalid.value)
        bresp = int(dut.s_csr_bresp.value)
        rvalid = int(dut.s_csr_rvalid.value)
        pop = int(dut.ue_pop.value)
        snap = int(dut.snap.value)
        snap_rule = int(dut.snap_rule.value)

        handshake = None
        if not self.rst_n:
            self.check(
                not (awready or wready or arready or bvalid or rvalid),
                "handshake signal high in reset",
            )
        else:
            # the snapshot command waits for the statistics unit to be free
            due = model.snap_due(stats["busy"])
            self.check(snap == int(due is not None), f"snap {snap}, expected {int(due is not None)}")
            if snap and due is not None:
                self.check(snap_rule == due, f"snapshot of rule {snap_rule}, expected {due}")
                self.snap_cycles.append(cycle)
            if pop:
                self.pop_cycles.add(cycle)
                self.pops += 1
            self.check_meter_outputs(meter_ready, apply_ready)
            expect_ready = int(awvalid and wvalid and model.write_slot_free(bready))
            self.check(awready == expect_ready, f"awready {awready}, expected {expect_ready}")
            self.check(wready == awready, "wready differs from awready")
            expect_b = model.b_offer(commit_valid, commit_code)
            self.check(bvalid == int(expect_b[0]), f"bvalid {bvalid}, expected {int(expect_b[0])}")
            if bvalid and expect_b[0]:
                self.check(bresp == expect_b[1], f"bresp {bresp}, expected {expect_b[1]}")
            if bvalid and commit_valid:
                self.commit_b_cycles.append(cycle)
                opened = self.writes_open[0]
                self.check(cycle - opened["cycle"] <= 8, "commit response later than 8 cycles")
            if awready and awvalid and wvalid:
                handshake = (write["address"], write["data"], write["strobe"])
                write["cycle"] = cycle
                self.writes_open.append(write)
                self.handshake_cycles.append(cycle)
                self.current_write = None
            if bvalid and bready:
                self.check(self.writes_open, "B with no write outstanding")
                if self.writes_open:
                    done = self.writes_open.popleft()
                    done["resp"] = bresp
                    self.write_results.append(done)
            if arvalid and arready:
                self.ar_current["cycle"] = cycle
                if m.decode(self.ar_current["address"])[0] == m.UE_LOG:
                    self.pop_due.add(cycle + 1)
                self.reads_open.append(self.ar_current)
                self.ar_current = None
            if rvalid:
                self.check(self.reads_open, "R with no read outstanding")
                if self.reads_open:
                    read = self.reads_open[0]
                    if "first" not in read:
                        read["first"] = cycle
                    if rready:
                        self.reads_open.popleft()
                        self.read_results.append(read)

        if self.rst_n and not in_reset_busy:
            self.stub_edge(commit_valid)
            stubs.meter_churn()
            if snap:
                stubs.start_snapshot(cycle)
            else:
                stubs.stats_edge(cycle)
            stubs.ecc_edge(pop)
        elif not self.rst_n:
            stubs.reset()
            self.writes_open.clear()
            self.reads_open.clear()
            self.current_write = None
            self.ar_current = None
        model.edge(cycle, inputs, handshake)
        stubs.churn()

    def check_registered_outputs(self):
        dut = self.dut
        cycle = self.cycle
        model = self.model

        # commands against the model's schedule
        expected = model.commands.pop(cycle, None)
        seen = []
        for kind, (valid, names) in COMMAND_SIGNALS.items():
            if int(getattr(dut, valid).value):
                seen.append(m.Command(kind, tuple(int(getattr(dut, n).value) for n in names)))
        if expected is None:
            self.check(not seen, f"unexpected command {[str(c) for c in seen]}")
        else:
            self.check(
                len(seen) == 1 and seen[0] == expected,
                f"command {[str(c) for c in seen]}, expected {expected}",
            )
        self.commands_seen += len(seen)
        self.command_log.extend(seen)
        self.observed_commands = seen

        # staged meter profiles and the sweep enable, as the registers hold them
        profiles = int(dut.meter_profiles.value)
        for profile in range(m.METER_PROFILES):
            word = profiles >> (METER_PROFILE_W * profile)
            got = []
            position = 0
            for mask in m.METER_MASKS:
                got.append(word >> position & mask)
                position += mask.bit_length()
            want = model.registers["meter_profiles"][profile]
            self.check(got == want, f"meter profile {profile}: {got}, expected {want}")
        sweep = int(dut.meter_sweep_enable.value)
        self.check(sweep == model.registers["meter_sweep"], f"meter sweep enable {sweep}")

        # interrupt follows the visible registers
        self.check(int(dut.irq.value) == model.irq(), f"irq {int(dut.irq.value)}, expected {model.irq()}")

        # read data against the state sampled in the cycle after the address
        # handshake; a log read pops the log in exactly that cycle
        for read in self.reads_open:
            if read["cycle"] == cycle - 2:
                read["snap"] = self.snapshots.get(cycle - 1)
        if int(dut.s_csr_rvalid.value) and self.reads_open:
            read = self.reads_open[0]
            if "first" not in read:
                self.ue_reads += int(m.decode(read["address"])[0] == m.UE_LOG)
                self.check(cycle - read["cycle"] >= 3, "read data earlier than three cycles")
                snap = read.get("snap")
                data, resp = model.read(read["address"], snap)
                got = (int(dut.s_csr_rdata.value), int(dut.s_csr_rresp.value))
                self.check(
                    got == (data, resp),
                    f"read {read['address']:#06x}: got {got[0]:#x}/{got[1]}, expected {data:#x}/{resp}",
                )
                read["data"], read["resp"] = got
        popped = (cycle - 1) in self.pop_cycles
        due = (cycle - 1) in self.pop_due
        self.pop_due.discard(cycle - 1)
        self.check(popped == due, f"log pop {int(popped)}, log read {int(due)}")

    def check_meter_outputs(self, meter_ready, apply_ready):
        """The meter command and the apply pulse in this cycle, against the model."""
        dut = self.dut
        cycle = self.cycle
        offer = self.model.meter_offer(cycle)
        valid = int(dut.meter_cmd_valid.value)
        self.check(valid == int(offer is not None), f"meter command valid {valid}, expected {offer}")
        if valid and offer is not None:
            got = tuple(
                int(getattr(dut, f"meter_cmd_{name}").value)
                for name in ("op", "rule_id", "class", "peak_finish", "commit_finish")
            )
            self.check(got == offer, f"meter command {got}, expected {offer}")
            if meter_ready:
                self.stubs.meter_take(cycle, offer[0])
                self.meter_takes.append((cycle, offer))
                self.commands_seen += 1
        apply = int(dut.meter_apply.value)
        expect = int(self.model.apply_due(cycle, apply_ready))
        self.check(apply == expect, f"meter apply {apply}, expected {expect}")
        if apply:
            self.apply_cycles.append(cycle)
            self.commands_seen += 1

    def stub_edge(self, commit_valid):
        """The stubs act on the commands seen in this cycle."""
        stubs = self.stubs
        rng = self.rng
        cycle = self.cycle
        for command in getattr(self, "observed_commands", []):
            if command.kind == "default":
                profile, action = command.fields
                stubs.default_staged[profile] = action
            elif command.kind == "fail":
                stubs.fail_action = command.fields[0]
            elif command.kind == "route_select":
                profile = command.fields[0]
                stubs.route_select_staged[profile] = command.fields[1:]
            elif command.kind == "next_hop":
                profile, next_hop = command.fields
                stubs.next_hop_staged[profile] = next_hop
            elif command.kind == "fail_hop":
                stubs.fail_next_hop = command.fields[0]
            elif command.kind == "commit":
                low, high = self.commit_delay
                code = 0 if rng.random() < 0.6 else rng.randrange(1, 8)
                stubs.commit_due = (cycle + rng.randint(low, high), code)
            elif command.kind == "bounds":
                pipeline, region, mem, bounds = command.fields
                ok = int(rng.random() < 0.7)
                stubs.bounds_due = (cycle + 1 + rng.randrange(5), ok, (pipeline, region, mem), bounds)
            elif command.kind == "inject":
                stubs.armed = command.fields[0]
        self.observed_commands = []

    def finish(self):
        assert not self.errors, "\n".join(self.errors)


def all_offsets(params):
    offsets = sorted(m.SINGLE)
    offsets += [m.SPILL_STAGE + 4 * i for i in range(m.STAGE_WORDS)]
    offsets += [m.DEFAULT_ACTION + 4 * p for p in range(64)]
    offsets += [m.ROUTE_SELECT + 4 * p for p in range(64)]
    offsets += [m.DEFAULT_NEXT_HOP + 4 * p for p in range(64)]
    offsets += [m.COUNTERS + 4 * i for i in range(16)]
    offsets += [m.SCRUB_CONTROL + 4 * i for i in range(16)]
    offsets += [m.STATS_CMD + 4 * i for i in range(8)]
    offsets += [m.METER_CMD + 4 * i for i in range(8)]
    offsets += [m.METER_PROFILE + 4 * i for i in range(m.METER_PROFILES * 8)]
    return sorted(set(offsets))


def random_table(bench):
    """A table number, now and then one at or above ROUTE_TABLES."""
    rng = bench.rng
    if rng.random() < 0.2:
        return rng.randrange(16)
    return rng.randrange(bench.params.route_tables)


def random_route_select(bench):
    rng = bench.rng
    data = random_table(bench) | random_table(bench) << 8
    data |= int(rng.random() < 0.6) << 7 | int(rng.random() < 0.6) << 15
    if rng.random() < 0.2:
        data |= rng.getrandbits(32) & ~0x8F8F
    return data


def random_write(bench):
    rng = bench.rng
    p = bench.params
    choice = rng.random()
    if choice < 0.05:
        address = rng.randrange(0, 0x10000, 4)
    elif choice < 0.1:
        address = rng.choice(all_offsets(p)) + rng.randrange(4)
    else:
        address = rng.choice(
            [
                m.INT_STATUS, m.INT_ENABLE, m.FAIL_ACTION, m.COMMIT, m.DESC_DATA0, m.DESC_DATA1,
                m.DESC_WRITE, m.REGION_SELECT, m.REGION_BOUNDS, m.SPILL_LOAD, m.SPILL_DISARM,
                m.SPILL_SELECT, m.ID, m.COUNTERS, m.REGION_STATE,
                m.SPILL_STAGE + 4 * rng.randrange(16), m.DEFAULT_ACTION + 4 * rng.randrange(64),
                m.SCRUB_CONTROL, m.INJECT, m.INJECT_POS, m.STATS_CMD, m.UE_LOG, m.STATS_STATUS,
                m.FAIL_NEXT_HOP, m.ROUTE_SELECT + 4 * rng.randrange(64),
                m.DEFAULT_NEXT_HOP + 4 * rng.randrange(64), m.METER_CMD, m.METER_CLASS,
                m.METER_PEAK_FINISH, m.METER_COMMIT_FINISH, m.METER_APPLY, m.METER_CONTROL,
                m.METER_SWEEP, m.METER_PROFILE + 4 * rng.randrange(m.METER_PROFILES * 8),
            ]
        )
    if address == m.DESC_WRITE or address == m.COMMIT:
        data = rng.randrange(64) if rng.random() < 0.5 else rng.randrange(p.profiles)
        data |= rng.randrange(4) << 8 if address == m.DESC_WRITE else rng.randrange(16) << 8
        data |= rng.randrange(2) << 16
        if rng.random() < 0.3:
            data |= m.ROUTE_FORM | random_table(bench) << m.ROUTE_TABLE_LSB
            data |= rng.getrandbits(8) << 16
    elif m.ROUTE_SELECT <= address < m.ROUTE_SELECT + 0x100:
        data = random_route_select(bench)
    elif address == m.REGION_SELECT:
        data = rng.randrange(p.regions + 2) | rng.randrange(4) << 8 | rng.randrange(11) << 12
    elif address in (m.SPILL_LOAD, m.SPILL_DISARM):
        data = rng.randrange(64) | rng.randrange(p.profiles + 2) << 8
    elif address == m.STATS_CMD:
        data = rng.randrange(p.rules) if rng.random() < 0.8 else rng.getrandbits(32)
    elif address == m.METER_CMD:
        data = rng.randrange(p.rules) if rng.random() < 0.8 else rng.getrandbits(15)
        data |= rng.randrange(4) << 16
    else:
        data = rng.getrandbits(32)
    strobe = 0xF if rng.random() < 0.93 else rng.randrange(15)
    bench.queue_write(address, data, strobe)


def random_read(bench):
    rng = bench.rng
    if rng.random() < 0.1:
        address = rng.randrange(0, 0x10000)
    else:
        address = rng.choice(all_offsets(bench.params))
    bench.queue_read(address)


async def start(dut, seed, **options):
    bench = CsrBench(dut, seed, **options)
    await bench.reset()
    return bench


@cocotb.test()
async def reset_values(dut):
    bench = await start(dut, 1, event_rate=0.0)
    bench.quiet_events = True
    bench.stubs.ecc_churn = False
    for address in all_offsets(bench.params) + [0x3FC, 0x0418, 0xFFFC, 0x0301]:
        bench.queue_read(address)
    await bench.drain()
    bench.finish()
    assert len(bench.read_results) == len(all_offsets(bench.params)) + 4
    by_address = {r["address"]: r for r in bench.read_results}
    assert by_address[m.ID]["data"] == m.ID_VALUE
    assert by_address[m.FAIL_ACTION]["data"] == m.ACTION_RESET
    assert by_address[m.INT_ENABLE]["data"] == 0
    assert by_address[m.COUNTERS + 4 * 7]["resp"] == m.OKAY
    assert by_address[m.COUNTERS + 4 * 10]["resp"] == m.OKAY
    assert by_address[m.COUNTERS + 4 * 12]["resp"] == m.OKAY
    for index in (13, 14, 15):
        assert by_address[m.COUNTERS + 4 * index]["resp"] == m.OKAY
    assert by_address[m.CONFIG1]["data"] >> 25 & 0x1F == bench.params.route_tables
    assert by_address[m.CONFIG1]["data"] >> m.CONFIG1_LANES_LSB == bench.params.lanes - 1
    assert (by_address[m.FAIL_NEXT_HOP]["data"], by_address[m.FAIL_NEXT_HOP]["resp"]) == (0, m.OKAY)
    for profile in range(64):
        for base in (m.ROUTE_SELECT, m.DEFAULT_NEXT_HOP):
            read = by_address[base + 4 * profile]
            expect = m.OKAY if profile < bench.params.profiles else m.SLVERR
            assert (read["data"], read["resp"]) == (0, expect), (hex(base), profile, read)
    assert by_address[m.COMMIT]["resp"] == m.SLVERR
    assert by_address[m.STATS_CMD]["resp"] == m.SLVERR
    assert by_address[0x0308]["resp"] == m.DECERR
    for address in (m.SCRUB_CONTROL, m.SCRUB_PASSES, m.INJECT, m.INJECT_POS, m.CORR_LAST,
                    m.UE_LOG, m.UE_LOG_STATUS, m.STATS_STATUS, m.STATS_PACKETS, m.STATS_FLAGS):
        assert by_address[address]["resp"] == m.OKAY, hex(address)
        assert by_address[address]["data"] == 0, hex(address)


@cocotb.test()
async def write_refusals(dut):
    bench = await start(dut, 2)
    p = bench.params
    writes = [
        bench.queue_write(m.ID, 1),
        bench.queue_write(m.COUNTERS, 1),
        bench.queue_write(m.METER_PROFILE + 4, 1),
        bench.queue_write(0x0308, 1),
        bench.queue_write(m.SPILL_SELECT, 5, strobe=0x7),
        bench.queue_write(m.DESC_WRITE, p.profiles),
        bench.queue_write(m.SPILL_DISARM, 63 if p.spill < 64 else 0),
        bench.queue_write(m.DEFAULT_ACTION + 4 * 63, 1),
        bench.queue_write(m.REGION_SELECT, 10 << 12),
        bench.queue_write(m.REGION_BOUNDS, 0x00100000),
        bench.queue_write(m.COUNTERS + 4 * 7, 1),
        bench.queue_write(m.UE_LOG, 1),
        bench.queue_write(m.STATS_PACKETS, 1),
        bench.queue_write(m.INJECT, 1 << 31 | 5, strobe=0xE),
        bench.queue_write(m.STATS_CMD, p.rules if p.rules <= m.RULE_ID_MASK else 1 << 15),
    ]
    for _ in writes:
        await bench.drain()
        bench.queue_read(m.SPILL_SELECT)
    await bench.drain()
    bench.finish()
    responses = [w["resp"] for w in writes]
    assert responses[:5] == [m.SLVERR, m.SLVERR, m.DECERR, m.DECERR, m.SLVERR], responses
    assert responses[9:14] == [m.SLVERR] * 5, responses
    assert responses[14] == (m.SLVERR if p.rules <= m.RULE_ID_MASK else m.OKAY), responses
    assert all(r["data"] == 0 for r in bench.read_results)
    assert (bench.snap_cycles == []) == (p.rules <= m.RULE_ID_MASK), bench.snap_cycles


@cocotb.test()
async def commit_timing(dut):
    bench = await start(dut, 3, bready=1.0)
    for delay in range(1, 7):
        bench.commit_delay = (delay, delay)
        for _ in range(4):
            bench.queue_write(m.COMMIT, bench.rng.getrandbits(17))
            bench.queue_write(m.DESC_WRITE, 0)
            bench.queue_write(m.FAIL_ACTION, bench.rng.getrandbits(29))
            bench.queue_read(m.COMMIT_STATUS)
        await bench.drain()
    bench.bready = 0.3
    bench.commit_delay = (1, 6)
    for _ in range(40):
        bench.queue_write(m.COMMIT, bench.rng.getrandbits(17))
        bench.queue_write(m.DEFAULT_ACTION, bench.rng.getrandbits(29))
    bench.queue_read(m.COMMIT_STATUS)
    bench.queue_read(m.COUNTERS + 4 * m.COUNT_COMMIT_REFUSALS)
    await bench.drain()
    await bench.run(4)
    bench.finish()
    assert len(bench.commit_b_cycles) == 64
    # the write after a commit is taken no earlier than the cycle after its response
    for b_cycle in bench.commit_b_cycles:
        assert b_cycle not in bench.handshake_cycles


@cocotb.test()
async def back_to_back(dut):
    bench = await start(dut, 4, bready=1.0, rready=1.0)
    bench.w_delays = [0]
    bench.ar_rate = 1.0
    for word in range(m.STAGE_WORDS):
        bench.queue_write(m.SPILL_STAGE + 4 * word, bench.rng.getrandbits(32))
    for _ in range(3):
        await bench.step()
    await bench.drain()
    first = bench.handshake_cycles[0]
    assert bench.handshake_cycles == list(range(first, first + m.STAGE_WORDS)), bench.handshake_cycles
    reads = [bench.queue_read(m.SPILL_STAGE + 4 * word) for word in range(m.STAGE_WORDS)]
    await bench.drain()
    bench.finish()
    data = [r["data"] for r in reads]
    assert data == [w["data"] for w in bench.write_results], data


@cocotb.test()
async def spill_load_path(dut):
    bench = await start(dut, 5)
    p = bench.params
    for _ in range(30):
        for word in range(m.STAGE_WORDS):
            bench.queue_write(m.SPILL_STAGE + 4 * word, bench.rng.getrandbits(32))
        entry = bench.rng.randrange(64)
        bench.queue_write(m.SPILL_LOAD, entry | bench.rng.randrange(p.profiles + 1) << 8)
        bench.queue_write(m.SPILL_SELECT, entry)
        bench.queue_read(m.SPILL_STATE)
        bench.queue_write(m.SPILL_DISARM, entry)
    await bench.drain()
    bench.finish()
    loads = [w for w in bench.write_results if w["address"] == m.SPILL_LOAD]
    assert len(loads) == 30
    assert {w["resp"] for w in loads} <= {m.OKAY, m.SLVERR}


@cocotb.test()
async def region_bounds(dut):
    bench = await start(dut, 6)
    p = bench.params
    for _ in range(60):
        selection = bench.rng.randrange(p.regions + 1) | bench.rng.randrange(4) << 8
        selection |= bench.rng.randrange(11) << 12
        bench.queue_write(m.REGION_SELECT, selection)
        bench.queue_write(m.REGION_BOUNDS, bench.rng.getrandbits(32))
        bench.queue_read(m.REGION_BOUNDS)
        bench.queue_read(m.REGION_STATE)
    await bench.drain()
    bench.finish()
    bounds = [w for w in bench.write_results if w["address"] == m.REGION_BOUNDS]
    assert {w["resp"] for w in bounds} == {m.OKAY, m.SLVERR}


@cocotb.test()
async def interrupts_and_counters(dut):
    bench = await start(dut, 7, event_rate=0.5)
    bench.queue_write(m.INT_ENABLE, 0xFFFFFFFF)
    for _ in range(60):
        bench.image_error_rate = bench.rng.choice([0.0, 0.02, 0.5])
        await bench.run(bench.rng.randrange(20))
        bench.ecc_event_rate = bench.rng.choice([0.0, 0.02, 0.3])
        bench.queue_write(m.INT_STATUS, bench.rng.getrandbits(5))
        bench.queue_read(m.INT_STATUS)
        bench.queue_read(m.COUNTERS + 4 * bench.rng.choice(m.MAPPED_COUNTERS))
        if bench.rng.random() < 0.2:
            bench.queue_write(m.INT_ENABLE, bench.rng.getrandbits(32))
        if bench.rng.random() < 0.3:
            bench.queue_write(m.COMMIT, bench.rng.getrandbits(17))
    await bench.drain()
    bench.quiet_events = True
    await bench.run(4)
    for index in m.MAPPED_COUNTERS:
        bench.queue_read(m.COUNTERS + 4 * index)
    await bench.drain()
    bench.finish()
    counts = [r["data"] for r in bench.read_results[-len(m.MAPPED_COUNTERS):]]
    assert counts[0] > 100 and counts[m.COUNT_COMMIT_REFUSALS] > 0, counts
    assert counts[m.COUNT_ROUTE_HITS] > 0 and counts[m.COUNT_ROUTE_MISSES] > 0, counts
    assert all(counts[index] > 0 for index in (m.COUNT_GREEN, m.COUNT_YELLOW, m.COUNT_RED)), counts
    assert counts[m.COUNT_CORRECTED] > 0, counts
    # several reports lost in one cycle count one each
    assert counts[m.COUNT_LOST_REPORTS] > 130, counts


@cocotb.test()
async def random_traffic(dut):
    bench = await start(dut, 8)
    for block in range(30):
        bench.bready = bench.rng.choice([0.2, 0.7, 1.0])
        bench.rready = bench.rng.choice([0.2, 0.7, 1.0])
        for _ in range(40):
            if bench.rng.random() < 0.6:
                random_write(bench)
            else:
                random_read(bench)
        await bench.drain()
    bench.finish()
    assert len(bench.write_results) > 600
    assert bench.commands_seen > 100


@cocotb.test()
async def reset_in_traffic(dut):
    bench = await start(dut, 9)
    firsts = []
    for round_index in range(6):
        for _ in range(60):
            if bench.rng.random() < 0.6:
                random_write(bench)
            else:
                random_read(bench)
        await bench.run(bench.rng.randrange(5, 60))
        bench.write_queue.clear()
        bench.read_queue.clear()
        await bench.reset(cycles=bench.rng.randrange(1, 4))
        # an access in the first cycle after reset
        bench.w_delays = [0]
        bench.ar_rate = 1.0
        bench.queue_write(m.SPILL_SELECT, 7)
        firsts.append(bench.queue_read(m.ID))
        await bench.step()
        assert bench.handshake_cycles[-1] == bench.cycle, "write not taken right after reset"
        assert bench.reads_open and bench.reads_open[-1]["cycle"] == bench.cycle
        bench.w_delays = [0, 0, 0, 1, 2]
        bench.ar_rate = 0.8
        await bench.drain()
    bench.finish()
    assert len(firsts) == 6 and all(r["data"] == m.ID_VALUE for r in firsts)


@cocotb.test()
async def refusal_count_saturates(dut):
    bench = await start(dut, 10, bready=1.0)
    # preset the count near its limit in the design and the model alike
    await bench.step()
    await Timer(1, unit="ns")
    dut.u_csr.commit_refusals_r.value = 0xFFFD
    bench.model.registers["commit_refusals"] = 0xFFFD
    commits = [bench.queue_write(m.COMMIT, bench.rng.getrandbits(17)) for _ in range(12)]
    await bench.drain()
    bench.queue_read(m.COMMIT_STATUS)
    await bench.drain()
    bench.finish()
    refused = sum(w["resp"] == m.SLVERR for w in commits)
    assert refused >= 3, refused
    assert bench.read_results[-1]["data"] >> 16 == 0xFFFF


@cocotb.test()
async def ecc_registers(dut):
    bench = await start(dut, 11)
    rng = bench.rng
    for _ in range(80):
        choice = rng.random()
        if choice < 0.2:
            bench.queue_write(m.SCRUB_CONTROL, rng.getrandbits(32))
            bench.queue_read(m.SCRUB_CONTROL)
        elif choice < 0.5:
            bench.queue_write(m.INJECT_POS, rng.getrandbits(32))
            bench.queue_write(m.INJECT, rng.getrandbits(32))
            bench.queue_read(m.INJECT)
            bench.queue_read(m.INJECT_POS)
        else:
            for _ in range(rng.randrange(1, 10)):
                bench.queue_read(m.UE_LOG)
            bench.queue_read(m.UE_LOG_STATUS)
            bench.queue_read(m.CORR_LAST)
            bench.queue_read(m.SCRUB_PASSES)
        if rng.random() < 0.3:
            await bench.drain()
    await bench.drain()
    # a full log drains one entry a read, then reads zero
    bench.stubs.log_rate = 0.0
    bench.stubs.log = [(1, 0x40, 7, 1)] * LOG_DEPTH
    reads = [bench.queue_read(m.UE_LOG) for _ in range(LOG_DEPTH + 2)]
    await bench.drain()
    bench.finish()
    lane = int(bench.params.lanes > 1) << m.ERR_LANE_BIT
    entry = 1 << 31 | 1 << 30 | lane | 0x40 << 16 | 7
    assert [r["data"] for r in reads] == [entry] * LOG_DEPTH + [0, 0]
    assert bench.pops == bench.ue_reads and bench.pops > 100, (bench.pops, bench.ue_reads)
    injects = [w for w in bench.write_results if w["address"] == m.INJECT]
    assert len(injects) > 10 and all(w["resp"] == m.OKAY for w in injects)


@cocotb.test()
async def stats_snapshots(dut):
    bench = await start(dut, 12)
    rng = bench.rng
    p = bench.params
    for block in range(20):
        bench.stubs.stats_busy_cycles = rng.choice([(1, 2), (1, 10), (8, 20)])
        bench.w_delays = rng.choice([[0], [0, 0, 0, 1, 2]])
        bench.bready = rng.choice([0.3, 1.0])
        for _ in range(rng.randrange(1, 6)):
            bench.queue_write(m.STATS_CMD, rng.randrange(p.rules))
            if rng.random() < 0.5:
                bench.queue_write(m.FAIL_ACTION, rng.getrandbits(29))
        for address in (m.STATS_STATUS, m.STATS_PACKETS, m.STATS_BYTES_LO, m.STATS_BYTES_HI,
                        m.STATS_FLAGS):
            bench.queue_read(address)
        await bench.drain()
        await bench.run(rng.randrange(25))
        for address in (m.STATS_STATUS, m.STATS_PACKETS, m.STATS_BYTES_LO, m.STATS_BYTES_HI,
                        m.STATS_FLAGS):
            bench.queue_read(address)
        await bench.drain()
    bench.finish()
    commands = [w for w in bench.write_results if w["address"] == m.STATS_CMD]
    assert len(commands) == len(bench.snap_cycles) and all(w["resp"] == m.OKAY for w in commands)
    # some commands found the unit busy and were held
    held = sum(1 for w, snap in zip(commands, bench.snap_cycles) if snap > w["cycle"] + 1)
    assert held > 5, held
    statuses = [r["data"] for r in bench.read_results if r["address"] == m.STATS_STATUS]
    assert 2 in statuses and any(s & 1 for s in statuses), statuses


@cocotb.test()
async def route_registers(dut):
    bench = await start(dut, 13)
    rng = bench.rng
    p = bench.params
    tables = p.route_tables

    # every profile index, with staged values read back
    for profile in range(64):
        bench.queue_write(m.ROUTE_SELECT + 4 * profile, random_route_select(bench))
        bench.queue_write(m.DEFAULT_NEXT_HOP + 4 * profile, rng.getrandbits(32))
        bench.queue_read(m.ROUTE_SELECT + 4 * profile)
        bench.queue_read(m.DEFAULT_NEXT_HOP + 4 * profile)
    await bench.drain()

    # every table number in each family, enabled and disabled
    selects = []
    for table in range(16):
        for shift in (0, 8):
            for enable in (0, 1):
                data = (table | enable << 7) << shift
                selects.append((table, enable, bench.queue_write(m.ROUTE_SELECT, data)))
                bench.queue_read(m.ROUTE_SELECT)

    # route forms of DESC_WRITE and COMMIT, with the other bits set at random
    descs = []
    for table in range(16):
        bench.queue_write(m.DESC_DATA0, rng.getrandbits(32))
        bench.queue_write(m.DESC_DATA1, rng.getrandbits(32))
        word = m.ROUTE_FORM | table << m.ROUTE_TABLE_LSB | rng.getrandbits(24)
        descs.append((table, bench.queue_write(m.DESC_WRITE, word)))
        bench.queue_write(m.COMMIT, m.ROUTE_FORM | table << m.ROUTE_TABLE_LSB | rng.getrandbits(24))

    # fail next hop written back to back and read between
    bench.w_delays = [0]
    for _ in range(8):
        bench.queue_write(m.FAIL_NEXT_HOP, rng.getrandbits(32))
        bench.queue_read(m.FAIL_NEXT_HOP)
    bench.queue_read(m.CONFIG1)
    await bench.drain()
    bench.finish()

    for table, enable, write in selects:
        expect = m.SLVERR if enable and table >= tables else m.OKAY
        assert write["resp"] == expect, (table, enable, write)
    for table, write in descs:
        assert write["resp"] == (m.SLVERR if table >= tables else m.OKAY), (table, write)
    # a route commit names its table and nothing else, in range or not
    route_commits = [c.fields for c in bench.command_log if c.kind == "commit" and c.fields[0]]
    assert route_commits == [(1, table, 0, 0, 0) for table in range(16)], route_commits
    assert bench.read_results[-1]["data"] >> 25 & 0x1F == tables


@cocotb.test()
async def lane_counters(dut):
    """Every lane's key and result events in the same cycle, each counted."""
    bench = await start(dut, 14, bready=1.0, rready=1.0)
    lanes = bench.params.lanes
    bench.quiet_events = True
    bench.stubs.ecc_churn = False
    await bench.run(4)
    before = [bench.queue_read(m.COUNTERS + 4 * index) for index in m.MAPPED_COUNTERS]
    await bench.drain()

    # keys in every lane, then every result event in every lane, then a beat of keys
    # that the keys count also names through the events' key bit
    every_event = sum(1 << (m.EVENT_BITS * lane + bit) for lane in range(lanes)
                      for bit in range(m.EVENT_BITS - 1))
    key_bits = sum(1 << (m.EVENT_BITS * lane + m.EVENT_KEY) for lane in range(lanes))
    cycles = 37
    for forced in ((lanes, 0), (0, every_event), (1, key_bits)):
        bench.forced_events = forced
        await bench.run(cycles)
    bench.forced_events = None
    await bench.run(4)
    after = [bench.queue_read(m.COUNTERS + 4 * index) for index in m.MAPPED_COUNTERS]
    await bench.drain()
    bench.finish()

    counted = [b["data"] - a["data"] for a, b in zip(before, after)]
    expect = {index: 0 for index in m.MAPPED_COUNTERS}
    expect[m.COUNT_KEYS] = 2 * lanes * cycles
    for index in m.EVENT_COUNTERS.values():
        expect[index] = lanes * cycles
    assert counted == [expect[index] for index in m.MAPPED_COUNTERS], counted


@cocotb.test()
async def lane_registers(dut):
    """The lane count in CONFIG1, the injection lane and the lanes of the error
    registers, which read as zero with one lane."""
    bench = await start(dut, 15)
    rng = bench.rng
    lanes = bench.params.lanes
    bench.stubs.ecc_churn = False
    config1 = bench.queue_read(m.CONFIG1)

    # the injection lane as written, with the other fields at random
    injects = []
    for _ in range(24):
        lane = rng.getrandbits(1)
        word = rng.getrandbits(32) & ~(1 << m.INJECT_LANE_BIT) | lane << m.INJECT_LANE_BIT
        bench.queue_write(m.INJECT_POS, rng.getrandbits(32))
        bench.queue_write(m.INJECT, word)
        await bench.drain()
        injects.append((lane, bench.queue_read(m.INJECT)))
    await bench.drain()

    # both lanes of the last corrected error and of a logged error
    errors = []
    for lane in (1, 0, 1):
        bench.stubs.corr_last = (1, rng.getrandbits(7), rng.getrandbits(16), lane)
        bench.stubs.log = [(rng.getrandbits(1), rng.getrandbits(7), rng.getrandbits(16), lane)]
        await bench.run(2)
        errors.append((lane, bench.queue_read(m.CORR_LAST), bench.queue_read(m.UE_LOG)))
        await bench.drain()
    bench.finish()

    assert config1["data"] >> m.CONFIG1_LANES_LSB == lanes - 1, hex(config1["data"])
    for lane, read in injects:
        assert read["data"] >> m.INJECT_LANE_BIT & 1 == (lane if lanes > 1 else 0), (lane, read)
    commands = [c.fields for c in bench.command_log if c.kind == "inject"]
    assert len(commands) == len(injects)
    assert [fields[-1] for fields in commands] == [
        lane if lanes > 1 else 0 for lane, _ in injects
    ], commands
    for lane, corr_last, log in errors:
        shown = lane if lanes > 1 else 0
        assert corr_last["data"] >> m.ERR_LANE_BIT & 1 == shown, (lane, corr_last)
        assert log["data"] >> 31 and log["data"] >> m.ERR_LANE_BIT & 1 == shown, (lane, log)


def meter_profile_address(profile, field):
    return m.METER_PROFILE + m.METER_PROFILE_STRIDE * profile + field


@cocotb.test()
async def meter_registers(dut):
    """Meter registers: reset values, the staged profiles and their unmapped
    words, commands held until the meter reports them done, applies held until
    the meter is ready, and the clocks as sampled after the address handshake."""
    bench = await start(dut, 16)
    rng = bench.rng
    p = bench.params

    # reset values, then every staged field written with random data and read back
    resets = [bench.queue_read(address) for address in (
        m.METER_CLASS, m.METER_PEAK_FINISH, m.METER_COMMIT_FINISH, m.METER_CONTROL,
        m.METER_SWEEP, m.METER_CMD, m.METER_APPLY)]
    unmapped = [bench.queue_read(meter_profile_address(0, 4 * field)) for field in range(8)]
    unmapped += [bench.queue_read(meter_profile_address(profile, 0x1C)) for profile in range(16)]
    unmapped.append(bench.queue_write(meter_profile_address(0, 0), 1))
    unmapped.append(bench.queue_write(meter_profile_address(5, 0x1C), 1))
    await bench.drain()
    staged = []
    for profile in range(1, m.METER_PROFILES):
        for field in m.METER_STAGED:
            address = field + m.METER_PROFILE_STRIDE * profile
            bench.queue_write(address, rng.getrandbits(32))
            staged.append(bench.queue_read(address))
    read_only = [bench.queue_write(address, 1) for address in (
        m.METER_SWEEP, meter_profile_address(3, 0x14), meter_profile_address(3, 0x18))]
    await bench.drain()

    # commands of every op, refused ones, and reads whose rows are uncorrectable
    commands = []
    for _ in range(60):
        bench.stubs.meter_ready_rate = rng.choice([0.1, 0.5, 1.0])
        bench.stubs.meter_done_cycles = rng.choice([(1, 1), (1, 8), (10, 40)])
        bench.bready = rng.choice([0.3, 1.0])
        bench.queue_write(m.METER_CLASS, rng.getrandbits(32))
        bench.queue_write(m.METER_PEAK_FINISH, rng.getrandbits(32))
        bench.queue_write(m.METER_COMMIT_FINISH, rng.getrandbits(32))
        rule = rng.randrange(p.rules) if rng.random() < 0.8 else rng.randrange(p.rules, 1 << 15) \
            if p.rules < (1 << 15) else rng.randrange(p.rules)
        op = rng.choice([0, 0, 1, 2, 3])
        commands.append((rule, op, bench.queue_write(m.METER_CMD, rule | op << 16 |
                                                     rng.getrandbits(14) << 18)))
        bench.queue_write(m.FAIL_ACTION, rng.getrandbits(29))
        for address in (m.METER_CLASS, m.METER_PEAK_FINISH, m.METER_COMMIT_FINISH):
            bench.queue_read(address)
        await bench.drain()

    # applies, with the meter ready at once or late, and writes queued behind them
    for _ in range(20):
        bench.stubs.apply_ready_rate = rng.choice([0.05, 0.3, 1.0])
        bench.queue_write(m.METER_APPLY, rng.getrandbits(32))
        bench.queue_write(m.METER_CONTROL, rng.getrandbits(32))
        bench.queue_read(m.METER_CONTROL)
    # clock reads back to back, and the sweep passes
    bench.ar_rate = 1.0
    clocks = [bench.queue_read(meter_profile_address(rng.randrange(1, 16), rng.choice([0x14, 0x18])))
              for _ in range(60)]
    bench.queue_read(m.METER_SWEEP)
    await bench.drain()
    bench.finish()

    assert [r["resp"] for r in resets] == [m.OKAY] * 5 + [m.SLVERR] * 2, resets
    assert [r["data"] for r in resets[:4]] == [0, 0, 0, 1], resets
    assert all(r["resp"] == m.DECERR for r in unmapped), unmapped
    assert all(r["resp"] == m.SLVERR for r in read_only), read_only
    assert all(r["resp"] == m.OKAY for r in staged) and any(r["data"] for r in staged)
    accepted = [(rule, op) for rule, op, _ in commands if rule < p.rules and op != 3]
    for rule, op, write in commands:
        refused = rule >= p.rules or op == 3
        assert not refused or write["resp"] == m.SLVERR, (rule, op, write)
    assert [offer[:2] for _, offer in bench.meter_takes] == [(op, rule) for rule, op in accepted]
    assert len(bench.meter_dones) == len(accepted)
    refused_reads = sum(1 for rule, op, w in commands if op == 0 and rule < p.rules and
                        w["resp"] == m.SLVERR)
    assert refused_reads > 0 and any(w["resp"] == m.OKAY for _, op, w in commands if op == 0)
    assert len(bench.apply_cycles) == 20
    assert len({r["data"] for r in clocks}) > 30, clocks
