from cocotb.triggers import Timer
from pyuvm import uvm_component

from .clocking import CLOCK_PERIOD_PS, cycle_now

CHECK_INTERVAL = 256


class Watchdog(uvm_component):
    def build_phase(self):
        self.limit = 200_000
        self.stall_limit = 4096
        self.scoreboard = None

    async def run_phase(self):
        last_checked = 0
        quiet = 0
        while True:
            await Timer(CHECK_INTERVAL * CLOCK_PERIOD_PS, unit="ps")
            cycle = cycle_now()
            if cycle > self.limit:
                raise TimeoutError(f"watchdog: test still running after {self.limit} cycles")
            if self.scoreboard is None:
                continue
            if self.scoreboard.pending and self.scoreboard.checked == last_checked:
                quiet += CHECK_INTERVAL
                if quiet >= self.stall_limit:
                    first = self.scoreboard.pending[0].cycle
                    raise TimeoutError(
                        f"watchdog: no result for {quiet} cycles, oldest key accepted in "
                        f"cycle {first}"
                    )
            else:
                quiet = 0
            last_checked = self.scoreboard.checked
