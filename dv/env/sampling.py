import cocotb
from cocotb.triggers import RisingEdge

from .clocking import cycle_now

# bits of sk_tb_top's tb_sample word, most significant first, so that each
# name's position is its index in the word's bit string
SAMPLE_NAMES = (
    "rst_n",
    "key_tvalid",
    "key_tready",
    "res_tvalid",
    "res_tready",
    "s_csr_awvalid",
    "s_csr_awready",
    "s_csr_wvalid",
    "s_csr_wready",
    "s_csr_arvalid",
    "s_csr_arready",
    "s_csr_rvalid",
    "s_csr_rready",
    "s_csr_bvalid",
    "s_csr_bready",
    "s_img_awvalid",
    "s_img_awready",
    "s_img_wvalid",
    "s_img_wready",
    "s_img_arready",
    "s_img_rvalid",
    "s_img_bvalid",
    "s_img_bready",
)
BIT = {name: index for index, name in enumerate(SAMPLE_NAMES)}
RST_N = BIT["rst_n"]
KEY_TVALID = BIT["key_tvalid"]
KEY_TREADY = BIT["key_tready"]
RES_TVALID = BIT["res_tvalid"]
RES_TREADY = BIT["res_tready"]


def read_int(handle):
    """int(handle.value), without building a LogicArray when every bit is 0 or 1."""
    try:
        return int(handle._handle.get_signal_val_binstr(), 2)
    except ValueError:
        # X, Z, L and H take cocotb's own conversion, which resolves L and H
        # and raises on the rest
        return int(handle.value)


def read_bits(handle):
    """str(handle.value) of a vector, its bits most significant first."""
    return handle._handle.get_signal_val_binstr()


def is_high(handle):
    """handle.value == 1 for a one-bit signal."""
    return handle._handle.get_signal_val_binstr() == "1"


async def sample_every_cycle(steps):
    """Calls each step with the cycle number and the bit string of tb_sample
    after every rising clock edge, in the order given.

    A character of the string is "1" exactly where ``value == 1`` holds for its
    signal, and "0" exactly where ``value == 0`` does.
    """
    dut = cocotb.top
    word = dut.tb_sample._handle
    edge = RisingEdge(dut.clk)
    while True:
        await edge
        cycle = cycle_now()
        bits = word.get_signal_val_binstr()
        for step in steps:
            step(cycle, bits)
