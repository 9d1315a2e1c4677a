import logging
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge, Timer
from cocotbext.axi import AxiBus, AxiLiteBus, AxiLiteMaster, AxiMaster, AxiResp
from pyuvm import uvm_component

from .clocking import cycle_now

OKAY = int(AxiResp.OKAY)
SLVERR = int(AxiResp.SLVERR)
DECERR = int(AxiResp.DECERR)


@dataclass
class CsrWrite:
    address: int
    data: int
    strobe: int
    aw_cycle: int
    w_cycle: int
    b_cycle: int = -1
    resp: int = -1
    claimed: bool = False


@dataclass
class CsrRead:
    address: int
    ar_cycle: int
    r_cycle: int = -1
    data: int = 0
    resp: int = -1
    claimed: bool = False


# reads kept for read_record, which claims them within a few cycles
READ_HISTORY = 64


@dataclass
class ImageBurst:
    awid: int
    address: int
    length: int
    size: int
    burst: int
    aw_cycle: int
    # cycles spent with the address offered and not taken
    aw_wait: int
    w_cycles: list = field(default_factory=list)
    strobes: list = field(default_factory=list)
    b_cycle: int = -1
    resp: int = -1
    discarded: bool = False


def reset_faults(dut, prefix, held):
    """Ready outputs must be low while reset is low, valid outputs from the first reset edge on."""
    faults = []
    for name in ("awready", "wready", "arready"):
        if getattr(dut, prefix + name).value != 0:
            faults.append(f"cycle {cycle_now()}: {prefix}{name} high during reset")
    if held:
        for name in ("bvalid", "rvalid"):
            if getattr(dut, prefix + name).value != 0:
                faults.append(f"cycle {cycle_now()}: {prefix}{name} high during reset")
    return faults


def quiet_bus_logs(*names):
    for name in names:
        logging.getLogger(f"cocotb.{cocotb.top._name}.{name}").setLevel(logging.WARNING)


class CsrAgent(uvm_component):

    def build_phase(self):
        self.dut = cocotb.top
        quiet_bus_logs("s_csr")
        self.master = AxiLiteMaster(
            AxiLiteBus.from_prefix(self.dut, "s_csr"),
            self.dut.clk,
            self.dut.rst_n,
            reset_active_level=False,
        )
        self.writes = []
        self.listeners = []
        self.errors = []
        self.in_reset = False
        self._address = deque()
        self._data = deque()
        self._open = None
        self._reads = deque()
        self.reads = deque(maxlen=READ_HISTORY)

    async def write(self, address, value):
        response = await self.master.write(address, value.to_bytes(4, "little"))
        if response is None:
            return None

        # the master can wake before this edge's monitor step has logged the B
        for _ in range(4):
            for record in self.writes:
                if not record.claimed and record.address == address and record.data == value:
                    record.claimed = True
                    return record
            await Timer(1, unit="ps")
        raise AssertionError(f"write to {address:#06x} completed with no record of its B")

    def start_write(self, address, value):
        return cocotb.start_soon(self.write(address, value))

    async def read(self, address):
        response = await self.master.read(address, 4)
        return int.from_bytes(response.data, "little"), int(response.resp)

    async def read_record(self, address):
        """A read with the cycles of its address and data handshakes."""
        await self.read(address)
        for _ in range(4):
            for record in self.reads:
                if not record.claimed and record.address == address:
                    record.claimed = True
                    return record
            await Timer(1, unit="ps")
        raise AssertionError(f"read of {address:#06x} completed with no record of its R")

    def reset_seen(self):
        self._address.clear()
        self._data.clear()
        self._open = None
        self._reads.clear()

    async def run_phase(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if dut.rst_n.value != 1:
                self.errors.extend(reset_faults(dut, "s_csr_", self.in_reset))
                self.in_reset = True
                self.reset_seen()
                continue
            self.in_reset = False
            cycle = cycle_now()
            if dut.s_csr_awvalid.value == 1 and dut.s_csr_awready.value == 1:
                self._address.append((int(dut.s_csr_awaddr.value), cycle))
            if dut.s_csr_wvalid.value == 1 and dut.s_csr_wready.value == 1:
                self._data.append((int(dut.s_csr_wdata.value), int(dut.s_csr_wstrb.value), cycle))
            if dut.s_csr_arvalid.value == 1 and dut.s_csr_arready.value == 1:
                self._reads.append(CsrRead(int(dut.s_csr_araddr.value), cycle))
            if dut.s_csr_rvalid.value == 1 and dut.s_csr_rready.value == 1 and self._reads:
                record = self._reads.popleft()
                record.r_cycle = cycle
                record.data = int(dut.s_csr_rdata.value)
                record.resp = int(dut.s_csr_rresp.value)
                self.reads.append(record)
            if dut.s_csr_bvalid.value != 1:
                continue
            resp = int(dut.s_csr_bresp.value)
            if self._open is None:
                if not self._address or not self._data:
                    self.errors.append(f"cycle {cycle}: CSR B with no write outstanding")
                    continue
                address, aw_cycle = self._address.popleft()
                data, strobe, w_cycle = self._data.popleft()
                self._open = CsrWrite(address, data, strobe, aw_cycle, w_cycle, cycle, resp)
                self.writes.append(self._open)
                for listener in self.listeners:
                    listener(self._open)
            elif resp != self._open.resp:
                self.errors.append(f"cycle {cycle}: CSR BRESP changed while BVALID held")
            if dut.s_csr_bready.value == 1:
                self._open = None


class ImageAgent(uvm_component):

    def build_phase(self):
        self.dut = cocotb.top
        quiet_bus_logs("s_img")
        self.master = AxiMaster(
            AxiBus.from_prefix(self.dut, "s_img"),
            self.dut.clk,
            self.dut.rst_n,
            reset_active_level=False,
        )
        self.bursts = []
        self.listeners = []
        self.errors = []
        self.in_reset = False
        self._data = deque()
        self._open = []
        self._aw_wait = 0

    async def write(self, address, data, awid=0):
        response = await self.master.write(address, data, awid=awid)
        return None if response is None else int(response.resp)

    def init_write(self, address, data, awid=0):
        return self.master.init_write(address, data, awid=awid)

    async def read(self, address, length, arid=0):
        return await self.master.read(address, length, arid=arid)

    def reset_seen(self):
        self._data.clear()
        for burst in self._open:
            burst.discarded = True
        self._open = []
        self._aw_wait = 0

    async def run_phase(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            cycle = cycle_now()
            if dut.rst_n.value != 1:
                self.errors.extend(reset_faults(dut, "s_img_", self.in_reset))
                self.in_reset = True
                self.reset_seen()
                continue
            self.in_reset = False
            if dut.s_img_awvalid.value == 1:
                if dut.s_img_awready.value == 1:
                    burst = ImageBurst(
                        int(dut.s_img_awid.value),
                        int(dut.s_img_awaddr.value),
                        int(dut.s_img_awlen.value) + 1,
                        int(dut.s_img_awsize.value),
                        int(dut.s_img_awburst.value),
                        cycle,
                        self._aw_wait,
                    )
                    self.bursts.append(burst)
                    self._open.append(burst)
                    self._aw_wait = 0
                else:
                    self._aw_wait += 1
            if dut.s_img_wvalid.value == 1 and dut.s_img_wready.value == 1:
                self._data.append((cycle, int(dut.s_img_wstrb.value)))
            for burst in self._open:
                while self._data and len(burst.w_cycles) < burst.length:
                    beat_cycle, strobe = self._data.popleft()
                    burst.w_cycles.append(beat_cycle)
                    burst.strobes.append(strobe)
            if dut.s_img_bvalid.value == 1 and dut.s_img_bready.value == 1:
                awid = int(dut.s_img_bid.value)
                for burst in self._open:
                    if burst.awid == awid:
                        break
                else:
                    self.errors.append(f"cycle {cycle}: image B for ID {awid} with no burst open")
                    continue
                burst.b_cycle = cycle
                burst.resp = int(dut.s_img_bresp.value)
                self._open.remove(burst)
                for listener in self.listeners:
                    listener(burst)
                if len(burst.w_cycles) < burst.length:
                    self.errors.append(
                        f"cycle {cycle}: image B before the last beat of the burst at "
                        f"{burst.address:#012x}"
                    )
