# =============================================================================
# tb_jm_ctrl_count.py : tq_jm_ctrl_count saturating counter testbench
# =============================================================================
import pathlib
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
from common import tqrun  # noqa: E402

COUNT_MAX = (1 << 32) - 1


# =============================================================================
# Reference counter
# =============================================================================
class Counter:
    def __init__(self):
        self.value = 0

    def step(self, rst_n, clear, inc):
        if not rst_n:
            self.value = 0
        elif clear:
            self.value = inc
        else:
            self.value = min(self.value + inc, COUNT_MAX)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = Counter()
        self.cycles = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.dut.clear.value = 0
        self.dut.inc.value = 0
        await FallingEdge(self.dut.clk)
        await self.step(rst_n=0)

    async def step(self, inc=0, clear=0, rst_n=1):
        """Drive one cycle, then compare the count it leaves."""
        self.dut.rst_n.value = rst_n
        self.dut.clear.value = clear
        self.dut.inc.value = inc
        await FallingEdge(self.dut.clk)
        self.model.step(rst_n, clear, inc)
        self.cycles += 1
        got = self.dut.value.value.to_unsigned()
        assert got == self.model.value, (
            f"cycle {self.cycles} inc={inc} clear={clear} rst_n={rst_n}: "
            f"count {got:#x} != {self.model.value:#x}")

    async def deposit(self, value):
        """Place the count register near the top.

        Counting to 2^32 takes too long in simulation, so the register is
        written directly.
        """
        self.dut.count_reg.value = value
        self.model.value = value
        await self.step()


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_saturation(dut):
    """The count stops at 2^32 - 1 and holds there."""
    b = Bench(dut, 1)
    await b.start()
    await b.deposit(COUNT_MAX - 3)
    for _ in range(8):
        await b.step(inc=1)
    assert b.model.value == COUNT_MAX
    await b.step(inc=0)
    await b.step(inc=1, clear=1)
    assert b.model.value == 1
    await b.deposit(COUNT_MAX)
    await b.step(inc=0, clear=1)
    assert b.model.value == 0


@cocotb.test()
async def test_random(dut):
    """Random increments, clears and resets, near zero and near the top."""
    b = Bench(dut, 2)
    await b.start()
    rng = b.rng
    for step in range(3000):
        if step % 500 == 250:
            await b.deposit(COUNT_MAX - rng.randrange(4))
        r = rng.random()
        await b.step(inc=int(rng.random() < 0.6), clear=int(r < 0.05), rst_n=int(r < 0.98))
    assert b.cycles > 3000


if __name__ == "__main__":
    tqrun.run_bench("jm_ctrl_count", "tq_jm_ctrl_count", [tqrun.RTL / "tq_jm_ctrl_count.v"],
                    "tb_jm_ctrl_count", HERE)
