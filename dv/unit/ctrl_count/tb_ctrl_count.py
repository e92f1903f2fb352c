# =============================================================================
# tb_ctrl_count.py : tq_ctrl_count saturating counter testbench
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

COUNT_W = 32
COUNT_MAX = (1 << COUNT_W) - 1
WIDE_INC_W = 10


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


# =============================================================================
# Driver and monitor
# =============================================================================
class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = Counter()
        self.inc_max = (1 << len(dut.inc)) - 1
        self.cycles = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.dut.clear.value = 0
        self.dut.inc.value = 0
        self.dut.rst_n.value = 0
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

        Reaching saturation by counting takes 2^32 increments, which is not
        practical in simulation, so the register is written directly.
        """
        self.dut.count_reg.value = value
        self.model.value = value
        await self.step()

    def random_inc(self):
        return self.rng.choice([0, 1, self.inc_max, self.rng.randint(0, self.inc_max)])


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def increments(dut):
    """Random increments from reset, with idle cycles."""
    bench = Bench(dut, 1)
    await bench.start()
    for _ in range(2000):
        await bench.step(inc=bench.random_inc())
    assert bench.model.value > 500


@cocotb.test()
async def saturation(dut):
    """Increments that reach, cross and sit at 2^32 - 1."""
    bench = Bench(dut, 2)
    await bench.start()
    inc_max = bench.inc_max

    # exactly to the top, then hold there
    await bench.deposit(COUNT_MAX - inc_max)
    await bench.step(inc=inc_max)
    assert bench.model.value == COUNT_MAX
    for inc in (0, 1, inc_max, 0):
        await bench.step(inc=inc)

    # one past the top
    await bench.deposit(COUNT_MAX)
    await bench.step(inc=1)
    await bench.deposit(COUNT_MAX - inc_max + 1)
    await bench.step(inc=inc_max)
    assert bench.model.value == COUNT_MAX

    # random approach from just below the top
    for _ in range(20):
        await bench.deposit(COUNT_MAX - bench.rng.randint(0, 4 * inc_max))
        for _ in range(400):
            await bench.step(inc=bench.random_inc())
            if bench.model.value == COUNT_MAX:
                break
        assert bench.model.value == COUNT_MAX
        await bench.step(inc=bench.random_inc())


@cocotb.test()
async def clear(dut):
    """Clear alone, and a clear meeting an increment keeps the increment."""
    bench = Bench(dut, 3)
    await bench.start()
    for _ in range(20):
        await bench.step(inc=bench.random_inc())

    await bench.step(clear=1)
    assert bench.model.value == 0
    await bench.step(inc=1)

    for inc in (1, bench.inc_max, bench.rng.randint(1, bench.inc_max)):
        await bench.step(inc=bench.random_inc())
        await bench.step(inc=inc, clear=1)
        assert bench.model.value == inc

    # from saturation
    await bench.deposit(COUNT_MAX)
    await bench.step(inc=bench.inc_max, clear=1)
    assert bench.model.value == bench.inc_max
    await bench.deposit(COUNT_MAX)
    await bench.step(clear=1)

    # held clear, then random traffic
    for _ in range(3):
        await bench.step(inc=bench.random_inc(), clear=1)
    for _ in range(500):
        await bench.step(inc=bench.random_inc(), clear=int(bench.rng.random() < 0.05))


@cocotb.test()
async def reset_mid_count(dut):
    """Reset under increments and clears, then an increment on the first cycle after."""
    bench = Bench(dut, 4)
    await bench.start()
    for _ in range(3):
        for _ in range(30):
            await bench.step(inc=bench.random_inc())
        for _ in range(bench.rng.randint(1, 3)):
            await bench.step(inc=bench.random_inc(), clear=bench.rng.getrandbits(1), rst_n=0)
        await bench.step(inc=bench.inc_max)
        assert bench.model.value == bench.inc_max

    await bench.deposit(COUNT_MAX)
    await bench.step(inc=1, rst_n=0)
    await bench.step(inc=1)
    assert bench.model.value == 1


@cocotb.test()
async def saturation_single_steps(dut):
    """Single increments up to 2^32 - 1, held there, then cleared with and without an increment."""
    bench = Bench(dut, 5)
    await bench.start()
    await bench.deposit(COUNT_MAX - 3)
    for _ in range(8):
        await bench.step(inc=1)
    assert bench.model.value == COUNT_MAX
    await bench.step(inc=0)
    await bench.step(inc=1, clear=1)
    assert bench.model.value == 1
    await bench.deposit(COUNT_MAX)
    await bench.step(inc=0, clear=1)
    assert bench.model.value == 0


@cocotb.test()
async def random_with_resets(dut):
    """Random single increments, clears and resets, near zero and near the top."""
    bench = Bench(dut, 6)
    await bench.start()
    rng = bench.rng
    for step in range(3000):
        if step % 500 == 250:
            await bench.deposit(COUNT_MAX - rng.randrange(4))
        draw = rng.random()
        await bench.step(inc=int(rng.random() < 0.6), clear=int(draw < 0.05),
                         rst_n=int(draw < 0.98))
    assert bench.cycles > 3000

if __name__ == "__main__":
    sources = tqrun.read_filelist(tqrun.RTL / "tq_ctrl.f")
    for inc_w in (1, WIDE_INC_W):
        tqrun.run_bench(f"ctrl_count_inc{inc_w}", "tq_ctrl_count", sources, "tb_ctrl_count", HERE,
                        parameters={"INC_W": inc_w})
