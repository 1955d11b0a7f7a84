from collections import Counter
from dataclasses import replace

import cocotb
from cocotb.triggers import Timer

from common.runner import start_clock, watchdog
from gpf_model import Model, generator
from gpf_model.formats import CAPACITY, EM, HAD, MU, TRK, Cluster, Muon, Track, Vertex
from gpf_model.region import place
from gpf_model.regs import RESET_CONFIG

from . import checks
from .env import FRAME_WORDS, TopEnv
from .registers import REG, halo_ctrl, region_center
from .stimulus import LINKS
from .traffic import LEAD_IN, wait_not_busy

NAMES = ("west", "middle", "east")
SIDES = ("minus", "plus")
CENTER_PHI = {"west": 480, "middle": 640, "east": -640}  # middle and east meet at phi = pi
WIRING = {
    "west": {"minus": None, "plus": "middle"},
    "middle": {"minus": "west", "plus": "east"},
    "east": {"minus": "middle", "plus": None},
}
ENABLES = {
    "west": halo_ctrl(send=True, plus=True),
    "middle": halo_ctrl(send=True, minus=True, plus=True),
    "east": halo_ctrl(send=True, minus=True),
}
CONFIG = {name: dict(RESET_CONFIG, center_phi=CENTER_PHI[name]) for name in NAMES}
CORE_PHI = RESET_CONFIG["core_phi_half"]
HALO_PHI = RESET_CONFIG["halo_phi"]
CORE_ETA = RESET_CONFIG["core_eta_half"]
REGION_ETA = CORE_ETA + RESET_CONFIG["halo_eta"]

# The three cores side by side, with the outer halos of the chain, as one generator region
SPAN = {"center_eta": 0, "center_phi": CENTER_PHI["middle"], "core_eta_half": CORE_ETA,
        "core_phi_half": 3 * CORE_PHI, "halo_eta": RESET_CONFIG["halo_eta"], "halo_phi": HALO_PHI}

LINK_PORTS = ("tdata_i", "tvalid_i", "tready_o", "tlast_i", "tuser_i")
LANE_PORTS = ("tdata_o", "tvalid_o", "tready_i", "tlast_o")
APB_PORTS = ("paddr_i", "psel_i", "penable_i", "pwrite_i", "pwdata_i", "pstrb_i", "pprot_i", "pready_o", "prdata_o",
             "pslverr_o")
GROUP_PORTS = ["halo_active_o", "halo_bx_o"] + [f"halo_{lane}_{kind}_o" for lane in LINKS for kind in ("valid", "data")]
INPUT_PORTS = [f"halo_{side}_{port}_i" for side in SIDES for port in
               ["active", "bx"] + [f"{lane}_{kind}" for lane in LINKS for kind in ("valid", "data")]]


class InstancePorts:
    """The ports of one instance of tb_ring under the names gpf_top gives them.

    The input groups are not wrapper ports, because the neighbours drive
    them, so they are read from the instance itself.
    """

    def __init__(self, dut, name):
        self._dut = dut
        self._instance = getattr(dut, f"u_{name}")
        self._prefix = f"{name}_"
        self._name = f"{dut._name}.{name}"
        self._log = dut._log

    def __getattr__(self, attr):
        if attr.startswith("_"):
            raise AttributeError(attr)
        if attr == "clk_i":
            return self._dut.clk_i
        if attr in INPUT_PORTS:
            return getattr(self._instance, attr)
        return getattr(self._dut, self._prefix + attr)

    def __dir__(self):
        names = ["clk_i", "rst_ni"] + [f"{link}_{port}" for link in LINKS for port in LINK_PORTS]
        names += [f"{lane}_{port}" for lane in ("out", "pup", "jet", "tau") for port in LANE_PORTS]
        return names + list(APB_PORTS) + GROUP_PORTS + INPUT_PORTS


class RingMember(TopEnv):
    """TopEnv of one instance, on the clock and watchdog of the ring, its input groups only observed."""

    async def start(self, reset_cycles=8):
        self.dut.rst_ni.value = 0
        cocotb.start_soon(self._count())
        cocotb.start_soon(self._sample())
        await self.release_reset(reset_cycles)


class Ring:
    """Three instances of gpf_top, each checked against the model with the input groups it saw."""

    def __init__(self, dut, name, max_cycles):
        self.dut = dut
        self.name = name
        self.max_cycles = max_cycles
        self.members = {member: RingMember(InstancePorts(dut, member), f"{name}.{member}", max_cycles)
                        for member in NAMES}
        self.log = dut._log

    def __getitem__(self, member):
        return self.members[member]

    @property
    def cycle(self):
        return self.members["middle"].cycle

    async def start(self, reset_cycles=8):
        # Reset is applied before the first clock edge, because the flops may start from random values
        for member in self.members.values():
            member.dut.rst_ni.value = 0
        self.dut.clk_i.value = 0
        await Timer(1, "ns")
        start_clock(self.dut.clk_i)
        cocotb.start_soon(watchdog(self.dut.clk_i, self.max_cycles, self.name))
        await gather(member.start(reset_cycles) for member in self.members.values())

    async def configure(self, members=NAMES):
        await gather(configure(self.members[member], member) for member in members)

    def first_phase0(self):
        return max(member.ready_cycle for member in self.members.values()) + LEAD_IN

    async def finish(self, min_frames=1):
        """Every instance against the model with its observed input groups, then the ring helper on the traces."""
        outcomes = await gather((member.finish(min_frames=min_frames) for member in self.members.values()),
                                catch=True)
        errors = [f"{member}: {outcome}" for member, outcome in zip(NAMES, outcomes)
                  if isinstance(outcome, BaseException)]
        errors += self.ring_helper_problems()
        if errors:
            for error in errors:
                self.log.error(error)
            raise AssertionError(f"{len(errors)} instance(s) or ring check(s) failed, first: {errors[0]}")

    def ring_helper_problems(self):
        """The model's ring helper on the link and APB traces gives the results each instance was checked with.

        The helper runs every sender on its own trace, so it applies only
        while no instance was reset.
        """
        from gpf_model.halo import run_ring

        if any(len(member.segments) != 1 for member in self.members.values()):
            return []
        traces = {}
        for member_name, member in self.members.items():
            segment = member.segment
            traces[member_name] = replace(member.trace(segment, segment.end_cycle), halo_in={})
        ring = run_ring(traces, WIRING)
        problems = []
        for member_name, member in self.members.items():
            own, helper = member.results[0], ring[member_name]
            lanes = ("frames", "pup_frames", "jet_frames", "tau_frames")
            if [getattr(helper, lane) for lane in lanes] != [getattr(own, lane) for lane in lanes]:
                problems.append(f"{member_name}: ring helper frames differ from the run with the observed groups")
            if helper.halo_out != own.halo_out:
                problems.append(f"{member_name}: ring helper output group differs from the run with the observed "
                                "groups")
            if helper.counters != own.counters:
                changed = sorted(key for key in own.counters if helper.counters.get(key) != own.counters[key])
                problems.append(f"{member_name}: ring helper counters differ in {changed}")
        return problems


async def gather(coroutines, catch=False):
    """Run coroutines side by side and return their results, or with catch their exceptions in place."""
    tasks = [cocotb.start_soon(guarded(coroutine)) for coroutine in coroutines]
    outcomes = [await task for task in tasks]
    if not catch:
        for outcome in outcomes:
            if isinstance(outcome, BaseException):
                raise outcome
    return outcomes


async def guarded(coroutine):
    # An exception that leaves a task fails the whole test at once, before the other instances are checked
    try:
        return await coroutine
    except Exception as error:  # noqa: BLE001
        return error


async def configure(env, member, enables=None):
    await env.write(REG["REGION_CENTER"], region_center(0, CENTER_PHI[member]))
    await env.write(REG["HALO_CTRL"], ENABLES[member] if enables is None else enables)
    await env.write(REG["COMMIT"], 1)
    await wait_not_busy(env)


# OBJECT PLACEMENT

def owners(obj):
    """Instances whose links carry the object, and whether the middle region holds it.

    The instance whose phi core holds an object takes it, and the outer
    ends of the chain also take their outer phi halo on the links.
    """
    places = {name: place(obj.eta, obj.phi, CONFIG[name]) for name in NAMES}
    taken = [name for name, where in places.items() if where.inside and -CORE_PHI <= where.local_phi < CORE_PHI]
    if places["west"].inside and places["west"].local_phi < -CORE_PHI:
        taken.append("west")
    if places["east"].inside and places["east"].local_phi >= CORE_PHI:
        taken.append("east")
    return taken, places["middle"].inside


def split_event(event):
    """Per-instance link content of one crossing, and the middle region's whole content for the reference."""
    parts = {name: generator.EventObjects(bx=event.bx, vertex=event.vertex) for name in NAMES + ("reference",)}
    for kind in ("tracks", "hadronic", "em", "muons"):
        for obj in getattr(event, kind):
            taken, in_middle = owners(obj)
            for name in taken + (["reference"] if in_middle else []):
                getattr(parts[name], kind).append(obj)
    # The reference keeps what its links can carry, and a crossing cut here is left out of the physics check
    overfull = False
    for name, part in parts.items():
        for link, kind in enumerate(("tracks", "hadronic", "em", "muons")):
            objects = getattr(part, kind)
            if len(objects) <= CAPACITY[link]:
                continue
            if name != "reference":
                raise ValueError(f"{name} link {LINKS[link]} holds {len(objects)} objects")
            setattr(part, kind, objects[:CAPACITY[link]])
            overfull = True
    return parts, overfull


def local_to_global(member, local_eta, local_phi):
    phi = local_phi + CENTER_PHI[member]
    phi = phi - 1440 if phi >= 720 else phi + 1440 if phi < -720 else phi
    return local_eta, phi


def crowded_event(rng, bx, vertex_z0=0):
    """A crossing that fills the middle stores past capacity from its own core and both neighbours' send bands."""
    event = generator.EventObjects(bx=bx, vertex=Vertex(vertex_z0))
    bands = [("middle", -CORE_PHI, CORE_PHI, (20, 12, 10, 2)),
             ("west", CORE_PHI - HALO_PHI, CORE_PHI, (12, 8, 6, 1)),
             ("east", -CORE_PHI, HALO_PHI - CORE_PHI, (12, 8, 6, 1))]
    for member, low, high, counts in bands:
        for link, count in enumerate(counts):
            for _ in range(count):
                eta, phi = local_to_global(member, int(rng.integers(-REGION_ETA, REGION_ETA)),
                                           int(rng.integers(low, high)))
                pt = int(rng.exponential(40)) + 2
                if link == TRK:
                    obj = Track(pt=pt, eta=eta, phi=phi, z0=vertex_z0 + int(rng.integers(-6, 7)),
                                d0=int(rng.integers(-128, 128)), quality=int(rng.integers(0, 16)),
                                charge=int(rng.integers(0, 2)))
                    event.tracks.append(obj)
                elif link in (HAD, EM):
                    obj = Cluster(pt=pt, eta=eta, phi=phi, quality=int(rng.integers(0, 16)))
                    (event.hadronic if link == HAD else event.em).append(obj)
                else:
                    event.muons.append(Muon(pt=pt, eta=eta, phi=phi, charge=int(rng.integers(0, 2)),
                                            quality=int(rng.integers(0, 16))))
    return event


def crossings(rng, count, first_bx, crowded=()):
    """An empty crossing for the lock, then physics crossings over the three regions, crowded ones where asked."""
    source = generator.Generator("physics", geometry=SPAN)
    bxs = generator.bx_sequence(first_bx, count + 1)
    events = [generator.EventObjects(bx=bxs[0], vertex=Vertex(0))]
    for index, bx in enumerate(bxs[1:]):
        if index in crowded:
            events.append(crowded_event(rng, bx, int(rng.integers(-300, 301))))
        else:
            events.append(source.physics(bx, full=index % 2 == 1))
    return events


class RingStimulus:
    """Crossings split into the link content of every instance, each on its own grid."""

    def __init__(self, rng, events, first_phase0, skews):
        split = [split_event(event) for event in events]
        self.parts = [parts for parts, _ in split]
        self.overfull = {event.bx for event, (_, overfull) in zip(events, split) if overfull}
        self.crossings = {event.bx for event in events[1:]}
        self.lags = {name: generator.random_lags(rng, len(events)) for name in NAMES}
        self.first_phase0 = first_phase0
        self.skews = dict(skews)
        self.bursts = {name: {} for name in NAMES}

    def phase0(self, name, index=0):
        return self.first_phase0 + self.skews[name] + index * generator.EVENT_CYCLES

    def beats(self, name, first=0):
        """Link beats of one instance from crossing first on."""
        bursts = {(index - first, link): burst for (index, link), burst in self.bursts[name].items()
                  if index >= first}
        return generator.stream([part[name] for part in self.parts[first:]], self.phase0(name, first),
                                self.lags[name][first:], bursts)

    def reference(self):
        """The middle region's whole content on the middle's grid and lags."""
        return generator.stream([part["reference"] for part in self.parts], self.phase0("middle"),
                                self.lags["middle"])


# PHYSICS CHECK

def reference_trace(trace, reference_beats):
    """The middle's trace with its whole region on the links and every exchange enable written as 0."""
    apb = [(cycle, write, addr, 0 if write and addr == REG["HALO_CTRL"] else data, strobes)
           for cycle, write, addr, data, strobes in trace.apb]
    return replace(trace, beats=[list(beats) for beats in reference_beats], apb=apb, halo_in={})


def physics_problems(result, reference, crossings, overfull, observed=None, log=print):
    """Frames of the middle with the exchange against the reference without it, as multisets of candidate words.

    result holds the model events of the middle with the exchange, which
    decide which events are compared, and reference the model run without the
    exchange. crossings holds the crossing numbers that carry traffic, so that
    the events started on misses after it are not counted, and overfull those
    whose reference content was cut to the link capacity. observed maps a
    crossing number to the main, PUPPI, jet and tau words seen on the lanes
    (the jet or tau words None where no such frame was seen), or is None to
    compare the model's own frames. Jets and taus are compared where the
    PUPPI slots agree in order, because they follow from the slots alone.
    """
    from gpf_model.halo import exchange_hazards

    problems = []
    by_bx = {event.bx: event for event in reference.events}
    left_out = Counter()
    compared = jets_compared = taus_compared = 0
    for event in result.events:
        if event.words is None or event.pup_words is None or event.bx not in crossings:
            continue
        base = by_bx.get(event.bx)
        if base is None or base.words is None or base.pup_words is None:
            problems.append(f"crossing {event.bx}: no reference frame")
            continue
        _, reasons = exchange_hazards(event)
        reasons = list(reasons)
        if event.bx in overfull or any(base.extras.values()):
            reasons.append("reference past capacity")
        if event.truncated or base.truncated or event.pup_truncated or base.pup_truncated:
            reasons.append("candidates truncated")
        if reasons:
            left_out.update({category(reason) for reason in reasons})
            continue
        compared += 1
        words = observed.get(event.bx) if observed is not None else (event.words, event.pup_words, event.jet_words,
                                                                     event.tau_words)
        if words is None:
            problems.append(f"crossing {event.bx}: no observed frame")
            continue
        for lane, frame, want in zip(checks.CANDIDATE_LANES, words, (base.words, base.pup_words)):
            got = Counter(frame[1:1 + checks.header_fields(frame[0])["emitted"]])
            expected = Counter(want[1:1 + checks.header_fields(want[0])["emitted"]])
            if got != expected:
                problems.append(f"crossing {event.bx}: {lane.label} with the exchange holds "
                                f"{sum((got - expected).values())} word(s) the reference has not and misses "
                                f"{sum((expected - got).values())}")
        jet_compared, jet_problems = jet_physics_problems(event.bx, words[1], words[2], base)
        jets_compared += jet_compared
        problems += jet_problems
        tau_compared, tau_problems = tau_physics_problems(event.bx, words[1], words[3], base)
        taus_compared += tau_compared
        problems += tau_problems
    skipped = sum(1 for event in result.events if event.words is not None and event.bx in crossings) - compared
    log(f"physics check: {compared} events compared, {jets_compared} of them in their jets and {taus_compared} in "
        f"their taus, {skipped} left out"
        + "".join(f", {count} for {kind}" for kind, count in sorted(left_out.items())))
    if compared == 0:
        problems.append("physics check compared no event")
    return problems, compared, left_out


def jet_physics_problems(bx, pup_words, jet_words, base):
    """Jets and sums of the middle with the exchange against the reference, where the PUPPI slots are the same."""
    if jet_words is None or base.jet_words is None:
        return False, []
    slots = pup_words[1:1 + checks.header_fields(pup_words[0])["emitted"]]
    if list(slots) != list(base.pup_emitted_words):
        return False, []
    if list(jet_words[1:checks.JET_FRAME_WORDS - 1]) != list(base.jet_words[1:checks.JET_FRAME_WORDS - 1]):
        return True, [f"crossing {bx}: jets or sums with the exchange differ from the reference"]
    return True, []


def tau_physics_problems(bx, pup_words, tau_words, base):
    """Taus and lost seeds of the middle with the exchange against the reference, where the PUPPI slots are the same.

    The header and the CRC carry the exchange flags, so only the tau words
    and the lost-seed count are compared.
    """
    if tau_words is None or base.tau_words is None:
        return False, []
    slots = pup_words[1:1 + checks.header_fields(pup_words[0])["emitted"]]
    if list(slots) != list(base.pup_emitted_words):
        return False, []
    last = checks.TAU_FRAME_WORDS - 1
    if list(tau_words[1:last]) != list(base.tau_words[1:last]) or tau_words[last] & 0xFF != base.tau_words[last] & 0xFF:
        return True, [f"crossing {bx}: taus with the exchange differ from the reference"]
    return True, []


def category(reason):
    """The kind of a reason given for leaving an event out of the physics check."""
    reason = str(reason)
    for words, kind in (("no free slot", "store past capacity"), ("lost to a link object", "store past capacity"),
                        ("capacity", "store past capacity"), ("dR2", "tie in dR squared"),
                        ("output pt", "tie in output pt"), ("truncated", "truncation")):
        if words in reason:
            return kind
    return reason


def observed_frames(segment):
    main = checks.frames_by_bx(segment, checks.OUT)
    pup = checks.frames_by_bx(segment, checks.PUP)
    jet = checks.frames_by_bx(segment, checks.JET)
    tau = checks.frames_by_bx(segment, checks.TAU)
    return {bx: (words, pup[bx], jet.get(bx), tau.get(bx)) for bx, words in main.items() if bx in pup}


def physics_check(ring, stimulus):
    """The physics check on the middle instance of a run without resets."""
    middle = ring["middle"]
    segment = middle.segment
    trace = middle.trace(segment, segment.end_cycle)
    reference = Model().run(reference_trace(trace, stimulus.reference()))
    problems, _, _ = physics_problems(middle.results[-1], reference, stimulus.crossings, stimulus.overfull,
                                      observed_frames(segment), ring.log.info)
    return problems


def cycles_for(events):
    return (events + 24) * FRAME_WORDS + 6000

