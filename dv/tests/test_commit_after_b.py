import cocotb
import pyuvm
from cocotb.triggers import RisingEdge
from skmodel import regs, rulegen
from skmodel.builder import build_tree
from skmodel.refmodel import LATENCY
from update_helpers import Pool, check_every_latency, longest_burst, write_bursts

from env.axi_agents import OKAY
from env.base_test import SkBaseTest, switching_keys
from env.clocking import cycle_now, wait_cycles
from env.control import Control
from env.first_access import RawCsrAccess

PROFILE = 0
# the firewall set gives the split round a 256-beat burst to the deepest split
# level, and the ACL sets of the other rounds write a fifth of its beats with the
# same 256-beat leaf burst
RULE_SETS = ("acl-small-631", "fw-small-632", "acl-small-633", "acl-small-634")
# target of the last burst of each round: one memory, or leaf slots over several columns
LAST_KINDS = ("action", "split", "leaf", "leaf")
B_LIMIT = 20_000
# keys fill the pipeline before each last burst
SETTLE = 100


@pyuvm.test()
class CommitAfterB(SkBaseTest):
    """A COMMIT whose handshake is in the cycle after the B of the image's last burst is
    accepted, for a last burst into one memory and for leaf bursts over several columns."""

    async def body(self):
        self.control = Control(self.env)
        await self.wait_init()
        control = self.control
        geometry = self.reference.geometry
        rules = self.parameters["RULES"]
        bounds = [control.region_bounds(0, region, 2) for region in (0, 1)]
        for region in (0, 1):
            await control.set_bounds(0, region, bounds[region])
        sets = [rulegen.generate(name, id_space=rules) for name in RULE_SETS]
        keys = []
        for index, pairs in enumerate(sets):
            keys += rulegen.hit_keys(pairs, 120, f"{self.seed}/{index}", PROFILE)
        pool = Pool(self.rng, keys)

        points = []
        for index, (pairs, kind) in enumerate(zip(sets, LAST_KINDS)):
            region = index % 2
            image = build_tree(
                pairs, geometry.leaf_size, geometry, bounds[region], region=region, pipeline=0
            )
            writes = image.writes()
            last = writes.pop(longest_burst(writes, kind))

            # the other bursts land while no key runs, so that only the last one
            # and the commit meet the full admitted load
            responses = await write_bursts(self.env, writes, outstanding=2)
            assert all(resp == OKAY for resp in responses), f"round {index}: {responses}"
            self.reference.image_written(image)
            await control.arm(PROFILE, 0, image.descriptor)
            traffic = self.start_traffic(pool.draw)
            await wait_cycles(self.dut, SETTLE)

            count = len(self.env.image.bursts)
            writer = cocotb.start_soon(self.env.image.write(*last))
            await self.commit_after_b()
            resp = await writer
            assert resp == OKAY, f"round {index}: last burst answered {resp}"
            burst = self.env.image.bursts[count]
            record = next(
                record for record in reversed(self.env.csr.writes) if record.address == regs.COMMIT
            )
            offset = record.aw_cycle - burst.b_cycle
            self.logger.info(
                f"round {index} ({kind}, {len(last[1]) // 16} beats): B in cycle {burst.b_cycle}, "
                f"commit handshake {offset:+d}, answered {record.resp}"
            )
            assert offset == 1, f"round {index}: commit handshake {offset} cycles after B"
            if record.resp != OKAY:
                status = await control.read(regs.COMMIT_STATUS)
                raise AssertionError(
                    f"round {index}: commit right after the {kind} burst's B refused with "
                    f"code {status & 0xF}"
                )
            points.append(record.b_cycle)
            await wait_cycles(self.dut, 2 * LATENCY)
            await traffic.stop()

        await self.drain()
        check_every_latency(self.env.scoreboard)
        assert await control.counter(regs.COUNT_COMMIT_REFUSALS) == 0
        for point in points[1:]:
            assert switching_keys(
                self.reference, self.env.scoreboard.accepted, point, LATENCY
            ), f"no key near the commit point {point} saw the new image"

    async def commit_after_b(self):
        """Drives a COMMIT at the pins right after the next image B handshake, so its
        handshake falls in the following cycle."""
        dut = self.dut
        start = cycle_now()
        while True:
            await RisingEdge(dut.clk)
            if dut.s_img_bvalid.value == 1 and dut.s_img_bready.value == 1:
                break
            assert cycle_now() - start < B_LIMIT, "no image B"
        access = RawCsrAccess(
            dut, self.env.csr.master, (regs.COMMIT, regs.COMMIT_WORD(PROFILE, 0b1, 0)),
            regs.COMMIT_STATUS,
        )
        access.drive()
        await access.finish()
