import logging
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import Timer
from cocotbext.axi import AxiBus, AxiLiteBus, AxiLiteMaster, AxiMaster, AxiResp
from pyuvm import uvm_component

from .failure import port_error, port_errors
from .sampling import BIT, RST_N, read_int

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


def reset_faults(bits, cycle, prefix, held):
    """Ready outputs must be low while reset is low, valid outputs from the first reset edge on."""
    faults = []
    for name in ("awready", "wready", "arready"):
        if bits[BIT[prefix + name]] != "0":
            faults.append(f"cycle {cycle}: {prefix}{name} high during reset")
    if held:
        for name in ("bvalid", "rvalid"):
            if bits[BIT[prefix + name]] != "0":
                faults.append(f"cycle {cycle}: {prefix}{name} high during reset")
    return faults


def handshake_bits(prefix, channels):
    """Indices of the valid and ready bits of each channel in the sampled word."""
    return [(BIT[f"{prefix}{channel}valid"], BIT[f"{prefix}{channel}ready"]) for channel in channels]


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
        self._bits = handshake_bits("s_csr_", ("aw", "w", "ar", "r", "b"))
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

    def sample(self, cycle, bits):
        """One cycle's levels, from the environment's sampler."""
        if bits[RST_N] != "1":
            port_errors(self.errors, reset_faults(bits, cycle, "s_csr_", self.in_reset))
            self.in_reset = True
            self.reset_seen()
            return
        self.in_reset = False
        (aw_valid, aw_ready), (w_valid, w_ready), (ar_valid, ar_ready), (r_valid, r_ready), (
            b_valid,
            b_ready,
        ) = self._bits
        dut = self.dut
        if bits[aw_valid] == "1" and bits[aw_ready] == "1":
            self._address.append((read_int(dut.s_csr_awaddr), cycle))
        if bits[w_valid] == "1" and bits[w_ready] == "1":
            self._data.append((read_int(dut.s_csr_wdata), read_int(dut.s_csr_wstrb), cycle))
        if bits[ar_valid] == "1" and bits[ar_ready] == "1":
            self._reads.append(CsrRead(read_int(dut.s_csr_araddr), cycle))
        if bits[r_valid] == "1" and bits[r_ready] == "1" and self._reads:
            record = self._reads.popleft()
            record.r_cycle = cycle
            record.data = read_int(dut.s_csr_rdata)
            record.resp = read_int(dut.s_csr_rresp)
            self.reads.append(record)
        if bits[b_valid] != "1":
            return
        resp = read_int(dut.s_csr_bresp)
        if self._open is None:
            if not self._address or not self._data:
                port_error(self.errors, f"cycle {cycle}: CSR B with no write outstanding")
            address, aw_cycle = self._address.popleft()
            data, strobe, w_cycle = self._data.popleft()
            self._open = CsrWrite(address, data, strobe, aw_cycle, w_cycle, cycle, resp)
            self.writes.append(self._open)
            for listener in self.listeners:
                listener(self._open)
        elif resp != self._open.resp:
            port_error(self.errors, f"cycle {cycle}: CSR BRESP changed while BVALID held")
        if bits[b_ready] == "1":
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
        self._bits = handshake_bits("s_img_", ("aw", "w", "b"))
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

    def sample(self, cycle, bits):
        """One cycle's levels, from the environment's sampler."""
        if bits[RST_N] != "1":
            port_errors(self.errors, reset_faults(bits, cycle, "s_img_", self.in_reset))
            self.in_reset = True
            self.reset_seen()
            return
        self.in_reset = False
        (aw_valid, aw_ready), (w_valid, w_ready), (b_valid, b_ready) = self._bits
        dut = self.dut
        if bits[aw_valid] == "1":
            if bits[aw_ready] == "1":
                burst = ImageBurst(
                    read_int(dut.s_img_awid),
                    read_int(dut.s_img_awaddr),
                    read_int(dut.s_img_awlen) + 1,
                    read_int(dut.s_img_awsize),
                    read_int(dut.s_img_awburst),
                    cycle,
                    self._aw_wait,
                )
                self.bursts.append(burst)
                self._open.append(burst)
                self._aw_wait = 0
            else:
                self._aw_wait += 1
        if bits[w_valid] == "1" and bits[w_ready] == "1":
            self._data.append((cycle, read_int(dut.s_img_wstrb)))
        if self._data:
            for burst in self._open:
                while self._data and len(burst.w_cycles) < burst.length:
                    beat_cycle, strobe = self._data.popleft()
                    burst.w_cycles.append(beat_cycle)
                    burst.strobes.append(strobe)
        if bits[b_valid] == "1" and bits[b_ready] == "1":
            awid = read_int(dut.s_img_bid)
            for burst in self._open:
                if burst.awid == awid:
                    break
            else:
                port_error(self.errors, f"cycle {cycle}: image B for ID {awid} with no burst open")
            burst.b_cycle = cycle
            burst.resp = read_int(dut.s_img_bresp)
            self._open.remove(burst)
            for listener in self.listeners:
                listener(burst)
            if len(burst.w_cycles) < burst.length:
                port_error(
                    self.errors,
                    f"cycle {cycle}: image B before the last beat of the burst at "
                    f"{burst.address:#012x}",
                )
