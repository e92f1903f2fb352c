# =============================================================================
# tb_chain.py : tq_pfc followed by tq_jetmet, chained testbench
# =============================================================================
import pathlib
import sys

import cocotb

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(ROOT / "dv" / "top"))

import drivers  # noqa: E402
import topenv  # noqa: E402
from jmenv import FRAME, LATENCY, JetMetEnv, Stimulus, words  # noqa: E402

PFC_LATENCY = topenv.LATENCY
PREFIX = "jm_"


def jetmet_slots(result, n_cycles):
    """tq_pfc's frames from its model as tq_jetmet slots, on tq_pfc's own cycles.

    Slots run from the first frame for as long as the trace lasts, and a
    slot without a frame from the model is idle, as the streams are.
    """
    frames = {frame.header_cycle: frame for frame in result.frames}
    if not frames:
        raise ValueError("tq_pfc's model gave no frame")
    first = min(frames)
    out = []
    head = first
    while head + FRAME <= n_cycles:
        frame = frames.get(head)
        if frame is None:
            slot = words.Slot.idle()
        else:
            slot = words.Slot([[words.Beat(*beat) for beat in frame.beats[s]] for s in range(3)])
        out.append((head, slot))
        head += FRAME
    return out


@cocotb.test()
async def test_chain(dut):
    """Physics events through both blocks, against tq_pfc's model followed by jmmodel."""
    source = topenv.generator(1207)
    events = [source.pileup(n_pu=40, n_jets=3) for _ in range(10)] + [source.full()]
    trace = topenv.event_trace(events, gaps_seed=1208)
    last = trace.event_cycles[-1]
    trace.n_cycles = max(trace.n_cycles, last + PFC_LATENCY + LATENCY + 2 * FRAME)
    pfc = topenv.TopEnv(dut, trace, probes=False)

    stim = Stimulus()
    heads = []
    for head, slot in jetmet_slots(pfc.result, trace.n_cycles - FRAME):
        heads.append(stim.slot(slot, head=head, drive=False))
    stim.status_reads()
    if stim.n_cycles() > trace.n_cycles:
        raise ValueError(f"tq_jetmet accesses run to cycle {stim.n_cycles()}, the trace ends "
                         f"on {trace.n_cycles}")
    jetmet = JetMetEnv(dut, stim, prefix=PREFIX, drive=False)

    follow = cocotb.start_soon(jetmet.follow(drivers.RESET_CYCLES))
    await pfc.run()
    await follow

    # the first tq_pfc frame carries event 0 with ORBIT set, so both blocks
    # number the events alike
    latencies = []
    for cycle in jetmet.headers:
        number = jetmet.observed[cycle][1] >> 32
        if number >= len(trace.event_cycles):
            continue
        latencies.append(cycle - trace.event_cycles[number])
        out = jetmet.frame_at(cycle)
        flags = words.decode_out_header(jetmet.observed[cycle][1])
        jetmet.expect(out is not None and flags["bx"] == trace.bx[number],
                      f"event {number}: output header {flags}")
    jetmet.expect(len(latencies) == len(events),
                  f"{len(latencies)} output frames for {len(events)} chained events")
    jetmet.expect(set(latencies) == {PFC_LATENCY + LATENCY},
                  f"chain latencies {sorted(set(latencies))}, expected {PFC_LATENCY + LATENCY}")
    dut._log.info("chain latency over %d events, tq_pfc input header to m_jet header: %s cycles",
                  len(latencies), ", ".join(str(v) for v in sorted(set(latencies))))
    jetmet.expect(heads[0] == trace.event_cycles[0] + PFC_LATENCY,
                  f"tq_pfc's first frame on cycle {heads[0]}")
    jets = sum(1 for h in heads for w in (stim.outputs[h] or [])[1:13] if w)
    jetmet.expect(jets >= len(events), f"{jets} jets over {len(events)} chained events")
    failures = pfc.failures + jetmet.failures
    if failures:
        raise AssertionError(f"{len(failures)} check(s) failed, first: {failures[0]}")


# =============================================================================
# Runner
# =============================================================================
if __name__ == "__main__":
    import cocotb_tools.runner
    import tqrun

    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2
    sources = tqrun.read_filelist(tqrun.RTL / "tq_pfc.f")
    sources += tqrun.read_filelist(tqrun.RTL / "tq_jetmet.f")
    sources += sorted(str(path) for path in (ROOT / "dv" / "sva").glob("*.sv"))
    sources.append(str(HERE / "tq_chain.v"))
    tqrun.run_bench("tb_chain", "tq_chain", sources, "tb_chain", HERE)
