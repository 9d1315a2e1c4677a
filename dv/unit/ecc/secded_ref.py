"""Extended Hamming reference for the codeword {parity, check, data}."""


def check_width(data_w: int) -> int:
    r = 1
    while (1 << r) < data_w + r + 1:
        r += 1
    return r


def code_width(data_w: int) -> int:
    return data_w + check_width(data_w) + 1


def data_positions(data_w: int) -> list[int]:
    last = data_w + check_width(data_w)
    positions = [p for p in range(1, last + 1) if p & (p - 1)]
    assert len(positions) == data_w
    return positions


def encode(data: int, data_w: int) -> int:
    assert 0 <= data < (1 << data_w)
    r = check_width(data_w)
    check = 0
    for index, position in enumerate(data_positions(data_w)):
        if (data >> index) & 1:
            check ^= position
    parity = (bin(data).count("1") + bin(check).count("1")) & 1
    return data | (check << data_w) | (parity << (data_w + r))
