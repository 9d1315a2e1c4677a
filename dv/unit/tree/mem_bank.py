"""Maintenance ports of a group of ECC memories, driven through the flat
vectors of a unit testbench, with a model of each memory's rows.

A request is held until its grant (valid and ready in one cycle), a read
returns two cycles after its grant, and a key read that finds a flipped row
is reported two cycles after its address cycle. A request is granted only
from the memory's stage, so never in the first cycle it is shown.
"""

from collections import deque

from cocotb.triggers import ReadOnly

import tree_ref

ROW_W = 16
INJ_POS_W = 10
MEM_ID_W = 7


def get_field(vector, index, bits):
    return (vector >> (index * bits)) & ((1 << bits) - 1)


def read_field(signal, index, bits):
    """Field of a packed vector whose other fields may hold unknown bits."""
    text = str(signal.value)
    top = len(text) - index * bits
    return int(text[top - bits : top], 2)


def join_fields(values, bits):
    word = 0
    for index, value in enumerate(values):
        word |= value << (index * bits)
    return word


class Memory:
    """One memory, or a port with no memory behind it when depth is 0."""

    def __init__(self, depth, data_w, mem_id):
        self.depth = depth
        self.data_w = data_w
        self.mem_id = mem_id
        self.code_w = tree_ref.code_width(data_w)
        self.rows = {}
        self.queue = deque()
        self.inject = None
        self.shown = None

    def row(self, row):
        return self.rows.get(row, (0, frozenset()))

    def status(self, row):
        flips = len(self.row(row)[1])
        return {0: "ok", 1: "corrected"}.get(flips, "uncorrectable")


class MemoryBank:
    def __init__(self, dut, memories, port_data_w=None):
        self.dut = dut
        self.memories = memories
        self.port_data_w = port_data_w or memories[0].data_w
        self.cycle = 0
        self.returns = {}
        self.reports = {}
        self.grants = 0
        self.blocked = 0
        self.injected = 0
        self.reads_checked = 0
        self.reports_checked = 0

    # requests

    def write(self, index, row, data):
        assert 0 <= row < self.memories[index].depth
        self.memories[index].queue.append(("write", row, data))

    def read(self, index, row):
        self.memories[index].queue.append(("read", row, None))

    def inject(self, index, positions):
        self.memories[index].inject = tuple(positions)

    def idle(self):
        return not self.returns and all(
            not memory.queue and memory.inject is None for memory in self.memories
        )

    # key reads seen by the levels

    def key_read(self, index, row):
        memory = self.memories[index]
        assert 0 <= row < memory.depth
        data, flips = memory.row(row)
        status = memory.status(row)
        if status != "ok":
            report = (status == "uncorrectable", memory.mem_id, row)
            self.reports.setdefault(self.cycle + 2, {})[index] = report
        return data, status

    # one cycle

    def check(self):
        """Compares the registered outputs of this cycle with the model."""
        dut = self.dut
        count = len(self.memories)
        rvalid = int(dut.o_mnt_rvalid.value)
        expected = self.returns.pop(self.cycle, {})
        if rvalid or expected:
            rcorrected = int(dut.o_mnt_rcorrected.value)
            runcorrectable = int(dut.o_mnt_runcorrectable.value)
        for index in range(count):
            want = expected.get(index)
            got = (rvalid >> index) & 1
            assert got == int(want is not None), f"cycle {self.cycle} memory {index}: rvalid {got}"
            if want is None:
                continue
            data, status = want
            flags = ((rcorrected >> index) & 1, (runcorrectable >> index) & 1)
            assert flags == {"ok": (0, 0), "corrected": (1, 0), "uncorrectable": (0, 1)}[status], (
                f"cycle {self.cycle} memory {index}: read flags {flags} for {status}"
            )
            if status != "uncorrectable":
                got_data = read_field(dut.o_mnt_rdata, index, self.port_data_w)
                assert got_data == data, f"cycle {self.cycle} memory {index}: read data"
            self.reads_checked += 1

        valid = int(dut.o_report_valid.value)
        uncorrectable = int(dut.o_report_uncorrectable.value)
        mem_id = int(dut.o_report_mem_id.value)
        row = int(dut.o_report_row.value)
        expected = self.reports.pop(self.cycle, {})
        for index in range(count):
            want = expected.get(index)
            got = (valid >> index) & 1
            assert got == int(want is not None), f"cycle {self.cycle} memory {index}: report {got}"
            if want is None:
                continue
            seen = (
                bool((uncorrectable >> index) & 1),
                get_field(mem_id, index, MEM_ID_W),
                get_field(row, index, ROW_W),
            )
            assert seen == want, f"cycle {self.cycle} memory {index}: report {seen}, want {want}"
            self.reports_checked += 1

    def drive(self):
        """Puts each memory's oldest request and injection on its port."""
        dut = self.dut
        heads = [memory.queue[0] if memory.queue else None for memory in self.memories]
        injects = [memory.inject for memory in self.memories]
        dut.i_mnt_valid.value = join_fields([int(head is not None) for head in heads], 1)
        dut.i_mnt_write.value = join_fields(
            [int(head is not None and head[0] == "write") for head in heads], 1
        )
        dut.i_mnt_row.value = join_fields([head[1] if head else 0 for head in heads], ROW_W)
        dut.i_mnt_data.value = join_fields(
            [head[2] if head and head[2] is not None else 0 for head in heads], self.port_data_w
        )
        dut.i_inj_valid.value = join_fields([int(inject is not None) for inject in injects], 1)
        dut.i_inj_two.value = join_fields(
            [int(inject is not None and len(inject) == 2) for inject in injects], 1
        )
        dut.i_inj_pos0.value = join_fields([inject[0] if inject else 0 for inject in injects], INJ_POS_W)
        dut.i_inj_pos1.value = join_fields(
            [inject[-1] if inject else 0 for inject in injects], INJ_POS_W
        )

    async def settle(self, key_reads):
        """Takes this cycle's grants after ReadOnly. key_reads is the set of
        memories that a key reads in this cycle."""
        await ReadOnly()
        dut = self.dut
        ready = int(dut.o_mnt_ready.value)
        taken = int(dut.o_inj_taken.value)
        init_done = int(dut.o_init_done.value)
        for index, memory in enumerate(self.memories):
            head = memory.queue[0] if memory.queue else None
            is_ready = (ready >> index) & 1
            # memories of different depths end their sweeps apart
            present = memory.depth > 0
            staged = head is not None and memory.shown == self.cycle - 1
            if init_done or not present:
                assert is_ready == int(present and index not in key_reads and staged), (
                    f"cycle {self.cycle} memory {index}: ready {is_ready}"
                )
            grant = head is not None and is_ready
            memory.shown = self.cycle if head is not None and not grant else None
            is_taken = (taken >> index) & 1
            assert is_taken == int(grant and head[0] == "write" and memory.inject is not None), (
                f"cycle {self.cycle} memory {index}: injection taken {is_taken}"
            )
            if head is not None and not grant:
                self.blocked += 1
            if not grant:
                continue
            memory.queue.popleft()
            self.grants += 1
            kind, row, data = head
            if kind == "write":
                flips = frozenset()
                if is_taken:
                    flips = frozenset(p for p in memory.inject if p < memory.code_w)
                    memory.inject = None
                    self.injected += 1
                memory.rows[row] = (data, flips)
            else:
                self.returns.setdefault(self.cycle + 2, {})[index] = (
                    memory.row(row)[0],
                    memory.status(row),
                )
