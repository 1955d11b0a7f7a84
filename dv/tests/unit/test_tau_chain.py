import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, Timer

from common.fields import TAP_EVT, Layout
from common.runner import run_cocotb, start_clock, watchdog

MODEL_DIR = Path(__file__).resolve().parents[2] / "model"
if str(MODEL_DIR) not in sys.path:
    sys.path.insert(0, str(MODEL_DIR))

from gpf_model import taus as model  # noqa: E402
from gpf_model.jets import delta_r2  # noqa: E402

NUM_PES = 8
SLOTS = 46
CADENCE = 48
REPLAY = 49
PE_STEP = 3
TAP_TO_HAND_OVER = 302 - 253  # seed PE 0 hands over its seed after slot 0 on the tap
TAP_TO_CLOSE = 351 - 253  # tau PE 0 on tau_o
TAP_TO_EVENT = 373 - 253  # event record of the tau chain
PT_MAX = 16383
ETA_MIN, ETA_MAX = -2048, 2047
PHI_TURN, PHI_HALF_TURN = 1440, 720
HM, HP, PHOTON, EM, EP, NEUTRAL, MM, MP = 2, 3, 1, 4, 5, 0, 6, 7
HADRONS = (HM, HP)

CFG = Layout([("seed_threshold", 14, False), ("signal_dr2", 16, False), ("iso_dr2", 16, False),
              ("rel_iso", 8, False)])
CFG_DEFAULT = dict(seed_threshold=20, signal_dr2=525, iso_dr2=8404, rel_iso=64)
TAP = Layout([("active", 1, False), ("first", 1, False), ("last", 1, False), ("valid", 1, False),
              ("word", 64, False)])
WORD = Layout([("type_bits", 24, False), ("id", 3, False), ("phi", 11, True), ("eta", 12, True),
               ("pt", 14, False)])
SLOT = Layout([("active", 1, False), ("first", 1, False), ("last", 1, False), ("valid", 1, False),
               ("id", 3, False), ("phi", 11, True), ("eta", 12, True), ("pt", 14, False)])
SEED = Layout([("valid", 1, False), ("phi", 11, True), ("eta", 12, True)])
TAU_EVT = Layout([("tap", TAP_EVT.width, False), ("seeds", 4, False), ("lost_seeds", 7, False)])
TAU = Layout([("valid", 1, False), ("iso", 13, False), ("charge", 7, True), ("strips", 6, False),
              ("prongs", 6, False), ("phi", 11, True), ("eta", 12, True), ("pt", 16, False)])

# Directed cases, counted from the reference outcome of every event
HITS = {name: 0 for name in ("blocked", "lost", "signal_limit", "iso_limit", "iso_of_other", "pt_saturated",
                             "iso_saturated", "wrap", "all_slots", "mode0", "mode1", "mode2", "mode3",
                             *(f"seeds{k}" for k in range(NUM_PES + 1)))}


def read(signal):
    raw = signal.value
    return raw.to_unsigned() if hasattr(raw, "to_unsigned") else int(raw)


# REFERENCE
def model_cfg(cfg):
    return dict(tau_seed_threshold=cfg["seed_threshold"], signal_dr2=cfg["signal_dr2"], iso_dr2=cfg["iso_dr2"],
                rel_iso=cfg["rel_iso"])


def expected_event(cands, cfg):
    """Seeds, taus and lost seeds of one event from the reference model."""
    words = [WORD.pack(cand) for cand in cands]
    outcome = model.run_taus(words, len(cands), model_cfg(cfg))
    count_cases(cands, cfg, outcome)
    return outcome


def count_cases(cands, cfg, outcome):
    seeds = [cands[slot] for slot in outcome.seeds]
    HITS["blocked"] += bool(outcome.blocked)
    HITS["lost"] += bool(outcome.lost_seeds)
    HITS["all_slots"] += len(cands) == SLOTS and len(seeds) == NUM_PES
    HITS[f"seeds{len(seeds)}"] += 1
    owner = {slot: index for index, tau in enumerate(outcome.taus) for slot in tau.members}
    for index, (tau, seed) in enumerate(zip(outcome.taus, seeds)):
        HITS[f"mode{tau.mode}"] += 1
        HITS["pt_saturated"] += tau.total > model.TAU_PT_MAX
        HITS["iso_saturated"] += tau.iso_total > model.TAU_ISO_MAX
        for slot, cand in enumerate(cands):
            distance = delta_r2(cand["eta"], cand["phi"], seed["eta"], seed["phi"])
            if owner.get(slot) == index:
                HITS["signal_limit"] += distance == cfg["signal_dr2"]
                HITS["wrap"] += abs(cand["phi"] - seed["phi"]) > PHI_HALF_TURN
            elif distance <= cfg["iso_dr2"]:
                HITS["iso_limit"] += distance == cfg["iso_dr2"]
                HITS["iso_of_other"] += slot in owner


def tau_fields(tau):
    return dict(valid=1, iso=tau.iso, charge=tau.charge, strips=tau.strips, prongs=tau.prongs, phi=tau.phi,
                eta=tau.eta, pt=tau.pt)


# EVENTS
def wrap_phi(phi):
    return (phi + PHI_HALF_TURN) % PHI_TURN - PHI_HALF_TURN


def cand(rng, pid, pt, eta, phi):
    return dict(id=pid, pt=max(0, min(PT_MAX, pt)), eta=max(ETA_MIN, min(ETA_MAX, eta)), phi=wrap_phi(phi),
                type_bits=rng.getrandbits(24))


def offsets_at(limit):
    """(a, b) with a * a + b * b == limit, or None."""
    for a in range(0, 257):
        rest = limit - a * a
        if rest < 0:
            break
        b = int(rest ** 0.5)
        while b * b > rest:
            b -= 1
        if b * b == rest and b <= 256:
            return a, b
    return None


def cone_radius(limit):
    return int(limit ** 0.5)


def random_event(rng, cfg):
    """Any id on any valid slot, positions around a few centres."""
    count = rng.choice((0, 1, 7, 20, 46, 46, rng.randrange(47)))
    centres = [(rng.randint(-1800, 1800), rng.randint(-720, 719)) for _ in range(rng.randint(1, 12))]
    spread = rng.choice((10, 40, 120, 400))
    thr = cfg["seed_threshold"]
    cands = []
    for _ in range(count):
        eta, phi = rng.choice(centres)
        pt = rng.choice((rng.randrange(thr + 1), rng.randrange(PT_MAX + 1), PT_MAX, thr, max(0, thr - 1),
                         rng.randrange(64)))
        cands.append(cand(rng, rng.randrange(8), pt, eta + rng.randint(-spread, spread),
                          phi + rng.randint(-spread, spread)))
    return cands


def separated_seeds(rng, count, thr, extra=0):
    """count hadron seeds 400 apart in eta, which no cone can span, then extra slots of other ids."""
    high = max(thr, 500)
    cands = [cand(rng, rng.choice(HADRONS), high + rng.randrange(100), -1900 + 400 * (i % 9) + 40 * (i // 9),
                  rng.randint(-700, 700) if i < 9 else -700 + 150 * (i // 9)) for i in range(count)]
    for _ in range(extra):
        cands.append(cand(rng, rng.choice((NEUTRAL, PHOTON, MM, MP)), rng.randrange(200), rng.randint(-2000, 2000),
                          rng.randint(-720, 719)))
    return cands


def directed_event(rng, kind, cfg):
    thr = cfg["seed_threshold"]
    high = max(thr, 800)
    low = max(0, thr - 1)
    sig, iso = cfg["signal_dr2"], cfg["iso_dr2"]
    if kind.startswith("fill"):
        return separated_seeds(rng, int(kind[4:]), thr, extra=rng.randrange(10))
    if kind == "many":
        # every slot valid, twelve separated seed candidates and members around them
        cands = separated_seeds(rng, 12, thr)
        while len(cands) < SLOTS:
            seed = rng.choice(cands[:12])
            r = max(1, cone_radius(sig) // 2)
            cands.append(cand(rng, rng.randrange(8), rng.randrange(3000), seed["eta"] + rng.randint(-r, r),
                              seed["phi"] + rng.randint(-r, r)))
        return cands
    if kind == "blocked":
        # a hadron over the threshold in an earlier seed's signal cone, then one just outside
        r = cone_radius(sig)
        return [cand(rng, HP, high, 100, 200), cand(rng, HM, high + 5, 100 + r // 2, 200),
                cand(rng, HM, high, 100, 200 + r + 1), cand(rng, PHOTON, 30, 101, 199)]
    if kind == "signal_limit":
        a, b = offsets_at(sig)
        return [cand(rng, HM, high, -300, 50), cand(rng, PHOTON, 40, -300 + a, 50 - b),
                cand(rng, EP, 35, -300 - b, 50 + a), cand(rng, HP, low, -300 + b, 50 + a)]
    if kind == "iso_limit":
        a, b = offsets_at(iso)
        return [cand(rng, HP, high, 400, -600), cand(rng, NEUTRAL, 60, 400 + a, -600 + b),
                cand(rng, MM, 70, 400 - a, -600 - b), cand(rng, NEUTRAL, 80, 400 + b, -600 - a)]
    if kind == "shared":
        # seeds 0 and 1 just outside each other's signal cone, slots in both signal cones
        r = cone_radius(sig) + 1
        return [cand(rng, HP, high, 0, 0), cand(rng, HM, high, r, 0), cand(rng, PHOTON, 25, r // 2, 0),
                cand(rng, HM, low, r // 2 + 1, 1), cand(rng, EM, 20, r - 1, 0), cand(rng, NEUTRAL, 90, r // 2, 1)]
    if kind == "modes":
        # one prong, one prong with strips, three prongs, two prongs: four separated taus
        cands = separated_seeds(rng, 4, thr)
        for index, extras in enumerate(((), (PHOTON, EM), (HP, HM), (HM,))):
            seed = cands[index]
            for pid in extras:
                cands.append(cand(rng, pid, low if pid in HADRONS else 50, seed["eta"] + 1, seed["phi"]))
        return cands
    if kind == "saturate":
        # every slot in one signal cone, and the isolation of a second seed
        r = cone_radius(sig) + 1
        cands = [cand(rng, HP, PT_MAX, 0, 300), cand(rng, HM, PT_MAX, r, 300)]
        cands += [cand(rng, rng.choice((PHOTON, EM, EP, HP)), PT_MAX, 0, 300) for _ in range(SLOTS - 2)]
        return cands
    if kind == "wrap":
        return [cand(rng, HP, high, 10, 715), cand(rng, PHOTON, 30, 12, -715), cand(rng, HM, high, -30, -719),
                cand(rng, HP, low, -20, 719), cand(rng, NEUTRAL, 3, 0, 0)]
    raise ValueError(kind)


# Settings whose limits are sums of two squares, so the limit cases can be reached exactly
EDGE_CFGS = [dict(seed_threshold=20, signal_dr2=500, iso_dr2=8450, rel_iso=64),
             dict(seed_threshold=300, signal_dr2=1700, iso_dr2=10000, rel_iso=200),
             dict(seed_threshold=0, signal_dr2=65, iso_dr2=65025, rel_iso=255)]


def random_cfg(rng):
    return dict(seed_threshold=rng.choice((0, 1, 20, 400, 2000, rng.getrandbits(14))),
                signal_dr2=rng.choice((0, 1, 100, 525, 2500, 20000, 65535, rng.getrandbits(16))),
                iso_dr2=rng.choice((0, 525, 8404, 40000, 65535, rng.getrandbits(16))),
                rel_iso=rng.getrandbits(8))


def random_tap_evt(rng, emitted, commit):
    return dict(bx=rng.randrange(3564), flags=rng.getrandbits(20), vtx_missing=rng.getrandbits(1),
                halo=rng.getrandbits(2), commit=commit, capture=0, written=rng.getrandbits(1), emitted=emitted)


# TEST
class Run:
    def __init__(self, dut, rng):
        self.dut, self.rng = dut, rng
        self.active = dict(CFG_DEFAULT)
        self.shadow = dict(CFG_DEFAULT)
        self.expect = {}  # cycle -> list of (port group, expected value)
        self.errors = []
        self.events_dropped = 0
        self.taus_seen = self.events_seen = 0

    def reset_model(self):
        self.active = dict(CFG_DEFAULT)
        self.events_dropped += sum(1 for items in self.expect.values() for kind, _ in items if kind == "event")
        self.expect.clear()

    def due(self, cycle, kind, value):
        self.expect.setdefault(cycle, []).append((kind, value))

    def schedule(self, start, cands, tap_evt, cfg):
        outcome = expected_event(cands, cfg)
        record = dict(tap=tap_evt, seeds=len(outcome.taus), lost_seeds=len(outcome.lost_seeds))
        for j in range(NUM_PES):
            if j < len(outcome.taus):
                seed = dict(valid=1, phi=outcome.taus[j].phi, eta=outcome.taus[j].eta)
                tau = tau_fields(outcome.taus[j])
            else:
                seed = dict(valid=0)
                tau = dict(valid=0)
            self.due(start + TAP_TO_HAND_OVER + PE_STEP * j, "seed", (j, seed))
            self.due(start + TAP_TO_CLOSE + PE_STEP * j, "tau", (j, tau, cfg))
        for s in range(SLOTS):
            slot = dict(active=1, first=int(s == 0), last=int(s == SLOTS - 1), valid=0, id=0, phi=0, eta=0, pt=0)
            if s < len(cands):
                slot.update(valid=1, id=cands[s]["id"], phi=cands[s]["phi"], eta=cands[s]["eta"], pt=cands[s]["pt"])
            self.due(start + REPLAY + s, "slot", slot)
        self.due(start + REPLAY, "replay_cfg", cfg)
        self.due(start + REPLAY + SLOTS - 1, "replay_record", record)
        self.due(start + TAP_TO_EVENT, "event", record)

    def check(self, cycle):
        dut = self.dut
        items = self.expect.pop(cycle, [])
        kinds = {kind for kind, _ in items}
        writes = read(dut.seed_write_o)
        seeds = read(dut.seed_o)
        want_writes = 0
        for kind, value in items:
            if kind == "seed":
                j, want = value
                want_writes |= 1 << j
                seen = SEED.unpack((seeds >> (SEED.width * j)) & ((1 << SEED.width) - 1))
                if seen["valid"] != want["valid"] or (want["valid"] and seen != want):
                    self.errors.append(f"cycle {cycle}: seed PE {j} hands over {seen}, expected {want}")
            elif kind == "slot":
                seen = SLOT.unpack(read(dut.slot_o))
                if seen != value:
                    self.errors.append(f"cycle {cycle}: replayed slot {seen}, expected {value}")
            elif kind == "replay_cfg":
                seen = CFG.unpack(read(dut.seeds_cfg_o))
                if seen != value:
                    self.errors.append(f"cycle {cycle}: settings with pass 2's first slot {seen}, expected {value}")
            elif kind == "replay_record":
                seen = self.record(dut.seeds_evt_o)
                if seen != value:
                    self.errors.append(f"cycle {cycle}: record with pass 2's last slot {seen}, expected {value}")
            elif kind == "tau":
                j, want, cfg = value
                close = read(dut.tau_close_o)
                index = read(dut.tau_index_o)
                seen = TAU.unpack(read(dut.tau_o))
                seen_cfg = CFG.unpack(read(dut.cfg_o))
                if want["valid"]:
                    match = seen == want
                    self.taus_seen += 1
                else:
                    match = not any(seen[name] for name in ("valid", "pt", "iso", "prongs", "strips", "charge"))
                if not close or index != j or not match or seen_cfg != cfg:
                    self.errors.append(f"cycle {cycle}: close {close} index {index} tau {seen} settings {seen_cfg}, "
                                       f"expected index {j} tau {want} settings {cfg}")
            elif kind == "event":
                seen = self.record(dut.evt_o)
                if not read(dut.evt_valid_o) or seen != value:
                    self.errors.append(f"cycle {cycle}: record {read(dut.evt_valid_o)} {seen}, expected {value}")
                self.events_seen += 1
        if writes != want_writes:
            self.errors.append(f"cycle {cycle}: seed_write_o {writes:#x}, expected {want_writes:#x}")
        if "slot" not in kinds and read(dut.slot_o) >> (SLOT.width - 1):
            self.errors.append(f"cycle {cycle}: replayed slot with none due")
        if "tau" not in kinds and (read(dut.tau_close_o) or read(dut.tau_o)):
            self.errors.append(f"cycle {cycle}: tau close with none due")
        if "event" not in kinds and read(dut.evt_valid_o):
            self.errors.append(f"cycle {cycle}: evt_valid_o with no event due")

    @staticmethod
    def record(signal):
        record = TAU_EVT.unpack(read(signal))
        record["tap"] = TAP_EVT.unpack(record["tap"])
        return record


async def drive_events(dut, rng, plan, resets=()):
    """plan: (gap before the event, candidates, kind or None for random, commit, commit_now offsets, settings).

    Settings given with an event are written to the shadow before it and
    taken with its commit token.
    """
    run = Run(dut, rng)
    dut.rst_ni.value = 0
    dut.tap_i.value = 0
    dut.tap_evt_i.value = 0
    dut.tau_cfg_i.value = CFG.pack(run.shadow)
    dut.commit_now_i.value = 0
    await Timer(1, "ns")
    start_clock(dut.clk_i)
    total = sum(entry[0] for entry in plan) + TAP_TO_EVENT + 200
    cocotb.start_soon(watchdog(dut.clk_i, total + 100, "tau chains"))
    await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    starts, commit_now = {}, set()
    cycle = 10
    for gap, kind, commit, now_offsets, cfg in plan:
        cycle += gap
        starts[cycle] = (kind, commit, cfg)
        commit_now.update(cycle + offset for offset in now_offsets)
    last_cycle = cycle + TAP_TO_EVENT + 5

    shadow_changes = 0
    event = None  # (start, candidates)
    for cycle in range(last_cycle):
        await FallingEdge(dut.clk_i)
        run.check(cycle)

        # shadow writes in random cycles, also while events are in either pass
        if rng.random() < 0.06:
            run.shadow = random_cfg(rng)
            shadow_changes += 1
        for offset in range(4):
            planned = starts.get(cycle + offset)
            if planned is not None and planned[2] is not None:
                run.shadow = dict(planned[2])
        dut.tau_cfg_i.value = CFG.pack(run.shadow)
        now = cycle in commit_now or rng.random() < 0.01
        dut.commit_now_i.value = int(now)
        dut.tap_evt_i.value = TAP_EVT.pack(random_tap_evt(rng, rng.randrange(47), rng.getrandbits(1)))

        # a cycle with rst_ni low drops every event in either pass and one starting in it
        if cycle in resets:
            dut.rst_ni.value = 0
            dut.tap_i.value = 0
            run.reset_model()
            starts.pop(cycle, None)
            event = None
            continue
        dut.rst_ni.value = 1

        tap = dict(active=0, first=0, last=0, valid=0, word=0)
        if cycle in starts:
            kind, commit, cfg_given = starts[cycle]
            commit = commit or cfg_given is not None
            cfg = dict(run.shadow) if commit else dict(run.active)
            if kind is None:
                cands = random_event(rng, cfg)
            else:
                cands = directed_event(rng, kind, cfg)
            tap_evt = random_tap_evt(rng, len(cands), int(commit))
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
    assert not run.expect, "expected outputs left unchecked"
    assert shadow_changes > 0
    return run


def directed_plan(rng):
    plan = []
    for k in range(NUM_PES + 1):
        plan.append((CADENCE, f"fill{k}", 0, (), None))
    for cfg in EDGE_CFGS:
        for kind in ("signal_limit", "iso_limit", "shared", "blocked", "modes"):
            plan.append((CADENCE, kind, 0, (), cfg))
    for kind in ("many", "saturate", "wrap", "blocked", "shared", "modes", "many"):
        plan.append((CADENCE, kind, int(rng.random() < 0.5), (), None))
    return plan


@cocotb.test()
async def events_directed_and_random(dut):
    """Directed events among random ones, back to back, with tokens and commit_now in both passes."""
    rng = random.Random(cocotb.RANDOM_SEED)
    plan = directed_plan(rng)
    for _ in range(3):
        for entry in directed_plan(rng):
            plan.append(entry)
            plan.append((CADENCE, None, int(rng.random() < 0.3), (), None))
    # a token event whose first slot meets commit_now, and commit_now while pass 2 of the event before runs
    plan.append((CADENCE, "modes", 1, (0,), None))
    plan.append((CADENCE, "shared", 0, (0, 30, 60), None))
    plan.append((CADENCE, "many", 0, (-1,), None))
    # events apart after a lost lock, and a lone event
    plan.append((CADENCE + 7, None, 0, (), None))
    plan.append((CADENCE * 3, "many", 1, (), None))
    for _ in range(80):
        plan.append((CADENCE if rng.random() < 0.9 else CADENCE + rng.randrange(1, 100), None,
                     int(rng.random() < 0.3), (), None))
    run = await drive_events(dut, rng, plan)
    dut._log.info("checked %d events and %d taus, cases %s", run.events_seen, run.taus_seen, HITS)
    assert run.events_seen == len(plan)
    assert run.taus_seen > NUM_PES * 10
    assert all(HITS.values()), f"a directed case was never reached: {HITS}"


@cocotb.test()
async def reset_in_flight(dut):
    """Reset while events are in either pass, from random flop values, then clean events."""
    rng = random.Random(cocotb.RANDOM_SEED + 1)
    plan = [(CADENCE, None if rng.random() < 0.7 else "many", int(rng.random() < 0.3), (), None)
            for _ in range(30)]
    # rst_ni low while the second event is in pass 1 and the first in pass 2, and between events
    resets = (10 + 2 * CADENCE + 30, 10 + 12 * CADENCE + 47)
    run = await drive_events(dut, rng, plan, resets)
    dut._log.info("checked %d events and %d taus, %d dropped by reset", run.events_seen, run.taus_seen,
                  run.events_dropped)
    assert run.events_dropped >= 2 and run.events_seen >= len(plan) - 6


TAU_RTL = ["rtl/gpf_pkg.sv", "rtl/gpf_ram_1r1w.sv", "rtl/gpf_cone_test.sv", "rtl/gpf_tau_seed_pe.sv",
           "rtl/gpf_tau_seeds.sv", "rtl/gpf_tau_pe.sv", "rtl/gpf_tau_chain.sv"]


def test_tau_chain():
    run_cocotb(
        name="tau/unit_tau_chain",
        toplevel="tb_tau_chain",
        test_module="test_tau_chain",
        filelist=None,
        sources=TAU_RTL + [Path(__file__).with_name("tb_tau_chain.sv")],
        build_args=["-j", "2"],
    )
