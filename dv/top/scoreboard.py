# =============================================================================
# scoreboard.py : beat compare, latency and output invariants for tq_pfc
# =============================================================================
FRAME = 48
LATENCY = 133
LATENCY_MAX = 192
NREG = 6
NOUT = 18
ETA_CTR = (-288, 288)
PHI_OFS = (-160, 0, 160)
IDLE = (0, 0, 0, 0)
ID_NAMES = {0: "null", 1: "ch_had", 2: "electron", 3: "muon", 4: "ne_had", 5: "photon"}
ID_CHARGED = (1, 2, 3)
ID_NEUTRAL = (4, 5)


# -----------------------------------------------------------------------------
# Word fields
# -----------------------------------------------------------------------------
def _field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def _sfield(word, lsb, width):
    value = _field(word, lsb, width)
    return value - (1 << width) if value >> (width - 1) else value


def decode_header(word):
    return {"bx": _field(word, 0, 12), "orbit": _field(word, 12, 1),
            "vtx_miss": _field(word, 13, 1), "in_trunc": _field(word, 14, 1),
            "link_err": _field(word, 15, 1), "epoch": _field(word, 16, 1),
            "z0": _sfield(word, 17, 10), "rsvd": _field(word, 27, 5),
            "event": _field(word, 32, 32)}


def decode_candidate(word):
    return {"pt": _field(word, 0, 14), "eta": _sfield(word, 14, 12),
            "phi": _sfield(word, 26, 11), "id": _field(word, 37, 3),
            "weight": _field(word, 40, 8), "vtx": _field(word, 48, 1),
            "z0": _sfield(word, 49, 10), "rsvd": _field(word, 59, 5)}


def beat_place(beat, stream):
    """(region, rank) of a candidate beat, or None for header and idle beats."""
    if beat < 1 or beat > 46:
        return None
    region, position = divmod(beat - 1, 8)
    if position > 5:
        return None
    return region, 3 * position + stream


def describe(beat, stream, sample):
    valid, data, last, user = sample
    text = f"tvalid {valid} tlast {last} tuser {user} tdata 0x{data:016x}"
    if beat == 0 and valid:
        fields = decode_header(data)
    elif valid and beat_place(beat, stream) is not None:
        fields = decode_candidate(data)
        fields["id"] = ID_NAMES.get(fields["id"], fields["id"])
    else:
        return text
    return text + " " + " ".join(f"{key}={value}" for key, value in fields.items())


# -----------------------------------------------------------------------------
# Geometry of the design specification, section "Regions"
# -----------------------------------------------------------------------------
def wrap(x):
    while x >= 720:
        x -= 1440
    while x < -720:
        x += 1440
    return x


def members(eta, phi, phi_ctr):
    """(region, core) for every region whose extended area holds the point."""
    s = wrap(phi - phi_ctr)
    out = []
    for i, eta_ctr in enumerate(ETA_CTR):
        leta = eta - eta_ctr
        for j, phi_ofs in enumerate(PHI_OFS):
            lphi = s - phi_ofs
            if -360 <= leta < 360 and -152 <= lphi < 152:
                out.append((3 * i + j, -288 <= leta < 288 and -80 <= lphi < 80))
    return out


def core_region(eta, phi, phi_ctr):
    for region, core in members(eta, phi, phi_ctr):
        if core:
            return region
    return None


# -----------------------------------------------------------------------------
# Output frame as seen on the streams
# -----------------------------------------------------------------------------
class ObservedFrame:
    def __init__(self, cycle, header):
        self.cycle = cycle
        self.header = decode_header(header)
        self.beats = [[IDLE] * FRAME for _ in range(3)]

    def ranked(self, region):
        """Candidate words of a region in rank order, null words included."""
        out = []
        for rank in range(NOUT):
            beat = 1 + 8 * region + rank // 3
            out.append(self.beats[rank % 3][beat])
        return out


class Scoreboard:
    """Compares every stream beat with the model frames and keeps the frames seen."""

    def __init__(self, frames, log, max_report=12):
        self.log = log
        self.max_report = max_report
        self.expect = {}
        self.frames = list(frames)
        for frame in self.frames:
            for beat in range(FRAME):
                self.expect[frame.header_cycle + beat] = (frame, beat)
        self.mismatches = 0
        self.errors = []
        self.observed = []
        self.open_frame = None
        self.checked = 0

    def expected(self, cycle):
        item = self.expect.get(cycle)
        if item is None:
            return None, None, [IDLE] * 3
        frame, beat = item
        return frame, beat, [tuple(int(v) for v in frame.beats[s][beat]) for s in range(3)]

    def check(self, cycle, seen):
        frame, beat, want = self.expected(cycle)
        self.checked += 1

        # keep the frames as they appear
        if seen[0][0] and seen[0][3]:
            self.open_frame = ObservedFrame(cycle, seen[0][1])
            self.observed.append(self.open_frame)
        if self.open_frame is not None:
            offset = cycle - self.open_frame.cycle
            if offset < FRAME:
                for stream in range(3):
                    self.open_frame.beats[stream][offset] = seen[stream]
            else:
                self.open_frame = None

        # beat compare
        for stream in range(3):
            if seen[stream] == want[stream]:
                continue
            self.mismatches += 1
            if self.mismatches > self.max_report:
                continue
            if frame is None:
                where = f"cycle {cycle}, outside every expected frame"
                place_beat = -1
            else:
                place = beat_place(beat, stream)
                region = "-" if place is None else place[0]
                rank = "-" if place is None else place[1]
                where = (f"cycle {cycle}, event {frame.event}, region {region}, rank {rank}, "
                         f"stream {stream}, beat {beat}")
                place_beat = beat
            message = (f"beat mismatch at {where}\n"
                       f"    expected {describe(place_beat, stream, want[stream])}\n"
                       f"    seen     {describe(place_beat, stream, seen[stream])}")
            self.log.error(message)

    def missing_frames(self):
        seen = {frame.cycle for frame in self.observed}
        return [frame for frame in self.frames if frame.header_cycle not in seen]


# -----------------------------------------------------------------------------
# Latency
# -----------------------------------------------------------------------------
def alignment_cycles(trace, ref_port=0):
    """Cycle of the aligning header after the initial reset and after each aresetn."""
    starts = [0] + [last + 1 for first, last in sorted(trace.resets)]
    ends = [first for first, last in sorted(trace.resets)] + [None]
    out = []
    for start, end in zip(starts, ends):
        for cycle in sorted(c for c in trace.ports[ref_port] if c >= start):
            if end is not None and cycle >= end:
                break
            data, last, user = trace.ports[ref_port][cycle]
            if user and (data >> 12) & 1:
                out.append(cycle)
                break
    return out


def expected_headers(trace, ref_port=0):
    """Input header cycles of the events that must reach the output."""
    aligned = alignment_cycles(trace, ref_port)
    resets = sorted(trace.resets)
    out = []
    for cycle in trace.event_cycles:
        if not any(start <= cycle for start in aligned):
            continue
        start = max(a for a in aligned if a <= cycle)
        if any(start <= first <= cycle + LATENCY for first, last in resets):
            continue
        out.append(cycle)
    return out


def measure_latency(observed, trace, ref_port=0):
    """Latency of every observed output header, from its event number."""
    aligned = alignment_cycles(trace, ref_port)
    out = []
    for frame in observed:
        before = [a for a in aligned if a < frame.cycle]
        if not before:
            out.append((frame, None, None))
            continue
        header = before[-1] + FRAME * frame.header["event"]
        out.append((frame, header, frame.cycle - header))
    return out


# -----------------------------------------------------------------------------
# Output invariants
# -----------------------------------------------------------------------------
def frame_invariants(frame, phi_ctr):
    """Violations of the rules every frame must meet, as text lines."""
    bad = []
    event = frame.header["event"]
    if frame.header["rsvd"]:
        bad.append(f"event {event}: header bits 31:27 not zero")
    for region in range(NREG):
        words = frame.ranked(region)
        previous = None
        ended = False
        for rank, (valid, data, last, user) in enumerate(words):
            where = f"event {event} region {region} rank {rank}"
            if not valid:
                bad.append(f"{where}: slot beat has tvalid low")
                continue
            if data == 0:
                ended = True
                continue
            if ended:
                bad.append(f"{where}: candidate after a null slot")
            cand = decode_candidate(data)
            if cand["rsvd"]:
                bad.append(f"{where}: candidate bits 63:59 not zero")
            if previous is not None and cand["pt"] > previous:
                bad.append(f"{where}: pT {cand['pt']} above rank {rank - 1} pT {previous}")
            previous = cand["pt"]
            home = core_region(cand["eta"], cand["phi"], phi_ctr)
            if home != region:
                bad.append(f"{where}: at eta {cand['eta']} phi {cand['phi']}, "
                           f"whose core region is {home}")
            if cand["id"] in ID_CHARGED:
                if cand["weight"] != (255 if cand["vtx"] else 0):
                    bad.append(f"{where}: charged weight {cand['weight']} with VTX {cand['vtx']}")
            elif cand["id"] in ID_NEUTRAL:
                if cand["vtx"] or cand["z0"]:
                    bad.append(f"{where}: neutral with VTX or z0 set")
                if cand["pt"] == 0:
                    bad.append(f"{where}: neutral with pT 0 emitted")
            else:
                bad.append(f"{where}: unknown ID {cand['id']}")
    return bad


# -----------------------------------------------------------------------------
# Invariants against the model's region lists
# -----------------------------------------------------------------------------
def to_global(region, leta, lphi, phi_ctr):
    i, j = divmod(region, 3)
    return leta + ETA_CTR[i], wrap(lphi + PHI_OFS[j] + phi_ctr)


def region_candidates(frame, region):
    out = []
    for valid, data, last, user in frame.ranked(region):
        if valid and data:
            out.append(decode_candidate(data))
    return out


def track_invariant(frame, event, phi_ctr, ntrk=22):
    """Each routed track is a charged candidate once in its region, or accounted for."""
    bad = []
    number = event["number"]
    for info in event["regions"]:
        region = info["region"]
        routed = info["routed"]["trk"]
        kept = info["lists"]["trk"]
        where = f"event {number} region {region}"
        if len(kept) != min(routed, ntrk):
            bad.append(f"{where}: {len(kept)} tracks kept of {routed} routed")
        cands = region_candidates(frame, region)
        charged = [c for c in cands if c["id"] in ID_CHARGED]
        pool = {}
        for track in kept:
            if not track["core"]:
                continue
            eta, phi = to_global(region, track["eta"], track["phi"], phi_ctr)
            key = (track["pt"], eta, phi, track["z0"])
            pool[key] = pool.get(key, 0) + 1
        for cand in charged:
            key = (cand["pt"], cand["eta"], cand["phi"], cand["z0"])
            if pool.get(key, 0) == 0:
                bad.append(f"{where}: charged pT {key[0]} eta {key[1]} phi {key[2]} z0 {key[3]} "
                           f"is no kept core track, or is emitted twice")
                continue
            pool[key] -= 1
        missing = [key for key, count in pool.items() for _ in range(count)]
        if missing:
            floor = min((c["pt"] for c in cands), default=None)
            if len(cands) < NOUT:
                bad.append(f"{where}: {len(missing)} kept core track(s) not emitted, "
                           f"with {len(cands)} slots used")
            elif any(key[0] > floor for key in missing):
                bad.append(f"{where}: a kept core track above the lowest emitted pT "
                           f"{floor} was truncated")
    return bad


def neutral_invariant(frame, event, phi_ctr):
    """Every emitted neutral has a positive pT within its cluster energy."""
    bad = []
    number = event["number"]
    for info in event["regions"]:
        region = info["region"]
        lists = info["lists"]
        merged = info["links"]["merged"]
        bounds = {}
        for h, cluster in enumerate(lists["had"]):
            key = (4,) + to_global(region, cluster["eta"], cluster["phi"], phi_ctr)
            bounds[key] = max(bounds.get(key, 0), cluster["pt"] + merged[h])
        for cluster in lists["em"]:
            key = (5,) + to_global(region, cluster["eta"], cluster["phi"], phi_ctr)
            bounds[key] = max(bounds.get(key, 0), cluster["pt"])
        for cand in region_candidates(frame, region):
            if cand["id"] not in ID_NEUTRAL:
                continue
            key = (cand["id"], cand["eta"], cand["phi"])
            where = f"event {number} region {region} {ID_NAMES[cand['id']]} at {key[1:]}"
            if key not in bounds:
                bad.append(f"{where}: no cluster of the region at that place")
            elif not 0 < cand["pt"] <= bounds[key]:
                bad.append(f"{where}: pT {cand['pt']} outside 1..{bounds[key]}")
    return bad
