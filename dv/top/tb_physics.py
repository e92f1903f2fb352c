# =============================================================================
# tb_physics.py : tq_pfc linking and PUPPI physics tests
# =============================================================================
import pathlib
import sys

import cocotb

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import numpy as np  # noqa: E402
import physics as ph  # noqa: E402
import scoreboard as sb  # noqa: E402
from topenv import Config, EventSpec, generator, obj, quiet_event  # noqa: E402

HOME = 4


def at(region, leta, lphi, pt, z0=0, **extra):
    eta, phi = sb.to_global(region, leta, lphi, 0)
    return obj(pt, eta, phi, z0, **extra)


def place(region, leta, lphi):
    return sb.to_global(region, leta, lphi, 0)


# =============================================================================
# Shared checks
# =============================================================================
def check_link_neutrals(env, probe, index, region, want):
    """Link-stage neutrals of one region: design and model against the rule.

    want maps (id, global eta, global phi) to the residual pT that the link
    rules of the design specification give by hand.
    """
    event = ph.model_event(env, index)
    info = event["regions"][region]
    model = {key: cand["pt"] for key, cand in ph.model_link_neutrals(info).items()}
    design = {key: cand["pt"]
              for key, cand in ph.link_neutrals(probe.bundle("link", event, region),
                                                region).items()}
    env.expect(model == want, f"event {index} region {region}: model link neutrals {model}, "
                              f"specification gives {want}")
    env.expect(design == want, f"event {index} region {region}: design link neutrals {design}, "
                               f"specification gives {want}")


def check_ids(env, probe, index, region, want):
    """Link-stage ID of the tracks at the given global positions."""
    event = ph.model_event(env, index)
    info = event["regions"][region]
    design = ph.link_charged(probe.bundle("link", event, region), region)
    model = {sb.to_global(region, c["eta"], c["phi"], 0): c for c in info["charged"]}
    for position, pid in want.items():
        for name, view in (("design", design), ("model", model)):
            cand = view.get(position)
            seen = None if cand is None else cand["id"]
            env.expect(seen == pid, f"event {index} region {region}: {name} track at "
                                    f"{position} has ID {seen}, expected {pid}")


def check_emitted_neutral(env, index, pid, position, residual):
    """One word for the neutral, with pT equal to its weighted residual."""
    found = ph.emitted_at(env, index, pid, *position)
    env.expect(len(found) == 1, f"event {index}: {len(found)} {sb.ID_NAMES[pid]} words at "
                                f"{position}, expected one")
    for region, cand in found:
        env.expect(cand["weight"] > 0 and cand["pt"] == ph.weighted(residual, cand["weight"]),
                   f"event {index} region {region}: {sb.ID_NAMES[pid]} pT {cand['pt']} with "
                   f"weight {cand['weight']}, residual {residual}")
    return found


def check_emitted_ids(env, index, want_counts):
    """Number of candidate words of each ID in the event."""
    counts = {}
    for region, cand in ph.emitted(env, index):
        counts[cand["id"]] = counts.get(cand["id"], 0) + 1
    for pid, count in want_counts.items():
        env.expect(counts.get(pid, 0) == count,
                   f"event {index}: {counts.get(pid, 0)} {sb.ID_NAMES[pid]} word(s), "
                   f"expected {count}")


def finish(env, probe):
    checked = ph.compare_bundles(env, probe)
    env.expect(checked > 0, "no region bundle was compared")
    env.conclude()


# =============================================================================
# PUPPI weight error
# =============================================================================
@cocotb.test()
async def test_puppi_weight_error(dut):
    gen = generator(4101)
    rng = np.random.default_rng(4102)
    count = 100
    events = [gen.pileup(n_pu=int(rng.integers(40, 141)), n_jets=int(rng.integers(2, 4)))
              for _ in range(count)]
    env, probe = await ph.run_probed(dut, events, gaps_seed=4103)
    env.expect(len(env.latencies) == count, f"{len(env.latencies)} of {count} events measured")
    ph.compare_bundles(env, probe)

    figures = ph.weight_error(env, probe)
    for name in ("formed", "nontrivial", "emitted"):
        env.log.info(ph.describe_figures(name, figures[name]))
    env.expect(figures["unmatched"] == 0,
               f"{figures['unmatched']} emitted neutrals match no neutral of the model")
    env.expect(figures["emitted"]["count"] >= 200,
               f"only {figures['emitted']['count']} emitted neutrals measured")
    for name in ("formed", "nontrivial", "emitted"):
        result = figures[name]
        if not result["count"]:
            env.fail(f"no {name} neutral weights measured")
            continue
        env.expect(result["mae"] <= ph.MAE_LIMIT,
                   f"{name} neutrals: mean weight error {result['mae'] * 64:.3f}/64 above 1/64")
        env.expect(result["within"] >= ph.WITHIN_FRACTION,
                   f"{name} neutrals: {100 * result['within']:.2f} % within 2/64, below 99 %")
    env.conclude()


# =============================================================================
# Every candidate type in both eta rows
# =============================================================================
def every_type(region):
    """A charged hadron, electron, muon, neutral hadron and photon in one core."""
    trk = [[at(region, 0, 0, 80)], [at(region, 0, 40, 60), at(region, 90, 0, 100)],
           [at(region, 0, -40, 40), at(region, -80, 0, 80)]]
    had = [[at(region, 3, 3, 80)], [at(region, 60, 0, 120)]]
    em = [[at(region, 2, 41, 60)], [at(region, -60, 0, 80)]]
    mu = [[at(region, 1, -40, 40)]]
    return trk, had, em, mu


@cocotb.test()
async def test_candidate_types(dut):
    low = every_type(1)
    high = every_type(HOME)
    directed = EventSpec(trk=[a + b for a, b in zip(low[0], high[0])],
                         had=[a + b for a, b in zip(low[1], high[1])],
                         em=[a + b for a, b in zip(low[2], high[2])],
                         mu=[low[3][0] + high[3][0]])
    gen = generator(4201)
    events = [directed] + [gen.pileup(n_pu=60, n_jets=3) for _ in range(5)]
    env, probe = await ph.run_probed(dut, events, gaps_seed=4202)

    every = {ph.ID_CH_HAD, ph.ID_ELECTRON, ph.ID_MUON, ph.ID_NE_HAD, ph.ID_PHOTON}
    for index in range(len(events)):
        rows = [set(), set()]
        for region, cand in ph.emitted(env, index):
            rows[region // 3].add(cand["id"])
        if index == 0:
            for row in range(2):
                env.expect(rows[row] == every, f"directed event, eta row {row}: IDs "
                                               f"{sorted(rows[row])} emitted, expected "
                                               f"{sorted(every)}")
        env.log.info("event %d: IDs %s in row 0, %s in row 1", index, sorted(rows[0]),
                     sorted(rows[1]))
    finish(env, probe)


# =============================================================================
# Link corners
# =============================================================================
@cocotb.test()
async def test_link_equal_distance(dut):
    # Index order follows pT and then port cycle, never the link, so each
    # pair puts its lower index on the later link.
    pairs = EventSpec(
        trk=[[at(HOME, 0, 0, 80)], [at(HOME, 100, 40, 60)], []],
        had=[[at(HOME, -10, 0, 100, cycle=1), at(HOME, 100, 48, 90, cycle=5)],
             [at(HOME, 10, 0, 120, cycle=1), at(HOME, 100, 32, 90, cycle=2)]])
    env, probe = await ph.run_probed(dut, [pairs, quiet_event()])

    links = ph.model_event(env, 0)["regions"][HOME]["links"]
    env.expect(links["had_of"] == [0, 2], f"model hadronic links {links['had_of']}, "
                                          f"expected [0, 2]")
    want = {(ph.ID_NE_HAD,) + place(HOME, 10, 0): 40, (ph.ID_NE_HAD,) + place(HOME, -10, 0): 100,
            (ph.ID_NE_HAD,) + place(HOME, 100, 32): 30,
            (ph.ID_NE_HAD,) + place(HOME, 100, 48): 90}
    check_link_neutrals(env, probe, 0, HOME, want)
    for (pid, eta, phi), residual in want.items():
        check_emitted_neutral(env, 0, pid, (eta, phi), residual)
    finish(env, probe)


@cocotb.test()
async def test_link_track_above_calo(dut):
    # two tracks share one hadronic and one EM cluster that hold less than their pT
    above = EventSpec(trk=[[at(HOME, 0, 0, 100)], [at(HOME, 6, 0, 80)], []],
                      had=[[at(HOME, 3, 3, 60)], []], em=[[at(HOME, 2, -2, 20)], []])
    env, probe = await ph.run_probed(dut, [above, quiet_event()])

    check_link_neutrals(env, probe, 0, HOME, {})
    check_ids(env, probe, 0, HOME, {place(HOME, 0, 0): ph.ID_CH_HAD,
                                    place(HOME, 6, 0): ph.ID_CH_HAD})
    check_emitted_ids(env, 0, {ph.ID_CH_HAD: 2, ph.ID_NE_HAD: 0, ph.ID_PHOTON: 0,
                               ph.ID_ELECTRON: 0})
    finish(env, probe)


@cocotb.test()
async def test_link_pion_beside_electron(dut):
    # 30 GeV pion with 10 GeV EM and 20 GeV hadronic, and a 25 GeV electron
    pion = EventSpec(trk=[[at(HOME, 0, 0, 120)], [at(HOME, 0, 50, 100)], []],
                     had=[[at(HOME, -3, 2, 80)], []],
                     em=[[at(HOME, 2, 2, 40)], [at(HOME, 1, 51, 100)]])
    env, probe = await ph.run_probed(dut, [pion, quiet_event()])

    info = ph.model_event(env, 0)["regions"][HOME]
    env.expect(info["links"]["merged"] == [40],
               f"model merged EM energy {info['links']['merged']}, expected [40]")
    check_link_neutrals(env, probe, 0, HOME, {})
    check_ids(env, probe, 0, HOME, {place(HOME, 0, 0): ph.ID_CH_HAD,
                                    place(HOME, 0, 50): ph.ID_ELECTRON})
    check_emitted_ids(env, 0, {ph.ID_CH_HAD: 1, ph.ID_ELECTRON: 1, ph.ID_NE_HAD: 0,
                               ph.ID_PHOTON: 0})
    for region, cand in ph.emitted(env, 0):
        want = {ph.ID_CH_HAD: 120, ph.ID_ELECTRON: 100}.get(cand["id"])
        env.expect(cand["pt"] == want, f"{sb.ID_NAMES[cand['id']]} pT {cand['pt']}, "
                                       f"expected {want}")
    finish(env, probe)


@cocotb.test()
async def test_photon_residual(dut):
    # 50 GeV EM cluster with a 2 GeV track in its cone and no hadronic cluster
    photon = EventSpec(trk=[[at(HOME, 3, 3, 8)], [], []], em=[[at(HOME, 0, 0, 200)], []])
    env, probe = await ph.run_probed(dut, [photon, quiet_event()])

    position = place(HOME, 0, 0)
    check_link_neutrals(env, probe, 0, HOME, {(ph.ID_PHOTON,) + position: 192})
    check_ids(env, probe, 0, HOME, {place(HOME, 3, 3): ph.ID_CH_HAD})
    check_emitted_neutral(env, 0, ph.ID_PHOTON, position, 192)
    finish(env, probe)


@cocotb.test()
async def test_electron_with_hadron(dut):
    # 40 GeV electron whose hadronic cone holds a 30 GeV neutral cluster
    electron = EventSpec(trk=[[at(HOME, 0, 0, 160)], [], []], em=[[at(HOME, 1, 1, 160)], []],
                         had=[[at(HOME, 4, 4, 120)], []])
    env, probe = await ph.run_probed(dut, [electron, quiet_event()])

    position = place(HOME, 4, 4)
    check_link_neutrals(env, probe, 0, HOME, {(ph.ID_NE_HAD,) + position: 120})
    check_ids(env, probe, 0, HOME, {place(HOME, 0, 0): ph.ID_ELECTRON})
    check_emitted_ids(env, 0, {ph.ID_ELECTRON: 1, ph.ID_CH_HAD: 0, ph.ID_PHOTON: 0})
    check_emitted_neutral(env, 0, ph.ID_NE_HAD, position, 120)
    finish(env, probe)


# =============================================================================
# Link chains across a region boundary
# =============================================================================
def check_both_regions(env, probe, index, regions, neutrals, charged):
    """Both regions compute the same candidates, and only the core one emits."""
    event = ph.model_event(env, index)
    views = {r: probe.bundle("link", event, r) for r in regions}
    for key, residual in neutrals.items():
        homes = []
        for region in regions:
            cand = ph.link_neutrals(views[region], region).get(key)
            env.expect(cand is not None and cand["pt"] == residual,
                       f"event {index} region {region}: {sb.ID_NAMES[key[0]]} at {key[1:]} "
                       f"computed as {None if cand is None else cand['pt']}, expected {residual}")
            if cand is not None and cand["core"]:
                homes.append(region)
        env.expect(homes == [sb.core_region(key[1], key[2], 0)],
                   f"event {index}: {sb.ID_NAMES[key[0]]} at {key[1:]} in the core of {homes}")
        weights = []
        for region in regions:
            cand = ph.link_neutrals(probe.bundle("puppi", event, region), region).get(key)
            weights.append(None if cand is None else cand["weight"])
        env.expect(len(set(weights)) == 1 and weights[0],
                   f"event {index}: {sb.ID_NAMES[key[0]]} at {key[1:]} weighted {weights} "
                   f"in regions {regions}")
        check_emitted_neutral(env, index, key[0], key[1:], residual)
    for position, (pid, pt) in charged.items():
        for region in regions:
            cand = ph.link_charged(views[region], region).get(position)
            seen = None if cand is None else (cand["id"], cand["pt"])
            env.expect(seen == (pid, pt), f"event {index} region {region}: track at {position} "
                                          f"computed as {seen}, expected {(pid, pt)}")
        found = [(region, c) for region, c in ph.emitted(env, index)
                 if (c["eta"], c["phi"]) == position]
        home = sb.core_region(position[0], position[1], 0)
        env.expect([(r, c["id"], c["pt"]) for r, c in found] == [(home, pid, pt)],
                   f"event {index}: track at {position} emitted as "
                   f"{[(r, c['id'], c['pt']) for r, c in found]}, expected once in region {home}")


@cocotb.test()
async def test_boundary_chains(dut):
    # Hadronic cluster in the core of region 4, its track and the track's EM
    # cluster across the phi edge in region 5. The EM energy merges into the
    # cluster, so a region that missed it would leave a 40 LSB neutral.
    phi_chain = ([at(HOME, 0, 88, 80)], [at(HOME, 0, 70, 120)], [at(HOME, 0, 96, 40)])

    # Hadronic cluster in the core of region 0, an electron across the eta edge
    # in region 3. A region that missed the electron's EM cluster would take
    # the track's pT off the cluster.
    eta_chain = ([at(3, -282, 0, 40)], [at(0, 276, 0, 80)], [at(3, -274, 0, 40)])

    chains = EventSpec(trk=[phi_chain[0], eta_chain[0], []], had=[phi_chain[1], eta_chain[1]],
                       em=[phi_chain[2], eta_chain[2]])

    # Photon cluster just inside region 4, its neighbouring track closer to
    # a second EM cluster in region 5, with which it makes an electron.
    photon_chain = EventSpec(trk=[[at(HOME, 150, 88, 40)], [], []],
                             em=[[at(HOME, 150, 76, 60)], [at(HOME, 150, 97, 40)]])
    env, probe = await ph.run_probed(dut, [chains, photon_chain, quiet_event()])

    check_both_regions(env, probe, 0, (4, 5),
                       {(ph.ID_NE_HAD,) + place(HOME, 0, 70): 80},
                       {place(HOME, 0, 88): (ph.ID_CH_HAD, 80)})
    check_both_regions(env, probe, 0, (0, 3),
                       {(ph.ID_NE_HAD,) + place(0, 276, 0): 80},
                       {place(3, -282, 0): (ph.ID_ELECTRON, 40)})
    check_both_regions(env, probe, 1, (4, 5),
                       {(ph.ID_PHOTON,) + place(HOME, 150, 76): 60},
                       {place(HOME, 150, 88): (ph.ID_ELECTRON, 40)})
    photons = [c for r, c in ph.emitted(env, 1) if c["id"] == ph.ID_PHOTON]
    env.expect(len(photons) == 1, f"photon chain: {len(photons)} photon words, expected one")
    finish(env, probe)


# =============================================================================
# Shared muon track
# =============================================================================
@cocotb.test()
async def test_shared_muon_track(dut):
    # Both muons are closest to the track at the centre. The second muon has
    # another track in its cone, which it must not fall back to.
    muons = EventSpec(trk=[[at(HOME, 0, 0, 60)], [at(HOME, 0, 9, 50)], []],
                      mu=[[at(HOME, 1, -1, 80), at(HOME, 0, 4, 40)]])
    env, probe = await ph.run_probed(dut, [muons, quiet_event()])

    links = ph.model_event(env, 0)["regions"][HOME]["links"]
    env.expect(links["muon_track"] == [0, None],
               f"model muon links {links['muon_track']}, expected [0, None]")
    check_ids(env, probe, 0, HOME, {place(HOME, 0, 0): ph.ID_MUON,
                                    place(HOME, 0, 9): ph.ID_CH_HAD})
    check_emitted_ids(env, 0, {ph.ID_MUON: 1, ph.ID_CH_HAD: 1})
    finish(env, probe)


# =============================================================================
# Forward and central PUPPI parameters
# =============================================================================
PHOTONS = ((499, -60, 6), (500, 0, 6), (520, 60, 12), (498, 120, 12))


@cocotb.test()
async def test_forward_boundary(dut):
    # Every neutral is above both default pT cuts, because a link residual
    # must pass EM_THR or the resolution LUT, so EM_THR is lowered to let
    # 1.5 GeV photons through. Each photon has a 20 GeV track 20 LSB away.
    photons = []
    tracks = []
    for sign in (1, -1):
        for eta, phi, pt in PHOTONS:
            photons.append(obj(pt, sign * eta, phi))
            tracks.append(obj(80, sign * eta, phi + 20))
    event = EventSpec(trk=[tracks[0::2], tracks[1::2], []], em=[photons[0::2], photons[1::2]])
    env, probe = await ph.run_probed(dut, [event, quiet_event()], cfg=Config(em_thr=2))
    env.expect(ph.model_event(env, 0)["cfg"].em_thr == 2, "model event not run with EM_THR 2")

    for sign in (1, -1):
        for eta, phi, pt in PHOTONS:
            emitted = abs(eta) < 500 or pt >= 8
            found = ph.emitted_at(env, 0, ph.ID_PHOTON, sign * eta, phi)
            env.expect(len(found) == (1 if emitted else 0),
                       f"photon of pT {pt} at eta {sign * eta}: {len(found)} words, expected "
                       f"{1 if emitted else 0}")
    finish(env, probe)
