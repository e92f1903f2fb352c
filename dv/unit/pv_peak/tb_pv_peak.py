# =============================================================================
# tb_pv_peak.py : tq_pv_peak unit testbench at both histogram sizes
# =============================================================================
import math
import os
import pathlib
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
from common import tqrun  # noqa: E402

# =============================================================================
# Sizes, fields and schedule
# =============================================================================
SHIFT = int(os.environ.get("TQV_BIN_SHIFT", "2"))
NBIN = 1024 >> SHIFT
HIST_W = 22
HIST_MAX = (1 << HIST_W) - 1
WIN_MAX = 4
SUM_LIMIT = 65535

T_PEAK = 52
LATENCY = {2: 63, 5: 64}[SHIFT]
DEPTH = LATENCY - T_PEAK
TREE_CYC = {2: 4, 5: 3}[SHIFT]
# the search copy is read for the last time when the peak bins are fetched
FETCH = 2 + TREE_CYC
FRAME = 48

TAG_EV = (0, 8)
TAG_EPOCH = (8, 1)
TAG_BX = (9, 12)
CFG_W = 69
CFG_WIN = (40, 3)
CFG_PEAK_MIN = (43, 16)
VTX_BX = (0, 12)
VTX_Z0 = (12, 10)
VTX_SUM = (22, 16)


def field(value, lsb, width):
    return (value & ((1 << width) - 1)) << lsb


def bits(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


# =============================================================================
# Reference
# =============================================================================
def window_sums(hist, win):
    return [sum(hist[b:b + win]) for b in range(NBIN)]


def reference(hist, win, peak_min):
    """Peak search of the design specification, or None when no word is sent."""
    sums = window_sums(hist, win)
    best = max(sums)
    peak = sums.index(best)
    if best == 0 or best < peak_min:
        return None
    num = sum(k * hist[peak + k] for k in range(win) if peak + k < NBIN)
    quotient = (num << SHIFT) // best
    z0 = (peak << SHIFT) - 512 + (1 << (SHIFT - 1)) + quotient
    return {"peak": peak, "s": best, "num": num, "q": quotient, "z0": z0,
            "sum": min(best, SUM_LIMIT)}


def mean_z0(hist, peak, win):
    """Weighted mean of the window's bin centres in double precision, rounded half up."""
    weight = 0.0
    moment = 0.0
    for b in range(peak, min(peak + win, NBIN)):
        centre = (b << SHIFT) - 512 + ((1 << SHIFT) - 1) / 2.0
        weight += hist[b]
        moment += hist[b] * centre
    return math.floor(moment / weight + 0.5)


def pack_word(result, bx):
    return (field(bx, *VTX_BX) | field(result["z0"], *VTX_Z0) | field(result["sum"], *VTX_SUM))


def pack_search(hist):
    value = 0
    for b, count in enumerate(hist):
        value |= count << (b * HIST_W)
    return value


def cfg_word(rng, win, peak_min):
    word = rng.getrandbits(CFG_W)
    word &= ~field(-1, *CFG_WIN) & ~field(-1, *CFG_PEAK_MIN)
    return word | field(win, *CFG_WIN) | field(peak_min, *CFG_PEAK_MIN)


# =============================================================================
# Harness
# =============================================================================
class Bench:
    """Drives search, start and the banks cycle by cycle and checks every output cycle."""

    def __init__(self, dut, seed, banks=((3, 1), (3, 1))):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.search = {}
        self.starts = {}
        self.resets = set()
        self.events = []
        self.banks = [cfg_word(self.rng, *bank) for bank in banks]
        self.bank_noise = None
        self.words = {}
        self.stats = {}
        self.errors = []
        self.checked = 0
        self.poison = None
        self.last_search = None

    async def start(self, clock=True, reset=4):
        if clock:
            cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        assert len(self.dut.search) == NBIN * HIST_W, "bench and build disagree on the size"
        self.resets.update(range(reset))
        await FallingEdge(self.dut.clk)

    def config(self, epoch):
        word = self.banks[epoch]
        return bits(word, *CFG_WIN), bits(word, *CFG_PEAK_MIN)

    def add_event(self, start, hist, epoch=0, bx=None, hold=FRAME):
        """Start an event on cycle start whose search copy holds for hold cycles."""
        bx = self.rng.getrandbits(12) if bx is None else bx
        value = pack_search(hist)
        for cycle in range(start, start + hold):
            self.search[cycle] = value
        tag = field(len(self.events), *TAG_EV) | field(epoch, *TAG_EPOCH) | field(bx, *TAG_BX)
        self.starts[start] = tag
        win, peak_min = self.config(epoch)
        want = reference(hist, win, peak_min)
        self.events.append({"start": start, "hist": hist, "epoch": epoch, "bx": bx,
                            "win": win, "peak_min": peak_min, "want": want})
        return want

    def add_events(self, first, hists, spacing=FRAME, epochs=None):
        for n, hist in enumerate(hists):
            epoch = epochs[n] if epochs else 0
            hold = FRAME if spacing >= FRAME else spacing
            self.add_event(first + n * spacing, hist, epoch, hold=hold)
        return first + len(hists) * spacing

    def add_reset(self, first, length):
        self.resets.update(range(first, first + length))

    def expect(self):
        """Words and status pulses of the events that no reset cuts."""
        for event in self.events:
            start = event["start"]
            word_alive = not any(c in self.resets for c in range(start, start + DEPTH))
            stat_alive = word_alive and start + DEPTH not in self.resets
            event["alive"] = word_alive
            if not word_alive:
                continue
            if event["want"] is not None:
                self.words[start + DEPTH] = (event, pack_word(event["want"], event["bx"]))
            if stat_alive:
                self.stats[start + DEPTH + 1] = (event, "sent" if event["want"] else "none")

    def drive(self):
        rng = self.rng
        dut = self.dut
        value = self.search.get(self.cycle)
        if value is None:
            if self.poison is None:
                self.poison = rng.getrandbits(NBIN * HIST_W)
            value = self.poison
        else:
            self.poison = None
        if value != self.last_search:
            dut.search.value = value
            self.last_search = value
        tag = self.starts.get(self.cycle)
        dut.start.value = int(tag is not None)
        dut.start_tag.value = rng.getrandbits(21) if tag is None else tag
        banks = list(self.banks)
        if self.bank_noise is not None:
            banks[self.bank_noise] = rng.getrandbits(CFG_W)
        dut.cfg_bank0.value = banks[0]
        dut.cfg_bank1.value = banks[1]
        dut.rst_n.value = int(self.cycle not in self.resets)

    def sample(self):
        dut = self.dut
        cycle = self.cycle
        if cycle <= min(self.resets):
            return
        valid = int(dut.m_vtx_tvalid.value)
        data = dut.m_vtx_tdata.value.to_unsigned()
        last = int(dut.m_vtx_tlast.value)
        no_vtx = int(dut.stat_no_vtx.value)
        sent = int(dut.stat_vtx_sent.value)

        expected = self.words.pop(cycle, None)
        if expected is None:
            if valid or data or last:
                self.errors.append(f"cycle {cycle}: unexpected word valid {valid} last {last} "
                                   f"data {data:#x}")
        else:
            event, word = expected
            self.checked += 1
            event["got"] = data if valid else None
            if not (valid and last and data == word):
                got = (f"z0 {signed(bits(data, *VTX_Z0), 10)} sum {bits(data, *VTX_SUM)} "
                       f"bx {bits(data, *VTX_BX)}")
                want = event["want"]
                self.errors.append(
                    f"cycle {cycle}: event {self.events.index(event)} W {event['win']} "
                    f"peak {want['peak']} S {want['s']} N {want['num']} q {want['q']}: "
                    f"valid {valid} last {last} {got}, want z0 {want['z0']} sum {want['sum']} "
                    f"bx {event['bx']}")

        status = self.stats.pop(cycle, None)
        want_sent = int(status is not None and status[1] == "sent")
        want_none = int(status is not None and status[1] == "none")
        if (sent, no_vtx) != (want_sent, want_none):
            self.errors.append(f"cycle {cycle}: stat_vtx_sent {sent} stat_no_vtx {no_vtx}, "
                               f"want {want_sent} {want_none}")

    async def run(self, extra=4):
        self.expect()
        end = max(list(self.words) + list(self.stats) + list(self.starts) + [self.cycle]) + extra
        while self.cycle <= end:
            self.sample()
            self.drive()
            await FallingEdge(self.dut.clk)
            self.cycle += 1

    def finish(self, min_checked):
        assert not self.errors, "\n".join(self.errors[:20]) + f"\n{len(self.errors)} mismatches"
        assert not self.words and not self.stats, "checks never ran"
        assert self.checked >= min_checked, f"only {self.checked} words checked"

        # Z0 against double precision for every word
        for event in self.events:
            want = event["want"]
            if want is None or not event["alive"]:
                continue
            exact = mean_z0(event["hist"], want["peak"], event["win"])
            assert want["z0"] == exact, f"reference z0 {want['z0']}, double precision {exact}"
            assert -512 + (1 << (SHIFT - 1)) <= want["z0"] <= 512 - (1 << (SHIFT - 1))
        self.dut._log.info(f"{self.checked} words checked at {NBIN} bins")
        return self.checked


async def begin(dut, seed, clock=True, **kwargs):
    """A bench for one run; later runs of the same test keep the running clock."""
    bench = Bench(dut, seed, **kwargs)
    await bench.start(clock)
    return bench


# =============================================================================
# Stimulus
# =============================================================================
def empty():
    return [0] * NBIN


def with_bins(entries):
    hist = empty()
    for b, count in entries:
        hist[b] = count
    return hist


def noise(rng, hist, level, fill=0.3):
    """Adds small counts to a fraction of the bins, keeping the largest window on top."""
    for b in range(NBIN):
        if rng.random() < fill:
            hist[b] += rng.randint(0, level)
    return hist


def random_window(rng, win, top=HIST_MAX):
    """A peak of win bins at a random place over a lower background."""
    hist = empty()
    scale = rng.choice([16, 1000, 50000, top])
    for b in range(NBIN):
        if rng.random() < rng.choice([0.0, 0.1, 0.5]):
            hist[b] = rng.randint(0, max(1, scale // 8))
    peak = rng.randrange(NBIN)
    for k in range(rng.randint(1, WIN_MAX)):
        if peak + k < NBIN and rng.random() < 0.8:
            hist[peak + k] = rng.randint(0, scale)
    return hist


def random_hist(rng):
    kind = rng.random()
    if kind < 0.3:
        return [rng.randint(0, HIST_MAX) for _ in range(NBIN)]
    if kind < 0.5:
        return [rng.choice([0, 0, 0, rng.randint(0, 40)]) for _ in range(NBIN)]
    return random_window(rng, WIN_MAX)


def tie(rng, win):
    """Two or more windows with the same largest sum at random places.

    The windows are 2W + 1 bins apart and cleared around, so no window holds
    parts of two of them and none passes their sum.
    """
    hist = [rng.randint(0, 30) for _ in range(NBIN)]
    level = rng.randint(1000, 100000)
    count = rng.randint(2, 4)
    while True:
        places = sorted(rng.sample(range(NBIN - win + 1), count))
        if all(b - a >= 2 * win + 1 for a, b in zip(places, places[1:])):
            break
    for place in places:
        for b in range(max(0, place - win), min(NBIN, place + 2 * win)):
            hist[b] = 0
    for place in places:
        remaining = level
        for k in range(win - 1):
            share = rng.randint(0, remaining)
            hist[place + k] += share
            remaining -= share
        hist[place + win - 1] += remaining
    return hist


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def edge_bins(dut):
    """All weight in bin 0, in the last bin, and top-edge windows past the last bin."""
    for win in range(1, WIN_MAX + 1):
        bench = await begin(dut, win, win == 1, banks=((win, 1), (win, 1)))
        rng = bench.rng
        cases = []
        for count in (1, 2, 3, 1000, HIST_MAX):
            cases.append(with_bins([(0, count)]))
            cases.append(with_bins([(NBIN - 1, count)]))
        # a wrap to bin 0 would make the top windows win
        cases.append(with_bins([(0, 10), (NBIN - 1, 10)]))
        cases.append(with_bins([(0, 7), (1, 7), (NBIN - 1, 10)]))
        cases.append(with_bins([(NBIN - 2, 5), (NBIN - 1, 9), (0, 8), (1, 5)]))
        cases.append(with_bins([(NBIN - 3, 1), (NBIN - 2, 2), (NBIN - 1, 3)]))
        cases.append(with_bins([(NBIN - 1 - k, rng.randint(1, HIST_MAX)) for k in range(4)]))
        cases.append(with_bins([(k, rng.randint(1, HIST_MAX)) for k in range(4)]))
        cases.append(noise(rng, with_bins([(NBIN - 1, 5000)]), 100))
        wants = [reference(h, win, 1) for h in cases]
        assert any(w["peak"] == NBIN - win for w in wants)
        assert any(w["peak"] == 0 for w in wants)
        bench.add_events(4, cases)
        await bench.run()
        bench.finish(len(cases))
        dut.rst_n.value = 0
        await FallingEdge(dut.clk)


@cocotb.test()
async def equal_windows(dut):
    """Equal largest sums anywhere in the tree, the lowest bin winning."""
    for win in (1, 2, 3, 4):
        bench = await begin(dut, 10 + win, win == 1, banks=((win, 1), (win, 1)))
        rng = bench.rng
        cases = [tie(rng, win) for _ in range(40)]
        # two equal bins meeting at every level of the tree, and all bins alike
        for level in range(10 - SHIFT):
            span = 1 << level
            if span < win:
                continue
            for _ in range(3):
                low = rng.randrange(0, NBIN - span)
                cases.append(with_bins([(low, 500), (low + span, 500)]))
        cases.append(with_bins([(0, 9), (NBIN // 2, 9)]))
        cases.append(with_bins([(NBIN // 2 - win, 9), (NBIN // 2, 9)]))
        cases.append([77] * NBIN)
        cases.append([HIST_MAX] * NBIN)
        for hist in cases:
            sums = window_sums(hist, win)
            assert sums.count(max(sums)) >= 2
        bench.add_events(5, cases)
        await bench.run()
        bench.finish(len(cases))
        dut.rst_n.value = 0
        await FallingEdge(dut.clk)


@cocotb.test()
async def peak_min_and_empty(dut):
    """S of zero, S on either side of PEAK_MIN, and PEAK_MIN of zero."""
    for peak_min in (0, 1, 2, 100, 65535):
        bench = await begin(dut, 20 + peak_min % 7, peak_min == 0,
                            banks=((3, peak_min), (1, peak_min)))
        rng = bench.rng
        cases = [empty(), empty()]
        for level in {peak_min - 1, peak_min, peak_min + 1}:
            if level < 0:
                continue
            cases.append(with_bins([(rng.randrange(NBIN), level)]))
            place = rng.randrange(NBIN - 3)
            split = rng.randint(0, level)
            cases.append(with_bins([(place, split), (place + 2, level - split)]))
        epochs = [n % 2 for n in range(len(cases))]
        bench.add_events(7, cases, epochs=epochs)
        await bench.run()
        nones = sum(1 for e in bench.events if e["want"] is None)
        assert nones >= 2
        bench.finish(len(cases) - nones)
        dut.rst_n.value = 0
        await FallingEdge(dut.clk)


@cocotb.test()
async def sum_saturation(dut):
    """SUM at 65534, 65535, 65536 and the largest bins."""
    bench = await begin(dut, 30, banks=((4, 1), (2, 1)))
    rng = bench.rng
    cases = []
    epochs = []
    for total in (65534, 65535, 65536, 65537, 1 << 20, HIST_MAX, 2 * HIST_MAX, 4 * HIST_MAX):
        for epoch, win in ((0, 4), (1, 2)):
            if total > win * HIST_MAX:
                continue
            place = rng.randrange(NBIN - win + 1)
            hist = empty()
            remaining = total
            for k in range(win):
                share = min(HIST_MAX, remaining) if k == win - 1 else rng.randint(
                    max(0, remaining - (win - 1 - k) * HIST_MAX), min(HIST_MAX, remaining))
                hist[place + k] = share
                remaining -= share
            assert remaining == 0
            cases.append(hist)
            epochs.append(epoch)
    cases.append([HIST_MAX] * NBIN)
    epochs.append(0)
    cases.append([HIST_MAX] * NBIN)
    epochs.append(1)
    bench.add_events(4, cases, epochs=epochs)
    wants = [e["want"] for e in bench.events]
    assert any(w["s"] == 65535 and w["sum"] == 65535 for w in wants)
    assert any(w["s"] == 65536 and w["sum"] == 65535 for w in wants)
    assert any(w["s"] == 4 * HIST_MAX for w in wants)
    await bench.run()
    bench.finish(len(cases))


@cocotb.test()
async def quotient_edges(dut):
    """Weighted means on both sides of every rounding step and at the window ends."""
    for win in (2, 3, 4):
        bench = await begin(dut, 40 + win, win == 2, banks=((win, 1), (win, 1)))
        rng = bench.rng
        cases = []
        for _ in range(60):
            place = rng.randrange(NBIN - win + 1)
            total = rng.choice([1, 2, 3, 5, 7, 12, 100, rng.randint(1, HIST_MAX)])
            hist = empty()
            # the whole weight on one bin of the window gives q on a bin centre
            k = rng.randrange(win)
            hist[place + k] = total
            cases.append(hist)
        for _ in range(60):
            place = rng.randrange(NBIN - win + 1)
            hist = empty()
            for k in range(win):
                hist[place + k] = rng.randint(0, rng.choice([3, 50, HIST_MAX]))
            if sum(hist) == 0:
                hist[place] = 1
            cases.append(hist)
        bench.add_events(4, cases, spacing=FETCH + 1)
        await bench.run()
        quotients = {e["want"]["q"] for e in bench.events}
        assert 0 in quotients and (win - 1) << SHIFT in quotients
        bench.finish(len(cases))
        dut.rst_n.value = 0
        await FallingEdge(dut.clk)


@cocotb.test()
async def random_frames(dut):
    """Random histograms every 48 cycles, one epoch per bank with its own W."""
    bench = await begin(dut, 50, banks=((1, 1), (4, 2)))
    rng = bench.rng
    cases = [random_hist(rng) for _ in range(120)]
    epochs = [rng.getrandbits(1) for _ in cases]
    bench.add_events(9, cases, epochs=epochs)
    await bench.run()
    bench.finish(100)


@cocotb.test()
async def random_windows(dut):
    """Random windows of every W, events as close as the fetch cycle allows."""
    for win in range(1, WIN_MAX + 1):
        bench = await begin(dut, 60 + win, win == 1, banks=((win, win), (5 - win, 1)))
        rng = bench.rng
        cases = [random_window(rng, win) for _ in range(150)]
        epochs = [rng.getrandbits(1) for _ in cases]
        cycle = 4
        for hist, epoch in zip(cases, epochs):
            spacing = rng.choice([FETCH + 1, FETCH + 1, FETCH + 2, 20, FRAME])
            bench.add_event(cycle, hist, epoch, hold=min(spacing, FRAME))
            cycle += spacing
        await bench.run()
        bench.finish(100)
        dut.rst_n.value = 0
        await FallingEdge(dut.clk)


@cocotb.test()
async def epoch_every_cycle(dut):
    """A start on every cycle over one search copy, epochs and W changing per event."""
    bench = await begin(dut, 70, banks=((1, 50), (4, 3000)))
    rng = bench.rng
    hist = random_window(rng, 4, top=3000)
    hist[rng.randrange(NBIN)] = 2000
    count = 200
    first = 6
    for n in range(count):
        epoch = rng.getrandbits(1)
        bench.add_event(first + n, hist, epoch, hold=1)
    for cycle in range(first, first + count + DEPTH):
        bench.search[cycle] = pack_search(hist)
    await bench.run()
    bench.finish(count // 4)

    # events of epoch 0 alone, with bank 1 changing on every cycle
    bench = await begin(dut, 71, False, banks=((2, 1), (3, 1)))
    bench.bank_noise = 1
    cases = [random_hist(rng) for _ in range(30)]
    bench.add_events(4, cases, spacing=FRAME // 2)
    await bench.run()
    bench.finish(20)


@cocotb.test()
async def reset_mid_pipeline(dut):
    """rst_n at every offset of the pipeline, and a start on the first cycle after it."""
    bench = await begin(dut, 80, banks=((3, 1), (2, 1)))
    rng = bench.rng
    cycle = 6
    for offset in range(-1, DEPTH + 3):
        start = cycle
        bench.add_event(start, random_window(rng, 3), rng.getrandbits(1))
        length = rng.choice([1, 1, 2, 3])
        cut = start + offset
        bench.add_reset(cut, length)
        # the next event starts on the first cycle after the reset, or later
        cycle = max(cut + length + (0 if offset % 2 else rng.randint(1, 9)), start + FETCH + 1)
        if offset % 2 == 0:
            bench.add_event(cycle, random_window(rng, 3), rng.getrandbits(1),
                            hold=FRAME)
            cycle += FRAME
    await bench.run()
    alive = [e for e in bench.events if e["alive"]]
    cut = [e for e in bench.events if not e["alive"]]
    assert cut and alive
    # a word on the first reset cycle is still sent
    assert any(e["start"] + DEPTH in bench.resets and e["start"] + DEPTH - 1 not in bench.resets
               and e["want"] for e in alive)
    bench.finish(len([e for e in alive if e["want"]]))


# =============================================================================
# Runner
# =============================================================================
if __name__ == "__main__":
    sources = tqrun.read_filelist(tqrun.RTL / "tq_pv_peak.f")
    sources.append(str(tqrun.ROOT / "dv" / "sva" / "tq_pv_peak_chk.sv"))
    failed = 0
    # full size with the header's default, then the layout size, which builds
    # other logic and stays out of the coverage figures
    for shift, defines in ((2, []), (5, ["-DTQV_BIN_SHIFT=5"])):
        os.environ["TQV_BIN_SHIFT"] = str(shift)
        if defines:
            os.environ.pop("TQ_COVERAGE", None)
        try:
            tqrun.run_bench(f"pv_peak_{1024 >> shift}", "tq_pv_peak", sources, "tb_pv_peak",
                            HERE, extra_args=defines)
        except SystemExit as stop:
            failed += stop.code != 0
    sys.exit(1 if failed else 0)
