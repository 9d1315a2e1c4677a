from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

# 2.353 ns rounded to an even picosecond count so both clock phases are whole
CLOCK_PERIOD_PS = 2354


def cycle_now():
    return int(get_sim_time("ps")) // CLOCK_PERIOD_PS


def start_clock(dut):
    # the simulator toggles the clock itself, so no task wakes at each edge
    clock = Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps", impl="gpi")
    clock.start(start_high=False)
    return clock


async def wait_cycles(dut, count):
    edge = RisingEdge(dut.clk)
    for _ in range(count):
        await edge


async def apply_reset(dut, cycles=8):
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await wait_cycles(dut, cycles)
    dut.rst_n.value = 1
    return cycle_now() + 1


def idle_inputs(dut):
    dut.rst_n.value = 0
    dut.key_tvalid.value = 0
    dut.key_tdata.value = 0
    dut.key_tkeep.value = 0
    dut.res_tready.value = 0
    for name in (
        "awid awaddr awlen awsize awburst awlock awcache awprot awqos awvalid "
        "wdata wstrb wlast wvalid bready arid araddr arlen arsize arburst arlock "
        "arcache arprot arqos arvalid rready"
    ).split():
        getattr(dut, "s_img_" + name).value = 0
    for name in (
        "awaddr awprot awvalid wdata wstrb wvalid bready araddr arprot arvalid rready"
    ).split():
        getattr(dut, "s_csr_" + name).value = 0
