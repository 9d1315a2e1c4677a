import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from env.clocking import idle_inputs, start_clock, wait_cycles

CONTROL_OUTPUTS = (
    "key_tready",
    "res_tvalid",
    "s_img_awready",
    "s_img_wready",
    "s_img_bvalid",
    "s_img_arready",
    "s_img_rvalid",
    "s_csr_awready",
    "s_csr_wready",
    "s_csr_bvalid",
    "s_csr_arready",
    "s_csr_rvalid",
    "irq",
)
RESET_CYCLES = 8
WATCH_CYCLES = 256


def unknown_outputs(dut):
    return [name for name in CONTROL_OUTPUTS if not getattr(dut, name).value.is_resolvable]


@cocotb.test()
async def reset_known(dut):
    """From an unknown start, every control output is 0 or 1 in each cycle after reset."""
    idle_inputs(dut)

    # the run must really start unknown, or the check below proves nothing
    await Timer(1, unit="ps")
    assert unknown_outputs(dut), "every control output is known before the first clock edge"

    start_clock(dut)
    await wait_cycles(dut, RESET_CYCLES)
    dut.rst_n.value = 1

    # cycle 0 shows the state that the last reset edge left
    for cycle in range(WATCH_CYCLES):
        await ReadOnly()
        unknown = unknown_outputs(dut)
        assert not unknown, f"{', '.join(unknown)} unknown {cycle} cycles after reset"
        await RisingEdge(dut.clk)
