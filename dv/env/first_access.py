from cocotb.triggers import RisingEdge

from .clocking import cycle_now

LIMIT = 64


class RawCsrAccess:
    """One AXI4-Lite write and one read driven at the pins in the cycle reset ends.

    The bus model only drives on clock edges, so it cannot present a transfer in
    the first cycle after reset. Its response sinks still take the B and R beats
    of these transfers, and are emptied afterwards.
    """

    def __init__(self, dut, master, write, read):
        self.dut = dut
        self.master = master
        self.write = write
        self.read = read
        self.cycles = {}
        self.bresp = None
        self.rdata = None
        self.rresp = None

    def drive(self):
        dut = self.dut
        address, value = self.write
        dut.s_csr_awaddr.value = address
        dut.s_csr_awprot.value = 0
        dut.s_csr_awvalid.value = 1
        dut.s_csr_wdata.value = value
        dut.s_csr_wstrb.value = 0xF
        dut.s_csr_wvalid.value = 1
        dut.s_csr_araddr.value = self.read
        dut.s_csr_arprot.value = 0
        dut.s_csr_arvalid.value = 1

    async def finish(self):
        dut = self.dut
        start = cycle_now()
        while len(self.cycles) < 5:
            await RisingEdge(dut.clk)
            cycle = cycle_now()
            assert cycle - start < LIMIT, f"raw CSR access still open after {LIMIT} cycles"
            for channel in ("aw", "w", "ar"):
                valid = getattr(dut, f"s_csr_{channel}valid")
                if channel not in self.cycles and valid.value == 1:
                    if getattr(dut, f"s_csr_{channel}ready").value == 1:
                        self.cycles[channel] = cycle
                        valid.value = 0
            if (
                "b" not in self.cycles
                and dut.s_csr_bvalid.value == 1
                and dut.s_csr_bready.value == 1
            ):
                self.cycles["b"] = cycle
                self.bresp = int(dut.s_csr_bresp.value)
            if (
                "r" not in self.cycles
                and dut.s_csr_rvalid.value == 1
                and dut.s_csr_rready.value == 1
            ):
                self.cycles["r"] = cycle
                self.rdata = int(dut.s_csr_rdata.value)
                self.rresp = int(dut.s_csr_rresp.value)
        for _ in range(2):
            await RisingEdge(dut.clk)
        self.master.write_if.b_channel.clear()
        self.master.read_if.r_channel.clear()
        return self
