import cocotb
from cocotb.triggers import RisingEdge
from skmodel import regs
from skmodel.builder import image_address
from skmodel.fields import TARGET_CUT0

from env import coverage
from env.axi_agents import OKAY, SLVERR
from env.clocking import cycle_now, wait_cycles
from env.first_access import RawCsrAccess
from env.result_agent import always_ready

RESET_CYCLES = 8
IRQ_MASK = regs.INT_IMAGE_ERROR
# a CSR transfer offered in the first cycle after reset is taken within this many cycles
CSR_TAKE_LIMIT = 1


async def reset_with_access(test, cycles=RESET_CYCLES, at_edge=False):
    """Resets the block for ``cycles`` cycles, then offers a transfer on every port
    in the first cycle after reset and checks how each is answered. A caller that
    has just seen a rising edge passes ``at_edge``, so that reset is sampled low
    at the next edge."""
    dut = test.dut
    key_waiting = dut.key_tvalid.value == 1
    if not at_edge:
        await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await wait_cycles(dut, cycles)

    # accesses on every port in the first cycle after reset
    test.env.results.ready.pattern = always_ready
    dut.res_tready.value = 1
    csr = RawCsrAccess(dut, test.env.csr.master, (regs.INT_ENABLE, IRQ_MASK), regs.STATUS)
    csr.drive()
    dut.rst_n.value = 1
    first = cycle_now() + 1
    test.env.reset_seen(first)
    address = image_address(TARGET_CUT0, 0, 0, 0)
    image_write = cocotb.start_soon(test.env.image.write(address, bytes(16)))
    image_read = cocotb.start_soon(test.env.image.read(address, 32, arid=3))

    await csr.finish()
    assert (
        csr.cycles["aw"] - first < CSR_TAKE_LIMIT and csr.cycles["w"] - first < CSR_TAKE_LIMIT
    ), f"CSR write offered at reset end taken in cycles {csr.cycles}"
    assert (
        csr.cycles["ar"] - first < CSR_TAKE_LIMIT
    ), f"CSR read taken in cycle {csr.cycles['ar']}"
    assert csr.bresp == OKAY, f"INT_ENABLE write after reset answered {csr.bresp}"
    assert (
        csr.rresp == OKAY and not csr.rdata & regs.STATUS_INIT_DONE
    ), f"STATUS read in the first cycle after reset gave {csr.rdata:#x}, resp {csr.rresp}"
    coverage.sample_reset_first_access("csr_write")
    coverage.sample_reset_first_access("csr_read")
    coverage.sample_reset_first_access("result")
    if key_waiting:
        coverage.sample_reset_first_access("key")

    # nothing enters the key or image port before initialization ends
    not_done = first
    while True:
        value, resp = await test.env.csr.read(regs.STATUS)
        assert resp == OKAY
        if value & regs.STATUS_INIT_DONE:
            break
        not_done = cycle_now()
        await wait_cycles(dut, 16)
    early_keys = [cycle for cycle in test.env.keys.monitor.cycles if first <= cycle <= not_done]
    assert not early_keys, f"key accepted in cycle {early_keys[0]} before INIT_DONE"

    # every register is back at its reset value, so bounds are empty
    resp = await image_write
    burst = next(burst for burst in test.env.image.bursts if burst.aw_cycle >= first)
    assert (
        burst.aw_cycle > not_done
    ), f"image address taken in cycle {burst.aw_cycle} during initialization"
    assert resp == SLVERR, f"image write with empty bounds after reset answered {resp}"
    read = await image_read
    assert int(read.resp) == SLVERR and not any(
        read.data
    ), "image read not answered with SLVERR"
    coverage.sample_reset_first_access("image_write")
    coverage.sample_reset_first_access("image_read")
    assert await test.control.read(regs.INT_ENABLE) == IRQ_MASK
    assert await test.control.read(regs.INT_STATUS) & regs.INT_IMAGE_ERROR
    assert dut.irq.value == 1, "interrupt low with IMAGE_ERROR set and enabled"
    await test.control.write(regs.INT_STATUS, regs.INT_IMAGE_ERROR)
    await wait_cycles(dut, 2)
    assert dut.irq.value == 0, "interrupt high after INT_STATUS was cleared"
    assert await test.control.read(regs.COMMIT_STATUS) == 0
    assert await test.control.counter(regs.COUNT_COMMIT_REFUSALS) == 0
    state, pending = await test.control.region_state(0, 1)
    assert (state, pending) == (0, 0), f"region 1 state {state} with {pending} rows after reset"
    return first
