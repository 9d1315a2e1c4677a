from typing import NamedTuple

from skmodel import regs
from skmodel.builder import build_route_table, build_tree
from skmodel.fields import RouteSelect
from skmodel.geometry import ALL_TARGETS, even_bounds
from skmodel.meter import MeterRow
from skmodel.metering import OP_READ, OP_RESET, OP_WRITE

from .axi_agents import OKAY

METER_READ, METER_WRITE, METER_RESET = OP_READ, OP_WRITE, OP_RESET


class MeterCommand(NamedTuple):
    """A meter command's B cycle and, for a read, the row read back."""

    b_cycle: int
    row: MeterRow | None


class Control:
    def __init__(self, env):
        self.env = env
        self.csr = env.csr
        self.image = env.image

    async def write(self, address, value, expect=OKAY):
        record = await self.csr.write(address, value)
        assert record is not None, f"write to {address:#06x} was lost to a reset"
        if expect is not None:
            assert (
                record.resp == expect
            ), f"write {value:#x} to {address:#06x} answered {record.resp}, expected {expect}"
        return record

    async def read(self, address, expect=OKAY):
        value, resp = await self.csr.read(address)
        if expect is not None:
            assert resp == expect, f"read of {address:#06x} answered {resp}, expected {expect}"
        return value

    async def set_bounds(self, pipeline, region, bounds, expect=OKAY):
        for target in ALL_TARGETS:
            first, last = bounds.range(target)
            await self.write(regs.REGION_SELECT, regs.REGION_SELECT_WORD(region, pipeline, target))
            await self.write(regs.REGION_BOUNDS, regs.REGION_BOUNDS_WORD(first, last), expect)

    async def region_state(self, pipeline, region, memory=0):
        await self.write(regs.REGION_SELECT, regs.REGION_SELECT_WORD(region, pipeline, memory))
        value = await self.read(regs.REGION_STATE)
        return value & 0x3, value >> 16

    async def write_image(self, image, expect=OKAY):
        for address, data in image.writes():
            resp = await self.image.write(address, data)
            assert resp == expect, f"image burst at {address:#012x} answered {resp}"
        if expect == OKAY:
            self.env.scoreboard.reference.image_written(image)

    def region_bounds(self, pipeline, region, slots):
        # regions past the slot count reuse the same rows
        geometry = self.env.scoreboard.reference.geometry
        return even_bounds(geometry, pipeline, region % slots, slots)

    async def load_tree(self, pairs, pipeline, region, bounds):
        geometry = self.env.scoreboard.reference.geometry
        image = build_tree(
            pairs, geometry.leaf_size, geometry, bounds, region=region, pipeline=pipeline
        )
        await self.write_image(image)
        return image

    async def arm(self, profile, tree, descriptor):
        low, high = descriptor.data_words()
        await self.write(regs.DESC_DATA0, low)
        await self.write(regs.DESC_DATA1, high)
        await self.write(regs.DESC_WRITE, regs.DESC_WRITE_WORD(profile, tree))

    async def commit(self, profile, mask, spill=False):
        record = await self.csr.write(regs.COMMIT, regs.COMMIT_WORD(profile, mask, int(spill)))
        assert record is not None, "commit was lost to a reset"
        return record

    async def commit_ok(self, profile, mask, spill=False):
        record = await self.commit(profile, mask, spill)
        if record.resp != OKAY:
            status = await self.read(regs.COMMIT_STATUS)
            raise AssertionError(
                f"commit of profile {profile} mask {mask:#x} refused with code {status & 0xF}"
            )
        return record

    async def arm_route(self, table, descriptor, expect=OKAY):
        low, high = descriptor.data_words()
        await self.write(regs.DESC_DATA0, low)
        await self.write(regs.DESC_DATA1, high)
        return await self.write(regs.DESC_WRITE, regs.DESC_WRITE_ROUTE_WORD(table), expect)

    async def route_commit_record(self, table):
        """Route commit of one table: its write record and the code that
        COMMIT_STATUS holds after it."""
        record = await self.csr.write(regs.COMMIT, regs.COMMIT_ROUTE_WORD(table))
        assert record is not None, "route commit was lost to a reset"
        return record, await self.commit_status_code(record)

    async def commit_route(self, table):
        """Route commit of one table; returns its status code."""
        _, code = await self.route_commit_record(table)
        return code

    async def commit_route_ok(self, table):
        """Route commit that must take effect; returns its write record (commit point in b_cycle)."""
        record, code = await self.route_commit_record(table)
        assert code == regs.COMMIT_OK and record.resp == OKAY, (
            f"route commit of table {table} answered {record.resp} with code {code}"
        )
        return record

    async def commit_status_code(self, record):
        code = await self.read(regs.COMMIT_STATUS) & 0xF
        self.env.scoreboard.reference.commit_code(record, code)
        return code

    async def route_select(self, profile, ipv4_table=None, ipv6_table=None, expect=OKAY):
        """Stages a route select; None leaves that family's enable clear."""
        word = RouteSelect.tables(ipv4_table, ipv6_table).to_int()
        return await self.write(regs.ROUTE_SELECT(profile), word, expect)

    async def default_next_hop(self, profile, hop, expect=OKAY):
        return await self.write(regs.DEFAULT_NEXT_HOP(profile), hop, expect)

    async def fail_next_hop(self, hop):
        return await self.write(regs.FAIL_NEXT_HOP, hop)

    async def load_route_table(self, entries, region, bounds):
        """Builds a route table in the last pipeline, writes its image and
        returns the TreeImage, whose descriptor is the table's."""
        geometry = self.env.scoreboard.reference.geometry
        image = build_route_table(entries, geometry, bounds, region)
        await self.write_image(image)
        return image

    async def default_action(self, profile, action):
        await self.write(regs.DEFAULT_ACTION(profile), action.to_int())

    async def fail_action(self, action):
        return await self.write(regs.FAIL_ACTION, action.to_int())

    async def load_spill(self, entry, owner, spill_entry, expect=OKAY):
        for index, word in enumerate(spill_entry.stage_words()):
            await self.write(regs.SPILL_STAGE(index), word)
        return await self.write(regs.SPILL_LOAD, regs.SPILL_LOAD_WORD(entry, owner), expect)

    async def burst_writes(self, writes):
        tasks = [self.csr.start_write(address, value) for address, value in writes]
        records = []
        for task in tasks:
            records.append(await task)
        return records

    def spill_writes(self, entry, owner, spill_entry):
        writes = [
            (regs.SPILL_STAGE(index), word) for index, word in enumerate(spill_entry.stage_words())
        ]
        writes.append((regs.SPILL_LOAD, regs.SPILL_LOAD_WORD(entry, owner)))
        return writes

    async def disarm_spill(self, entry):
        await self.write(regs.SPILL_DISARM, entry)

    async def counter(self, index):
        return await self.read(regs.COUNTER(index))

    async def snapshot(self, rule_id, limit=200):
        """Snapshot-and-clear of one rule: (packets, bytes, packet flag, byte flag)."""
        await self.write(regs.STATS_CMD, rule_id)
        for _ in range(limit):
            status = await self.read(regs.STATS_STATUS)
            if not status & 1:
                break
        else:
            raise AssertionError(f"snapshot of rule {rule_id} still busy")
        assert status & 2, "no snapshot held after the command"
        packets = await self.read(regs.STATS_PACKETS)
        low = await self.read(regs.STATS_BYTES_LO)
        high = await self.read(regs.STATS_BYTES_HI)
        flags = await self.read(regs.STATS_FLAGS)
        return packets, low | (high & 0xFF) << 32, bool(flags & 1), bool(flags >> 1 & 1)

    # meters

    @property
    def reference(self):
        return self.env.scoreboard.reference

    async def meter_profile(self, rate_class, peak_rate, commit_rate, peak_burst, commit_burst, red_drop=False):
        """Writes the five staged registers of meter profile ``rate_class`` (1 to 15)."""
        await self.write(regs.METER_PEAK_RATE(rate_class), peak_rate)
        await self.write(regs.METER_COMMIT_RATE(rate_class), commit_rate)
        await self.write(regs.METER_PEAK_BURST(rate_class), peak_burst)
        await self.write(regs.METER_COMMIT_BURST(rate_class), commit_burst)
        await self.write(regs.METER_PROFILE_CONTROL(rate_class), int(red_drop))

    async def meter_apply(self):
        """METER_APPLY; returns the cycle in which its B was first offered."""
        record = await self.write(regs.METER_APPLY, 0)
        return record.b_cycle

    async def meter_command(self, op, rule_id, row=None, expect=OKAY):
        """A meter command. A write writes ``row`` to METER_CLASS,
        METER_PEAK_FINISH and METER_COMMIT_FINISH first. A read's row is read
        back and checked against the model. Returns (B cycle, row read)."""
        if op == METER_WRITE:
            if row is None:
                raise ValueError("a meter write needs the row it writes")
            await self.write(regs.METER_CLASS, row.rate_class)
            await self.write(regs.METER_PEAK_FINISH, row.peak_finish)
            await self.write(regs.METER_COMMIT_FINISH, row.commit_finish)
        record = await self.write(regs.METER_CMD, regs.METER_CMD_WORD(rule_id, op), expect)
        check = self.reference.meter_command_check(record)
        if op != METER_READ or check.number is None:
            return MeterCommand(record.b_cycle, None)
        read = MeterRow(
            await self.read(regs.METER_CLASS) & 0xF,
            await self.read(regs.METER_PEAK_FINISH),
            await self.read(regs.METER_COMMIT_FINISH),
        )
        assert self.reference.meter_read_seen(record, read), (
            f"meter read of rule {rule_id} in cycle {record.b_cycle} gave {read}, expected "
            f"{sorted(str(row) for _, row in check.outcomes)}"
        )
        return MeterCommand(record.b_cycle, read)

    async def meter_sweep(self, enable):
        """Writes METER_CONTROL.SWEEP."""
        return await self.write(regs.METER_CONTROL, int(enable))

    async def meter_clock(self, rate_class):
        """Reads both clocks of a profile and checks each against the model at
        its own address handshake."""
        values = []
        for index, address in enumerate(
            (regs.METER_PEAK_CLOCK(rate_class), regs.METER_COMMIT_CLOCK(rate_class))
        ):
            record = await self.csr.read_record(address)
            assert record.resp == OKAY, f"read of {address:#06x} answered {record.resp}"
            expected = self.reference.model.meter_clock(rate_class, record.ar_cycle)[index]
            assert record.data == expected, (
                f"clock read of profile {rate_class} at {address:#06x} with its address in cycle "
                f"{record.ar_cycle} gave {record.data:#x}, expected {expected:#x}"
            )
            values.append(record.data)
        return tuple(values)

    async def inject(self, mem_id, pos0, pos1=None, lane=0):
        """Arms an injection of one bit, or of two with ``pos1``; a meter bank is
        memory ID 0x48 + bank, whose next write or reset command takes it."""
        await self.write(regs.INJECT_POS, regs.INJECT_POS_WORD(pos0, pos0 if pos1 is None else pos1))
        return await self.write(regs.INJECT, regs.INJECT_LANE_WORD(mem_id, int(pos1 is not None), 1, lane))
