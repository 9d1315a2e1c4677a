import itertools
import random

import cocotb
from cocotb.triggers import Timer

import secded_ref


async def apply_data(dut, data):
    dut.i_data.value = data
    await Timer(1, unit="ns")
    return int(dut.o_code.value)


async def apply_code(dut, code):
    dut.i_code.value = code
    await Timer(1, unit="ns")
    return (
        int(dut.o_data.value),
        int(dut.o_corrected.value),
        int(dut.o_uncorrectable.value),
    )


def widths(dut):
    data_w = int(dut.DATA_W.value)
    return data_w, secded_ref.code_width(data_w)


def sample_words(data_w, count):
    rng = random.Random(data_w)
    words = [0, (1 << data_w) - 1]
    words += [rng.getrandbits(data_w) for _ in range(count)]
    return words


@cocotb.test()
async def encode_matches_reference(dut):
    data_w, code_w = widths(dut)
    assert len(dut.o_code) == code_w
    words = sample_words(data_w, 200) + [1 << i for i in range(data_w)]
    for data in words:
        code = await apply_data(dut, data)
        assert code == secded_ref.encode(data, data_w), f"data {data:#x}"
    assert await apply_data(dut, 0) == 0


@cocotb.test()
async def clean_and_single_flips(dut):
    data_w, code_w = widths(dut)
    for data in sample_words(data_w, 3):
        code = secded_ref.encode(data, data_w)
        assert await apply_code(dut, code) == (data, 0, 0), f"clean {data:#x}"
        for position in range(code_w):
            result = await apply_code(dut, code ^ (1 << position))
            assert result == (data, 1, 0), f"data {data:#x} flip {position}"


@cocotb.test()
async def every_double_flip(dut):
    data_w, code_w = widths(dut)
    rng = random.Random(data_w + 1)
    count = 2 if code_w <= 64 else 1
    for _ in range(count):
        data = rng.getrandbits(data_w)
        code = secded_ref.encode(data, data_w)
        for first, second in itertools.combinations(range(code_w), 2):
            _, corrected, uncorrectable = await apply_code(
                dut, code ^ (1 << first) ^ (1 << second)
            )
            assert (corrected, uncorrectable) == (0, 1), (
                f"data {data:#x} flips {first} {second}"
            )
