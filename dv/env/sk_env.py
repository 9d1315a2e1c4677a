from pyuvm import uvm_env

from .axi_agents import CsrAgent, ImageAgent
from .clocking import cycle_now
from .key_agent import KeyAgent
from .result_agent import ResultAgent
from .sampling import sample_every_cycle
from .scoreboard import Scoreboard
from .watchdog import Watchdog


class SkEnv(uvm_env):
    def build_phase(self):
        self.keys = KeyAgent("keys", self)
        self.results = ResultAgent("results", self)
        self.csr = CsrAgent("csr", self)
        self.image = ImageAgent("image", self)
        self.scoreboard = Scoreboard("scoreboard", self)
        self.watchdog = Watchdog("watchdog", self)

    def connect_phase(self):
        self.keys.monitor.ap.connect(self.scoreboard.key_export)
        self.results.monitor.ap.connect(self.scoreboard.result_export)
        self.watchdog.scoreboard = self.scoreboard
        self.scoreboard.stalled = self.results.monitor.stalled

    async def run_phase(self):
        # the monitors and the ready driver share one wake-up per cycle
        ready = self.results.ready
        ready.drive(cycle_now())
        await sample_every_cycle(
            [
                self.keys.monitor.sample,
                ready.drive,
                self.results.monitor.sample,
                self.csr.sample,
                self.image.sample,
            ]
        )

    def set_reference(self, reference, latency):
        self.scoreboard.reference = reference
        self.scoreboard.lanes = reference.lanes
        self.scoreboard.latency = latency
        self.keys.monitor.decode = reference.decode_key
        self.csr.listeners.append(reference.csr_write)
        self.image.listeners.append(reference.image_burst)
        reference.image_bursts = self.image.bursts

    def reset_seen(self, first_cycle=0):
        self.scoreboard.flush()
        if self.scoreboard.reference is not None:
            self.scoreboard.reference.reset(first_cycle)
        self.csr.reset_seen()
        self.image.reset_seen()

    def check_phase(self):
        errors = (
            self.keys.monitor.errors
            + self.results.monitor.errors
            + self.csr.errors
            + self.image.errors
            + (self.scoreboard.reference.errors if self.scoreboard.reference else [])
        )
        assert not errors, f"{len(errors)} port errors, first: {errors[0]}"
