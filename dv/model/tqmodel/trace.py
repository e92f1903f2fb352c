# =============================================================================
# trace.py : event descriptions and port-level traces
# =============================================================================
import dataclasses

from . import words

FRAME = 48
LATENCY = 133
NPORT = 8
PORT_NAMES = ("trk0", "trk1", "trk2", "had0", "had1", "em0", "em1", "mu")
FAULTS = ("no_header", "extra_after_tlast", "no_tlast", "bad_bx", "bad_orbit", "header_mid")
MAX_BEATS = 47


def obj(pt, eta, phi, z0=0, **extra):
    out = {"pt": int(pt), "eta": int(eta), "phi": int(phi), "z0": int(z0)}
    out.update(extra)
    return out


@dataclasses.dataclass
class EventSpec:
    trk: list = dataclasses.field(default_factory=lambda: [[], [], []])
    had: list = dataclasses.field(default_factory=lambda: [[], []])
    em: list = dataclasses.field(default_factory=lambda: [[], []])
    mu: list = dataclasses.field(default_factory=lambda: [[]])
    vtx_z0: int = 0
    vtx_cycle: object = 10
    vtx_bx: object = None
    extra_vtx: list = dataclasses.field(default_factory=list)
    faults: dict = dataclasses.field(default_factory=dict)
    note: str = ""

    def links(self):
        """Object lists in port order of the interface specification."""
        return [self.trk[0], self.trk[1], self.trk[2], self.had[0], self.had[1],
                self.em[0], self.em[1], self.mu[0]]

    def to_dict(self):
        out = dataclasses.asdict(self)
        out["faults"] = {str(port): kind for port, kind in self.faults.items()}
        return out

    @classmethod
    def from_dict(cls, data):
        data = dict(data)
        data["faults"] = {int(port): kind for port, kind in data.get("faults", {}).items()}
        data["extra_vtx"] = [tuple(item) for item in data.get("extra_vtx", [])]
        return cls(**data)


@dataclasses.dataclass
class Trace:
    n_cycles: int = 0
    ports: list = dataclasses.field(default_factory=lambda: [dict() for _ in range(NPORT)])
    vtx: dict = dataclasses.field(default_factory=dict)
    event_cycles: list = dataclasses.field(default_factory=list)
    resets: list = dataclasses.field(default_factory=list)
    presets: list = dataclasses.field(default_factory=list)
    writes: list = dataclasses.field(default_factory=list)
    events: list = dataclasses.field(default_factory=list)
    bx: list = dataclasses.field(default_factory=list)
    sources: dict = dataclasses.field(default_factory=dict)

    def beat(self, port, cycle):
        return self.ports[port].get(cycle)


def _place(count, rng, reserve):
    """Port cycles of count object beats within 1..47 less reserve spare cycles."""
    last = MAX_BEATS - reserve
    if count > last:
        raise ValueError(f"{count} beats do not fit in {last} cycles")
    if rng is None:
        return list(range(1, count + 1))
    picked = rng.choice(last, size=count, replace=False)
    return sorted(int(c) + 1 for c in picked)


def _link_beats(objects, header, fault, rng, sources=None):
    """Beats of one link's packet as {port cycle: (tdata, tlast, tuser)}."""
    if len(objects) > MAX_BEATS:
        raise ValueError(f"{len(objects)} objects on one link, at most {MAX_BEATS}")
    explicit = [o.get("cycle") for o in objects]
    if any(c is not None for c in explicit):
        if any(c is None for c in explicit):
            raise ValueError("either every object of a link has a cycle or none has")
        cycles = [int(c) for c in explicit]
        if sorted(set(cycles)) != sorted(cycles) or min(cycles) < 1 or max(cycles) > 47:
            raise ValueError("object cycles must be distinct and within 1..47")
        order = sorted(range(len(objects)), key=lambda k: cycles[k])
        objects = [objects[k] for k in order]
        cycles = [cycles[k] for k in order]
    else:
        cycles = _place(len(objects), rng, 1 if fault == "extra_after_tlast" and objects else 0)
    beats = {}
    for cycle, item in zip(cycles, objects):
        if sources is not None:
            sources[cycle] = item
        beats[cycle] = [words.encode_object(item["pt"], item["eta"], item["phi"],
                                            item.get("z0", 0)), 0, 0]
    bx, orbit = header
    if fault == "bad_bx":
        bx = (bx + 1) % 4096
    if fault == "bad_orbit":
        orbit = 1 - orbit
    if fault != "no_header":
        beats[0] = [words.encode_header(bx, orbit), 0, 1]
    last = max(cycles) if cycles else 0
    if fault != "no_tlast" and last in beats:
        beats[last][1] = 1
    if fault == "extra_after_tlast":
        spare = [c for c in range(last + 1, 48) if c not in beats]
        if not spare:
            raise ValueError("no cycle left for a beat after tlast")
        beats[spare[0]] = [words.encode_object(40, 0, 0, 0), 0, 0]
    if fault == "header_mid":
        spare = [c for c in range(24, 48) if c not in beats] + \
            [c for c in range(1, 24) if c not in beats]
        cycle = spare[0] if spare else 24
        beats[cycle] = [words.encode_header(*header), 0, 1]
    return {c: tuple(v) for c, v in beats.items()}


def build_trace(events, bx0=0, orbit_len=594, lead=10, gaps=None, vtx_order="fix"):
    """Port-level stimulus for a list of EventSpec, events back to back.

    Vertex words must arrive in event order. With vtx_order "fix", a word
    that would arrive on or before the previous event's word moves to the
    cycle after it, as long as that stays within its own window; the moves
    are listed in trace.vtx_moved. With "strict" it is an error.
    """
    trace = Trace()
    trace.events = list(events)
    trace.vtx_moved = []
    last_cycle = lead
    previous_word = -1
    for number, event in enumerate(events):
        head = lead + FRAME * number
        pos = number % orbit_len
        bx = (bx0 + 6 * pos) % 4096
        orbit = 1 if pos == 0 else 0
        trace.event_cycles.append(head)
        trace.bx.append(bx)
        for port, objects in enumerate(event.links()):
            fault = event.faults.get(port)
            if fault is not None and fault not in FAULTS:
                raise ValueError(f"unknown fault {fault}")
            placed = {}
            for cycle, beat in _link_beats(objects, (bx, orbit), fault, gaps, placed).items():
                trace.ports[port][head + cycle] = beat
            for cycle, item in placed.items():
                trace.sources[(port, head + cycle)] = item
        vertex = []
        if event.vtx_cycle is not None:
            word_bx = bx if event.vtx_bx is None else event.vtx_bx
            offset = int(event.vtx_cycle)
            if head + offset <= previous_word:
                moved = previous_word + 1 - head
                if vtx_order != "fix" or moved > 72 or offset > 72:
                    raise ValueError(f"vertex word of event {number} out of event order")
                trace.vtx_moved.append((number, offset, moved))
                offset = moved
            previous_word = head + offset
            vertex.append((offset, word_bx, event.vtx_z0))
        for item in event.extra_vtx:
            offset, z0 = item[0], item[1]
            word_bx = item[2] if len(item) > 2 and item[2] is not None else bx
            vertex.append((offset, word_bx, z0))
        for offset, word_bx, z0 in vertex:
            cycle = head + int(offset)
            if cycle in trace.vtx:
                raise ValueError(f"two vertex words on cycle {cycle}")
            trace.vtx[cycle] = (words.encode_vertex(word_bx, z0), 1)
            last_cycle = max(last_cycle, cycle)
        last_cycle = max(last_cycle, head)
    if events:
        last_cycle = max(last_cycle, trace.event_cycles[-1] + LATENCY + FRAME - 1)
    trace.n_cycles = last_cycle + 1
    return trace
