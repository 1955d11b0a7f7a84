import random

import cocotb
from cocotb.triggers import FallingEdge, Timer

from common.fields import TAP_EVT, Layout
from common.runner import run_cocotb, start_clock, watchdog

NUM_PES = 16
SLOTS = 46
CADENCE = 48
TAP_TO_CLOSE = 302 - 253  # first jet on jet_o after slot 0 on the tap
TAP_TO_EVENT = 348 - 253
PE_STEP = 3
PT_MAX = 65535
PHI_TURN, PHI_HALF_TURN = 1440, 720
DIFF_CLAMP = 256

CFG = Layout([("seed_threshold", 14, False), ("cone_dr2", 16, False), ("ht_threshold", 16, False),
              ("ht_eta", 11, False)])
CFG_DEFAULT = dict(seed_threshold=20, cone_dr2=8404, ht_threshold=120, ht_eta=550)
TAP = Layout([("active", 1, False), ("first", 1, False), ("last", 1, False), ("valid", 1, False),
              ("word", 64, False)])
WORD = Layout([("type_bits", 24, False), ("id", 3, False), ("phi", 11, True), ("eta", 12, True),
               ("pt", 14, False)])
JET = Layout([("valid", 1, False), ("saturated", 1, False), ("count", 6, False), ("phi", 11, True),
              ("eta", 12, True), ("pt", 16, False)])
JET_EVT = Layout([("tap", TAP_EVT.width, False), ("jets", 5, False), ("unclustered", 7, False),
                  ("lost_seeds", 7, False)])


# REFERENCE
def dr2(cand, seed):
    """dR squared of the spec, with the phi wrap and the clamp."""
    deta = cand["eta"] - seed["eta"]
    dphi = cand["phi"] - seed["phi"]
    if dphi >= PHI_HALF_TURN:
        dphi -= PHI_TURN
    elif dphi < -PHI_HALF_TURN:
        dphi += PHI_TURN
    deta = max(-DIFF_CLAMP, min(DIFF_CLAMP, deta))
    dphi = max(-DIFF_CLAMP, min(DIFF_CLAMP, dphi))
    return deta * deta + dphi * dphi


HITS = dict(at_limit=0, wrapped=0, overlap=0, lost=0, saturated=0, full=0)


def cluster(cands, cfg):
    """Jets and leftover counts of one event, the valid slots taken one at a time in slot order."""
    seeds, jets = [], []
    unclustered = lost = 0
    for cand in cands:
        for index, (seed, jet) in enumerate(zip(seeds, jets)):
            if dr2(cand, seed) <= cfg["cone_dr2"]:
                jet["sum"] += cand["pt"]
                jet["count"] += 1
                HITS["at_limit"] += dr2(cand, seed) == cfg["cone_dr2"]
                HITS["wrapped"] += abs(cand["phi"] - seed["phi"]) >= PHI_HALF_TURN
                HITS["overlap"] += any(dr2(cand, other) <= cfg["cone_dr2"] for other in seeds[index + 1:])
                break
        else:
            if cand["pt"] >= cfg["seed_threshold"] and len(seeds) < NUM_PES:
                seeds.append(cand)
                jets.append(dict(sum=cand["pt"], count=1, eta=cand["eta"], phi=cand["phi"]))
            else:
                unclustered += 1
                lost += cand["pt"] >= cfg["seed_threshold"]
    HITS["lost"] += lost > 0
    HITS["saturated"] += sum(jet["sum"] > PT_MAX for jet in jets)
    HITS["full"] += len(jets) == NUM_PES
    words = []
    for j in range(NUM_PES):
        if j < len(jets):
            jet = jets[j]
            words.append(dict(valid=1, saturated=int(jet["sum"] > PT_MAX), count=jet["count"], phi=jet["phi"],
                              eta=jet["eta"], pt=min(jet["sum"], PT_MAX)))
        else:
            words.append(dict(valid=0, saturated=0, count=0, phi=0, eta=0, pt=0))
    return words, unclustered, lost


# EVENTS
def cone_edge(cone):
    """Offsets (a, b) with a*a + b*b the largest at or below cone and the smallest above it."""
    inside = max(((a, b) for a in range(260) for b in range(260) if a * a + b * b <= cone),
                 key=lambda p: p[0] ** 2 + p[1] ** 2)
    outside = min(((a, b) for a in range(260) for b in range(260) if a * a + b * b > cone),
                  key=lambda p: p[0] ** 2 + p[1] ** 2)
    return inside, outside


def wrap_phi(phi):
    return (phi + PHI_HALF_TURN) % PHI_TURN - PHI_HALF_TURN


def cand(rng, pt, eta, phi):
    return dict(pt=pt, eta=max(-2048, min(2047, eta)), phi=wrap_phi(phi), id=rng.randrange(8),
                type_bits=rng.getrandbits(24))


def random_event(rng, cfg):
    count = rng.choice((0, 1, 5, 20, 46, rng.randrange(47)))
    centers = [(rng.randint(-1500, 1500), rng.randint(-720, 719)) for _ in range(rng.randint(1, 20))]
    spread = rng.choice((20, 60, 120, 400))
    cands = []
    for _ in range(count):
        eta, phi = rng.choice(centers)
        pt = rng.choice((rng.randrange(cfg["seed_threshold"] + 1), rng.randrange(1 << 14), 16383,
                         cfg["seed_threshold"], max(0, cfg["seed_threshold"] - 1)))
        cands.append(cand(rng, pt, eta + rng.randint(-spread, spread), phi + rng.randint(-spread, spread)))
    return cands


def directed_event(rng, kind, cfg):
    thr = cfg["seed_threshold"]
    high = max(thr, 1000)
    if kind == "separated":
        # 20 seeds far apart, the last four lost
        return [cand(rng, high + i, -1900 + 200 * i, rng.randint(-700, 700)) for i in range(20)]
    if kind == "below":
        return [cand(rng, rng.randrange(thr) if thr else 0, rng.randint(-300, 300), rng.randint(-300, 300))
                for _ in range(46)] if thr else []
    if kind == "edge":
        (a, b), (c, d) = cone_edge(cfg["cone_dr2"])
        eta, phi = rng.randint(-500, 500), rng.randint(-400, 400)
        return [cand(rng, high, eta, phi), cand(rng, 0, eta + a, phi - b), cand(rng, 0, eta - c, phi + d),
                cand(rng, 5, eta - b, phi + a), cand(rng, 7, eta + d, phi - c)]
    if kind == "wrap":
        return [cand(rng, high, 10, 715), cand(rng, 1, 12, -715), cand(rng, high, -30, -719),
                cand(rng, 2, -20, 719), cand(rng, 3, 0, 0)]
    if kind == "overlap":
        # the middle candidate lies in both cones and joins the first seed
        r = int(cfg["cone_dr2"] ** 0.5)
        return [cand(rng, high, 0, 0), cand(rng, high, r + 2, 0), cand(rng, 1, r // 2 + 1, 0),
                cand(rng, 1, r, 0), cand(rng, high, 2 * r + 4, 0)]
    if kind == "burst":
        # a seed right behind a below-threshold slot, then its members slot after slot
        return ([cand(rng, max(0, thr - 1), 100, 100), cand(rng, high, 100, 100)]
                + [cand(rng, rng.randrange(50), 100 + rng.randint(-5, 5), 100 + rng.randint(-5, 5))
                   for _ in range(20)])
    if kind == "saturate":
        return [cand(rng, 16383, 200 + i % 3, -300 + i % 2) for i in range(46)]
    raise ValueError(kind)


def random_cfg(rng):
    return dict(seed_threshold=rng.choice((0, 1, 20, 400, 2000, rng.getrandbits(14))),
                cone_dr2=rng.choice((0, 1, 100, 2101, 8404, 20000, 65535, rng.getrandbits(16))),
                ht_threshold=rng.getrandbits(16), ht_eta=rng.getrandbits(11))


def random_tap_evt(rng, emitted, commit):
    return dict(bx=rng.randrange(3564), flags=rng.getrandbits(20), vtx_missing=rng.getrandbits(1),
                halo=rng.getrandbits(2), commit=commit, capture=0, written=rng.getrandbits(1), emitted=emitted)


# TEST
class Run:
    def __init__(self, dut, rng):
        self.dut, self.rng = dut, rng
        self.active = dict(CFG_DEFAULT)
        self.shadow = dict(CFG_DEFAULT)
        self.expect_jet = {}  # cycle -> (jet, index, cfg)
        self.expect_evt = {}  # cycle -> record
        self.errors = []
        self.events_dropped = 0
        self.jets_seen = self.events_seen = 0

    def reset_model(self):
        self.active = dict(CFG_DEFAULT)
        self.events_dropped += len(self.expect_evt)
        self.expect_jet.clear()
        self.expect_evt.clear()

    def check(self, cycle):
        dut = self.dut
        close = int(dut.jet_close_o.value)
        jet = JET.unpack(dut.jet_o.value.to_unsigned())
        want = self.expect_jet.pop(cycle, None)
        if want is None:
            if close or jet["valid"]:
                self.errors.append(f"cycle {cycle}: close {close} with no jet due, jet {jet}")
        else:
            index = int(dut.jet_index_o.value)
            cfg = CFG.unpack(dut.jet_cfg_o.value.to_unsigned())
            if not close or index != want[1] or jet != want[0] or cfg != want[2]:
                self.errors.append(f"cycle {cycle}: close {close} index {index} jet {jet} cfg {cfg}, "
                                   f"expected index {want[1]} jet {want[0]} cfg {want[2]}")
            self.jets_seen += want[0]["valid"]
        evt_valid = int(dut.evt_valid_o.value)
        want = self.expect_evt.pop(cycle, None)
        if want is None:
            if evt_valid:
                self.errors.append(f"cycle {cycle}: evt_valid_o with no event due")
        else:
            evt = JET_EVT.unpack(dut.evt_o.value.to_unsigned())
            evt["tap"] = TAP_EVT.unpack(evt["tap"])
            if not evt_valid or evt != want:
                self.errors.append(f"cycle {cycle}: event {evt_valid} {evt}, expected {want}")
            self.events_seen += 1

    def schedule(self, start, cands, tap_evt, cfg):
        jets, unclustered, lost = cluster(cands, cfg)
        for j, jet in enumerate(jets):
            self.expect_jet[start + TAP_TO_CLOSE + PE_STEP * j] = (jet, j, cfg)
        self.expect_evt[start + TAP_TO_EVENT] = dict(tap=tap_evt, jets=sum(j["valid"] for j in jets),
                                                      unclustered=unclustered, lost_seeds=lost)


async def drive_events(dut, rng, plan, resets=()):
    """plan: list of (gap before the event, candidates or None for random, commit, extra commit_now cycles)."""
    run = Run(dut, rng)
    dut.rst_ni.value = 0
    dut.tap_i.value = 0
    dut.tap_evt_i.value = 0
    dut.jet_cfg_i.value = CFG.pack(run.shadow)
    dut.commit_now_i.value = 0
    await Timer(1, "ns")
    start_clock(dut.clk_i)
    total = sum(gap for gap, *_ in plan) + 200
    cocotb.start_soon(watchdog(dut.clk_i, total + 100, "jet chain"))
    await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    # tap content per cycle
    taps, commit_now, starts = {}, set(), []
    cycle = 10
    for gap, cands, commit, now_offsets in plan:
        cycle += gap
        starts.append((cycle, cands, commit))
        for offset in now_offsets:
            commit_now.add(cycle + offset)
    last_cycle = cycle + TAP_TO_EVENT + 5
    starts = {start: (cands, commit) for start, cands, commit in starts}

    shadow_changes = 0
    event = None  # (start, cands, tap_evt)
    for cycle in range(last_cycle):
        await FallingEdge(dut.clk_i)
        run.check(cycle)

        # shadow writes in random cycles, also right after a first slot
        if rng.random() < 0.08:
            run.shadow = random_cfg(rng)
            shadow_changes += 1
        dut.jet_cfg_i.value = CFG.pack(run.shadow)
        now = cycle in commit_now or rng.random() < 0.01
        dut.commit_now_i.value = int(now)
        dut.tap_evt_i.value = TAP_EVT.pack(random_tap_evt(rng, rng.randrange(47), rng.getrandbits(1)))
        dut.tap_i.value = 0

        # a cycle with rst_ni low drops the events in flight and any event starting in it
        if cycle in resets:
            dut.rst_ni.value = 0
            run.reset_model()
            starts.pop(cycle, None)
            event = None
            continue
        dut.rst_ni.value = 1

        tap = dict(active=0, first=0, last=0, valid=0, word=0)
        if cycle in starts:
            cands, commit = starts[cycle]
            cfg = dict(run.shadow) if commit else dict(run.active)
            if cands is None:
                cands = random_event(rng, cfg)
            elif isinstance(cands, str):
                cands = directed_event(rng, cands, cfg)
            tap_evt = random_tap_evt(rng, len(cands), commit)
            dut.tap_evt_i.value = TAP_EVT.pack(tap_evt)
            event = (cycle, cands)
            run.schedule(cycle, cands, tap_evt, cfg)
            if commit:
                run.active = dict(run.shadow)
        if now:
            run.active = dict(run.shadow)
        if event is not None and 0 <= cycle - event[0] < SLOTS:
            slot = cycle - event[0]
            tap.update(active=1, first=int(slot == 0), last=int(slot == SLOTS - 1))
            if slot < len(event[1]):
                tap.update(valid=1, word=WORD.pack(event[1][slot]))
        dut.tap_i.value = TAP.pack(tap)
        if len(run.errors) > 20:
            break

    assert not run.errors, f"{len(run.errors)} mismatches:\n" + "\n".join(run.errors)
    assert not run.expect_jet and not run.expect_evt, "expected outputs left unchecked"
    assert shadow_changes > 0
    return run


@cocotb.test()
async def directed_and_random(dut):
    """Directed events among random ones, back to back with tokens and commit_now."""
    rng = random.Random(cocotb.RANDOM_SEED)
    kinds = ["separated", "below", "edge", "wrap", "overlap", "burst", "saturate"]
    plan = []
    for round_ in range(6):
        for kind in kinds:
            plan.append((CADENCE, kind, int(rng.random() < 0.4), ()))
            plan.append((CADENCE, None, int(rng.random() < 0.3), ()))
    # a token event whose first slot meets commit_now, and commit_now while events are in the chain
    plan.append((CADENCE, "edge", 1, (0,)))
    plan.append((CADENCE, "overlap", 0, (0, 30, 60)))
    plan.append((CADENCE, "burst", 0, (-1,)))
    # gaps after a lost lock
    plan.append((CADENCE + 7, None, 0, ()))
    plan.append((CADENCE * 3, "separated", 1, ()))
    for _ in range(60):
        plan.append((CADENCE if rng.random() < 0.9 else CADENCE + rng.randrange(1, 100), None,
                     int(rng.random() < 0.2), ()))
    run = await drive_events(dut, rng, plan)
    dut._log.info("checked %d events and %d jets, cases %s", run.events_seen, run.jets_seen, HITS)
    assert run.events_seen == len(plan)
    assert run.jets_seen > 16 * 10
    assert all(HITS.values()), f"a directed case was never reached: {HITS}"


@cocotb.test()
async def reset_in_flight(dut):
    """Reset while events are in the chain, from random flop values, then clean events."""
    rng = random.Random(cocotb.RANDOM_SEED + 1)
    plan = [(CADENCE, None, int(rng.random() < 0.3), ()) for _ in range(30)]
    # cycles with rst_ni low, one while the second event is on the tap and one between events
    resets = (10 + 2 * CADENCE + 30, 10 + 12 * CADENCE + 47)
    run = await drive_events(dut, rng, plan, resets)
    dut._log.info("checked %d events and %d jets, %d dropped by reset", run.events_seen, run.jets_seen,
                  run.events_dropped)
    assert run.events_dropped >= 2 and run.events_seen >= len(plan) - 5


def test_jet_chain():
    run_cocotb(
        name="jet/unit_jet_chain",
        toplevel="gpf_jet_chain",
        test_module="test_jet_chain",
        filelist=None,
        sources=["rtl/gpf_pkg.sv", "rtl/gpf_cone_test.sv", "rtl/gpf_jet_pe.sv", "rtl/gpf_jet_chain.sv"],
        build_args=["-j", "2"],
    )
