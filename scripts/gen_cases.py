#!/usr/bin/env python3
# =============================================================================
# gen_cases.py : directed input cases as event lists
# =============================================================================
"""Writes dv/tests/cases/*.json. Every file records that it was generated
by this script. Run from the repository root, or pass the output folder."""
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from tqmodel import EventSpec, obj  # noqa: E402
from tqmodel.cases import save_case  # noqa: E402
from tqmodel.gen import EventGen  # noqa: E402

FRAME = 48


def at(gen, region, leta, lphi, pt, z0=0, **extra):
    return gen.obj_at(region, leta, lphi, pt, z0, **extra)


# -----------------------------------------------------------------------------
# Linking
# -----------------------------------------------------------------------------
def link_cases(gen):
    events = []

    # charged pion, 10 GeV EM and 20 GeV hadronic
    events.append(EventSpec(trk=[[at(gen, 4, 0, 0, 120)], [], []],
                            em=[[at(gen, 4, 2, 2, 40)], []],
                            had=[[at(gen, 4, 4, 4, 80)], []], note="pion"))

    # electron, EM within the resolution band
    events.append(EventSpec(trk=[[at(gen, 1, 0, 0, 80)], [], []],
                            em=[[at(gen, 1, 1, 1, 84)], []], note="electron"))

    # photon with a soft track and no hadronic cluster
    events.append(EventSpec(trk=[[at(gen, 0, 2, 2, 8)], [], []],
                            em=[[at(gen, 0, 0, 0, 80)], []], note="photon with soft track"))

    # electron next to a neutral hadron
    events.append(EventSpec(trk=[[at(gen, 2, 0, 0, 80)], [], []],
                            em=[[at(gen, 2, 1, 1, 84)], []],
                            had=[[at(gen, 2, 10, 10, 100)], []],
                            note="electron next to neutral hadron"))

    # track above every nearby deposit
    events.append(EventSpec(trk=[[at(gen, 3, 0, 0, 200)], [], []],
                            em=[[at(gen, 3, 0, 3, 20)], []],
                            had=[[at(gen, 3, 4, 0, 60)], []], note="track above calorimeter"))

    # two hadronic clusters at equal dR2, equal pT, so arrival order decides
    events.append(EventSpec(trk=[[at(gen, 5, 0, 0, 40)], [], []],
                            had=[[at(gen, 5, 10, 0, 60, cycle=2)], [at(gen, 5, 0, 10, 60, cycle=1)]],
                            em=[[at(gen, 5, -6, 0, 30)], [at(gen, 5, 0, -6, 30)]],
                            note="equal distance tie"))

    # two muons on one track, and a muon with no track
    events.append(EventSpec(trk=[[at(gen, 4, 0, 0, 100)], [at(gen, 4, 12, 0, 50)], []],
                            mu=[[at(gen, 4, 2, 0, 90, cycle=1), at(gen, 4, 1, 1, 95, cycle=2),
                                 at(gen, 1, 0, 0, 70, cycle=3)]],
                            note="muons sharing a track"))

    # several tracks on one EM cluster, one with a hadronic link
    events.append(EventSpec(trk=[[at(gen, 4, 0, 0, 20)], [at(gen, 4, 4, 0, 30)],
                                 [at(gen, 4, 0, 4, 16)]],
                            em=[[at(gen, 4, 2, 2, 120)], []],
                            had=[[at(gen, 4, 20, 0, 40)], []],
                            note="tracks sharing an EM cluster"))
    return events


# -----------------------------------------------------------------------------
# Geometry
# -----------------------------------------------------------------------------
def edge_cases(gen, pt=60):
    """Objects on every core and margin edge, the corners and outside the sector."""
    groups = [
        [(eta, 10) for eta in (-649, -648, -577, -576, -289, -288, -217, -216, -73, -72)],
        [(eta, 10) for eta in (-1, 0, 71, 72, 215, 216, 287, 288, 575, 576, 647, 648)],
        [(100, s) for s in (-313, -312, -241, -240, -89, -88, -81, -80, -9, -8)],
        [(100, s) for s in (7, 8, 79, 80, 87, 88, 239, 240, 311, 312)],
        [(0, 80), (-1, 79), (0, -80), (-1, -81), (-288, 0), (288, -1), (-648, -312),
         (647, 311)],
    ]
    events = []
    for points in groups:
        tracks = [[], [], []]
        clusters = [[], []]
        for k, (eta, s) in enumerate(points):
            tracks[k % 3].append(gen.sector_obj(eta, s, pt + k))
            clusters[k % 2].append(gen.sector_obj(eta, s, pt + k))
        events.append(EventSpec(trk=tracks, had=clusters, note="region edges"))
    return events


def wrap_cases(gen):
    """A neutral hadron across the phi wrap from its tracks and clusters."""
    events = edge_cases(gen)
    events.append(EventSpec(
        trk=[[gen.sector_obj(100, 75, 60)], [gen.sector_obj(100, 85, 40)],
             [gen.sector_obj(100, 230, 30)]],
        had=[[gen.sector_obj(102, 80, 160)], [gen.sector_obj(100, 232, 20)]],
        em=[[gen.sector_obj(100, 83, 30)], [gen.sector_obj(102, 78, 24)]],
        note="chain across the wrap"))
    return events


def boundary_chain(gen):
    """Hadronic cluster, its tracks and their EM clusters across a region boundary."""
    events = []
    for edge in (80, -80):
        sign = 1 if edge > 0 else -1
        events.append(EventSpec(
            trk=[[gen.sector_obj(100, edge - sign * 12, 80)],
                 [gen.sector_obj(100, edge + sign * 12, 40)], []],
            had=[[gen.sector_obj(100, edge - sign * 2, 200)], []],
            em=[[gen.sector_obj(100, edge + sign * 24, 50)], [gen.sector_obj(100, edge - sign * 24, 30)]],
            mu=[[gen.sector_obj(100, edge + sign * 16, 38)]],
            note="link chain across a column boundary"))
    events.append(EventSpec(
        trk=[[gen.sector_obj(-12, 20, 80)], [gen.sector_obj(12, 20, 40)], []],
        had=[[gen.sector_obj(0, 20, 200)], []],
        em=[[gen.sector_obj(24, 20, 50)], [gen.sector_obj(-24, 20, 30)]],
        note="link chain across the row boundary"))
    return events


# -----------------------------------------------------------------------------
# Vertex
# -----------------------------------------------------------------------------
def vertex_cases(gen):
    events = []
    for cycle, note in ((0, "vertex on cycle 0"), (72, "vertex on cycle 72"),
                        (None, "no vertex"), (73, "vertex on cycle 73, late"),
                        (47, "vertex on cycle 47"), (None, "no vertex after a late one")):
        event = gen.pileup(n_pu=10, n_jets=1, vtx_cycle=cycle)
        event.vtx_z0 = 60
        event.note = note
        events.append(event)
    event = gen.pileup(n_pu=10, n_jets=1, vtx_cycle=5)
    event.extra_vtx = [(6, -60)]
    event.note = "duplicate vertex"
    events.append(event)
    event = gen.pileup(n_pu=10, n_jets=1, vtx_cycle=5)
    event.extra_vtx = [(9, 0, 4000)]
    event.note = "unmatched vertex"
    events.append(event)
    event = gen.pileup(n_pu=10, n_jets=1, vtx_cycle=50)
    event.note = "vertex present before a missing one"
    events.append(event)
    event = gen.pileup(n_pu=10, n_jets=1, vtx_cycle=None)
    event.note = "missing vertex after a present one"
    events.append(event)
    return events


# -----------------------------------------------------------------------------
# Framing
# -----------------------------------------------------------------------------
def fault_cases(gen):
    faults = ("no_header", "extra_after_tlast", "no_tlast", "bad_bx", "bad_orbit", "header_mid")
    events = [gen.pileup(n_pu=10, n_jets=1)]
    for port in range(8):
        for fault in faults:
            event = gen.pileup(n_pu=10, n_jets=1)
            for links in (event.trk, event.had, event.em, event.mu):
                for link in links:
                    del link[40:]
            event.faults = {port: fault}
            event.note = f"{fault} on port {port}"
            events.append(event)
    empty = gen.empty()
    empty.faults = {7: "no_tlast", 2: "extra_after_tlast"}
    empty.note = "empty packets with faults"
    events.append(empty)
    return events


def tie_cases():
    """Equal pT across links and cycles, past every capacity."""
    tracks = [[obj(40, 300, 10, 0, cycle=c) for c in range(1, 11)] for _ in range(3)]
    had = [[obj(50, 300, 10, cycle=c) for c in range(1, 11)] for _ in range(2)]
    em = [[obj(50, 300, 30, cycle=c) for c in range(1, 9)] for _ in range(2)]
    mu = [[obj(30, 300, 10, cycle=c) for c in range(1, 4)]]
    return [EventSpec(trk=tracks, had=had, em=em, mu=mu, note="equal pT ties")]


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------
def main():
    out = pathlib.Path(sys.argv[1]) if len(sys.argv) > 1 else ROOT / "dv" / "tests" / "cases"
    out.mkdir(parents=True, exist_ok=True)
    short = {"orbit_len": 4}

    gen = EventGen(101)
    save_case(out / "link_basic.json", "Linking rules, one topology per event.",
              link_cases(gen), build=short)

    gen = EventGen(102)
    save_case(out / "region_edges.json", "Objects on every core and margin edge.",
              edge_cases(gen), build=short)

    for name, phi_ctr in (("phi_wrap_pos.json", 700), ("phi_wrap_neg.json", -720)):
        gen = EventGen(103, phi_ctr=phi_ctr)
        save_case(out / name, f"Sector centred at phi {phi_ctr}, objects across the wrap.",
                  wrap_cases(gen), config={"phi_ctr": phi_ctr}, build=short)

    gen = EventGen(104)
    save_case(out / "boundary_chain.json", "Link chains across region boundaries.",
              boundary_chain(gen), build=short)

    gen = EventGen(105)
    save_case(out / "vertex_timing.json", "Vertex words on the window edges, late, "
              "missing, duplicated and unmatched.", vertex_cases(gen), build=short)

    gen = EventGen(106)
    save_case(out / "framing_faults.json", "Every framing fault on every port.",
              fault_cases(gen), build={"orbit_len": 8, "gap_seed": 6})

    gen = EventGen(107)
    occupancy = [gen.empty(), gen.full(), gen.full(), gen.overflow(0), gen.overflow(5),
                 gen.empty(), gen.full(), gen.overflow()]
    save_case(out / "occupancy.json", "Empty, full and overflowing events back to back.",
              occupancy, build={"orbit_len": 4, "gap_seed": 7})

    save_case(out / "tie_order.json", "Equal pT on every link past the list capacities.",
              tie_cases(), build=short)

    gen = EventGen(108)
    save_case(out / "pileup.json", "Pile-up over two jets, random gaps.",
              [gen.pileup() for _ in range(24)], build={"orbit_len": 8, "gap_seed": 8})

    gen = EventGen(109)
    save_case(out / "reset_mid_event.json", "aresetn in the middle of event 1 and of an "
              "output frame, then alignment on the next orbit start.",
              [gen.pileup() for _ in range(16)],
              build={"orbit_len": 4, "gap_seed": 9},
              resets=[(FRAME + 20, FRAME + 24), (4 * FRAME + 150, 4 * FRAME + 150)])

    gen = EventGen(110)
    save_case(out / "config_commit.json", "Writes across an orbit start without commit, "
              "then a commit.", [gen.pileup(n_pu=15) for _ in range(12)],
              build={"orbit_len": 4},
              writes=[(FRAME + 5, {"z0_win": 10, "cdf.4": 170}, False),
                      (4 * FRAME + 30, {"c_med": 0, "phi_ctr": 40, "res.2": 40}, True)])

    gen = EventGen(111)
    events = [gen.pileup(n_pu=10, n_jets=1) for _ in range(6)]
    for event in events:
        event.faults = {0: "no_header"}
        event.trk[0] = []
    save_case(out / "ref_port.json", "Alignment on s_had0 with s_trk0 silent.",
              events, config={"ref_port": 3}, build=short)


if __name__ == "__main__":
    main()
