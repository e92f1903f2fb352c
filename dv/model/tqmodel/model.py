# =============================================================================
# model.py : transaction-level model of the correlator
# =============================================================================
import dataclasses

from . import algo, geom, words
from .config import FULL, Config
from .trace import FRAME, LATENCY, NPORT

PORT_TYPE = ("trk", "trk", "trk", "had", "had", "em", "em", "mu")
PORT_LINK = (0, 1, 2, 0, 1, 0, 1, 0)
TYPES = ("trk", "had", "em", "mu")

# -----------------------------------------------------------------------------
# Schedule offsets
# -----------------------------------------------------------------------------
T_ING_EVT = 51
T_VTX_LAST = 72
T_VTX_FREEZE = 74
T_OUT_IN = 117
VTX_SLOT_LIFE = 2 * FRAME

# cycles from a cause to the counter increment, from the interface specification
LAG_FRAMING = 2
LAG_SECTOR = 3
LAG_VTX = 2
LAG_TRUNC = 9

SCALARS = ("drop_trk", "drop_had", "drop_em", "drop_mu", "out_trunc", "vtx_missing",
           "vtx_late", "vtx_unmatched", "vtx_dup", "out_of_sector")
PER_PORT = ("align_err", "proto_err")


def empty_status():
    status = {name: 0 for name in SCALARS}
    for name in PER_PORT:
        status[name] = [0] * NPORT
    return status


@dataclasses.dataclass
class Frame:
    header_cycle: int
    event: int
    beats: list
    header: dict
    cut: object = None
    complete: bool = True

    def cycle(self, beat):
        return self.header_cycle + beat


@dataclasses.dataclass
class Result:
    frames: list
    status: dict
    events: list
    increments: list
    clears: list
    n_cycles: int
    sizes: object = FULL

    def status_at(self, cycle):
        """Counters as seen on cycle, from the increments of earlier cycles."""
        status = empty_status()
        start = max([c for c in self.clears if c < cycle], default=-1)
        for when, name, port, amount in self.increments:
            if start < when < cycle:
                if port is None:
                    status[name] += amount
                else:
                    status[name][port] += amount
        return status


def apply_write(bank, fields):
    for name, value in fields.items():
        if "." in name:
            table, index = name.split(".")
            getattr(bank, table)[int(index)] = int(value)
        elif name in ("res", "cdf"):
            setattr(bank, name, [int(v) for v in value])
        else:
            setattr(bank, name, int(value))


def _windows(pairs):
    cycles = set()
    for first, last in pairs:
        cycles.update(range(first, last + 1))
    return cycles


class Model:
    """Bit-accurate (mode "bit") or double-precision PUPPI (mode "float") model.

    cfg is the content of both configuration banks and of the staging
    registers before the first cycle. Register writes are a list of
    (cycle, {field: value}, commit); a field is a Config attribute name, or
    "res.i" / "cdf.i" for one table entry. commit True sets COMMIT, and a
    field "commit" writes it with its own value, so 0 cancels a pending
    update. A write on cycle c is visible from cycle c + 1, so it joins a
    snapshot taken on a later header cycle.

    Status increments are dated by the cycle on which the counters take
    them, as the interface specification lists: framing errors two cycles
    after their port cycle, out-of-sector objects three, vertex word errors
    two, drops on cycle 51, missing vertices on cycle 75 and output
    truncation on cycle 126 + 8r. An increment dated after the first
    aresetn cycle of its event is lost. Result.status_at(cycle) sums them.

    sizes gives the region capacities of the build, full size by default.
    """

    def __init__(self, cfg=None, mode="bit", writes=None, sizes=FULL):
        if mode not in ("bit", "float"):
            raise ValueError(mode)
        self.cfg = (cfg or Config()).copy()
        self.mode = mode
        self.writes = list(writes or [])
        self.sizes = sizes

    # -------------------------------------------------------------------------
    # Control: alignment, counters, snapshots
    # -------------------------------------------------------------------------
    def _control(self, trace, writes):
        areset = _windows(trace.resets)
        preset = _windows(getattr(trace, "presets", []))
        reset_starts = sorted(first for first, _ in trace.resets)
        writes = sorted(writes, key=lambda item: item[0])
        staging = self.cfg.copy()
        banks = [self.cfg.copy(), self.cfg.copy()]
        epoch = 0
        commit = False
        ref_port = staging.ref_port
        clears = []
        events = []
        segments = []
        aligned = False
        next_head = None
        state = {}
        wi = 0
        for t in range(trace.n_cycles):
            while wi < len(writes) and writes[wi][0] < t:
                _, fields, do_commit = writes[wi]
                fields = dict(fields)
                if "commit" in fields:
                    commit = bool(fields.pop("commit"))
                apply_write(staging, fields)
                if "ref_port" in fields:
                    ref_port = staging.ref_port
                if do_commit:
                    commit = True
                wi += 1
            if t in preset:
                staging = Config()
                ref_port = staging.ref_port
                commit = False
                clears.append(t)
                if t in areset:
                    banks = [Config(), Config()]
                    epoch = 0
            if t in areset:
                aligned = False
                continue
            if not aligned:
                beat = trace.ports[ref_port].get(t)
                if beat is None or not beat[2] or not words.decode_header(beat[0])["orbit"]:
                    continue
                aligned = True
                bx = words.decode_header(beat[0])["bx"]
                state = {"number": 0, "pos": 0, "bx": bx, "orbit_bx": bx, "orbit": 1}
                kill = next((c for c in reset_starts if c > t), None)
                segments.append({"align": t, "kill": kill, "events": []})
            elif t == next_head:
                length = banks[epoch].orbit_len
                state["number"] += 1
                if state["pos"] + 1 == length:
                    state.update(pos=0, bx=state["orbit_bx"], orbit=1)
                else:
                    state.update(pos=state["pos"] + 1, bx=(state["bx"] + 6) % 4096, orbit=0)
            else:
                continue
            if state["pos"] == 0 and commit:
                banks[1 - epoch] = staging.copy()
                epoch ^= 1
                commit = False
            record = {"number": state["number"], "head": t, "bx": state["bx"],
                      "orbit": state["orbit"], "epoch": epoch, "cfg": banks[epoch].copy(),
                      "kill": segments[-1]["kill"], "segment": len(segments) - 1}
            events.append(record)
            segments[-1]["events"].append(record)
            next_head = t + FRAME
        return events, segments, clears, areset

    # -------------------------------------------------------------------------
    # Vertex link
    # -------------------------------------------------------------------------
    @staticmethod
    def _count(log, segment, when, name):
        # an increment still in the pipeline when aresetn clears it is lost
        if segment["kill"] is None or when <= segment["kill"]:
            log.append((when, name, None, 1))

    def _vertex(self, trace, segments, areset, log):
        for t in sorted(trace.vtx):
            if t in areset:
                continue
            segment = next((s for s in segments
                            if s["align"] <= t and (s["kill"] is None or t < s["kill"])), None)
            if segment is None:
                continue
            word = words.decode_vertex(trace.vtx[t][0])
            slots = [e for e in segment["events"] if e["head"] <= t < e["head"] + VTX_SLOT_LIFE]
            match = [e for e in slots if e["bx"] == word["bx"]]
            if not match:
                self._count(log, segment, t + LAG_VTX, "vtx_unmatched")
                continue
            event = match[0]
            if t - event["head"] > T_VTX_LAST:
                self._count(log, segment, t + LAG_VTX, "vtx_late")
            elif "vtx_z0" in event:
                self._count(log, segment, t + LAG_VTX, "vtx_dup")
            else:
                event["vtx_z0"] = word["z0"]
                event["vtx_cycle"] = t

    # -------------------------------------------------------------------------
    # Link framing
    # -------------------------------------------------------------------------
    @staticmethod
    def _framing(trace, event, log):
        head = event["head"]
        accepted = []
        errors = [0] * NPORT
        for port in range(NPORT):
            beats = trace.ports[port]
            beat = beats.get(head)
            if beat is not None and beat[2]:
                is_open = not beat[1]
                dropped = False
                header = words.decode_header(beat[0])
                if header["bx"] != event["bx"] or header["orbit"] != event["orbit"]:
                    log.append((head + LAG_FRAMING, "align_err", port, 1))
            else:
                is_open = False
                dropped = True
                errors[port] += 1
                log.append((head + LAG_FRAMING, "proto_err", port, 1))
            for c in range(1, FRAME):
                beat = beats.get(head + c)
                error = False
                if beat is not None:
                    if beat[2]:
                        if not dropped:
                            error = True
                        dropped = True
                        is_open = False
                    elif dropped:
                        pass
                    elif is_open:
                        accepted.append((port, c, beat[0]))
                        if beat[1]:
                            is_open = False
                    else:
                        error = True
                if c == FRAME - 1 and is_open:
                    error = True
                if error:
                    errors[port] += 1
                    log.append((head + c + LAG_FRAMING, "proto_err", port, 1))
        return accepted, errors

    # -------------------------------------------------------------------------
    # Event datapath
    # -------------------------------------------------------------------------
    def _event(self, trace, event, log):
        cfg = event["cfg"]
        head = event["head"]
        accepted, errors = self._framing(trace, event, log)
        event["link_err"] = 1 if any(errors) else 0
        event["port_errors"] = errors

        # routing
        routed = [{kind: [] for kind in TYPES} for _ in range(geom.NREG)]
        for port, c, word in accepted:
            item = words.decode_object(word)
            kind = PORT_TYPE[port]
            regions = geom.route(item["eta"], item["phi"], cfg.phi_ctr)
            if not regions:
                log.append((head + c + LAG_SECTOR, "out_of_sector", None, 1))
                continue
            for region, leta, lphi, core in regions:
                record = {"pt": item["pt"], "eta": leta, "phi": lphi, "core": 1 if core else 0,
                          "cycle": c, "link": PORT_LINK[port], "port": port}
                if kind == "trk":
                    record["z0"] = item["z0"]
                routed[region][kind].append(record)

        # truncation
        capacity = self.sizes.capacity
        in_trunc = 0
        drops = {kind: 0 for kind in TYPES}
        regions = []
        for region in range(geom.NREG):
            lists = {}
            counts = {}
            for kind in TYPES:
                items = sorted(routed[region][kind],
                               key=lambda o: (-o["pt"], o["cycle"], o["link"]))
                counts[kind] = len(items)
                excess = len(items) - capacity[kind]
                if excess > 0:
                    drops[kind] += excess
                    in_trunc = 1
                lists[kind] = items[:capacity[kind]]
            regions.append({"region": region, "lists": lists, "routed": counts})
        for kind in TYPES:
            if drops[kind]:
                log.append((head + T_ING_EVT, "drop_" + kind, None, drops[kind]))
        event["in_trunc"] = in_trunc
        event["drops"] = drops

        # vertex
        if "vtx_z0" in event:
            z0, missing = event["vtx_z0"], 0
        else:
            z0, missing = cfg.z0_def, 1
            log.append((head + T_VTX_FREEZE + 1, "vtx_missing", None, 1))
        event["z0"] = z0
        event["vtx_miss"] = missing

        # regions
        for info in regions:
            region = info["region"]
            lists = info["lists"]
            charged, neutral, links = algo.link_region(lists["trk"], lists["had"], lists["em"],
                                                       lists["mu"], cfg, self.sizes)
            info["links"] = links
            info["neutral_link"] = [None if n is None else dict(n) for n in neutral]
            algo.associate(charged, z0, cfg)
            info["charged"] = charged
            info["puppi"] = algo.puppi_region(neutral, charged, cfg, region, self.mode)
            info["neutral"] = neutral
            info["weights"] = [None if n is None else n["weight"] for n in neutral]
            ranked, truncated = algo.rank_region(charged, neutral, self.sizes)
            info["ranked"] = ranked
            info["out_trunc"] = truncated
            if truncated:
                log.append((head + T_OUT_IN + 8 * region + LAG_TRUNC, "out_trunc", None, truncated))
        event["regions"] = regions
        return self._frame(event, regions, cfg)

    @staticmethod
    def _candidate_word(cand, region, cfg):
        eta, phi = geom.to_global(region, cand["eta"], cand["phi"], cfg.phi_ctr)
        if cand["id"] in (words.ID_NE_HAD, words.ID_PHOTON):
            return words.encode_candidate(cand["pt"], eta, phi, cand["id"], cand["weight"], 0, 0)
        weight = 255 if cand["vtx"] else 0
        return words.encode_candidate(cand["pt"], eta, phi, cand["id"], weight, cand["vtx"],
                                      cand["z0"])

    def _frame(self, event, regions, cfg):
        header = words.encode_out_header(event["bx"], event["orbit"], event["vtx_miss"],
                                         event["in_trunc"], event["link_err"], event["epoch"],
                                         event["z0"], event["number"])
        idle = (0, 0, 0, 0)
        beats = [[idle] * FRAME for _ in range(3)]
        for stream in range(3):
            beats[stream][0] = (1, header, 0, 1)
        for info in regions:
            region = info["region"]
            for k in range(algo.NOUT):
                beat = 1 + 8 * region + k // 3
                word = 0
                if k < len(info["ranked"]):
                    word = self._candidate_word(info["ranked"][k], region, cfg)
                beats[k % 3][beat] = (1, word, 1 if beat == 46 else 0, 0)
        return Frame(event["head"] + LATENCY, event["number"], beats,
                     words.decode_out_header(header))

    # -------------------------------------------------------------------------
    # Run
    # -------------------------------------------------------------------------
    def run(self, trace, writes=None):
        if writes is None:
            writes = list(self.writes) + list(getattr(trace, "writes", []))
        log = []
        events, segments, clears, areset = self._control(trace, writes)
        self._vertex(trace, segments, areset, log)
        frames = []
        for event in events:
            event_log = []
            frame = self._event(trace, event, event_log)
            kill = event["kill"]
            if kill is not None:
                event_log = [item for item in event_log if item[0] <= kill]
                # the output registers clear on the edge that samples aresetn
                # low, so the beat of the reset's first cycle still leaves
                cut = kill + 1
                if cut <= frame.cycle(FRAME - 1):
                    frame.cut = cut
                    for stream in range(3):
                        for beat in range(FRAME):
                            if frame.cycle(beat) >= cut:
                                frame.beats[stream][beat] = (0, 0, 0, 0)
                event["killed"] = cut <= frame.cycle(FRAME - 1)
            else:
                event["killed"] = False
            log += event_log
            event["frame"] = frame
            frame.complete = frame.cycle(FRAME - 1) < trace.n_cycles
            if (kill is None or frame.header_cycle <= kill) and frame.header_cycle < trace.n_cycles:
                frames.append(frame)
        log = [item for item in log if item[0] < trace.n_cycles]
        log.sort(key=lambda item: item[0])
        result = Result(frames, None, events, log, clears, trace.n_cycles, self.sizes)
        result.status = result.status_at(trace.n_cycles)
        return result
