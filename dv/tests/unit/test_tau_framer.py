import random
import sys
import zlib
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, Timer

from common.fields import TAP_EVT, Layout
from common.runner import run_cocotb, start_clock, watchdog

MODEL_DIR = Path(__file__).resolve().parents[2] / "model"
if str(MODEL_DIR) not in sys.path:
    sys.path.insert(0, str(MODEL_DIR))

from gpf_model import taus as model  # noqa: E402
from gpf_model.formats import FLAG_NAMES  # noqa: E402
from gpf_model.framer import OutputBuffer  # noqa: E402

# Event cycles of the tau chain and the tau framer
CADENCE = 48
NUM_PES = 8
PE_STEP = 3
CLOSE_CYCLE = 351
EVENT_CYCLE = 373
DECISION_CYCLE = 376
HEADER_CYCLE = 379
FRAME_WORDS = 10
BUFFER_LIMIT = 10  # written when at most this many words wait
NUM_SLOTS = 46
PT_MAX = 0xFFFF
ISO_MAX = 0x1FFF
HEADER_TAG = 0xE1
TRAILER_TAG = 0x1E

# See test_sorter.py: random initial values give a clock edge at time zero.
TIME_ZERO_PLUSARGS = ["+verilator+rand+reset+1"]

TAU = Layout([("valid", 1, False), ("iso", 13, False), ("charge", 7, True), ("strips", 6, False),
              ("prongs", 6, False), ("phi", 11, True), ("eta", 12, True), ("pt", 16, False)])
CFG = Layout([("seed_threshold", 14, False), ("signal_dr2", 16, False), ("iso_dr2", 16, False),
              ("rel_iso", 8, False)])
TAU_EVT = Layout([("tap", TAP_EVT.width, False), ("seeds", 4, False), ("lost_seeds", 7, False)])
COUNTS = Layout([("frame_written", 1, False), ("frame_dropped", 1, False), ("taus", 4, False),
                 ("isolated", 4, False), ("lost_seeds", 7, False)])


def read(signal):
    raw = signal.value
    return raw.to_unsigned() if hasattr(raw, "to_unsigned") else int(raw)


# INDEPENDENT ENCODING
# Written from the frame tables of the interface specification, to cross-check the model's frame builder.
def spec_tau_word(tau, rel_iso):
    prongs, strips, charge = tau["prongs"], tau["strips"], tau["charge"]
    if prongs == 1:
        mode = 0 if strips == 0 else 1
    else:
        mode = 2 if prongs == 3 else 3
    isolated = int(tau["iso"] * 256 <= tau["pt"] * rel_iso)
    return (tau["pt"]
            | (tau["eta"] & 0xFFF) << 16
            | (tau["phi"] & 0x7FF) << 28
            | min(prongs, 7) << 39
            | (max(-4, min(3, charge)) & 0x7) << 42
            | min(strips, 7) << 45
            | mode << 48
            | isolated << 50
            | tau["iso"] << 51)


def spec_frame(event, dropped):
    isolated = sum(tau["iso"] * 256 <= tau["pt"] * event.rel_iso for tau in event.taus)
    header = (event.bx
              | len(event.taus) << 12
              | isolated << 16
              | int(event.lost_seeds > 0) << 23
              | event.emitted << 24
              | event.flags << 32
              | event.vtx_missing << 52
              | int(dropped) << 53
              | event.halo << 54
              | HEADER_TAG << 56)
    words = [header] + [spec_tau_word(tau, event.rel_iso) for tau in event.taus]
    words += [0] * (NUM_PES - len(event.taus))
    low = event.lost_seeds | TRAILER_TAG << 24
    data = b"".join(word.to_bytes(8, "little") for word in words) + low.to_bytes(4, "little")
    assert len(data) == 76
    return words + [low | zlib.crc32(data) << 32]


# STIMULUS
def draw_counts(rng, budget):
    """Exact prongs, charge and strips of one tau with at most budget signal members."""
    prongs = min(budget, rng.choice([1, 1, 1, 2, 3, 3, 3, 4, 5, 6, 7, 8, 9, 11, rng.randrange(1, 47)]))
    strips = min(budget - prongs, rng.choice([0, 0, 0, 1, 2, 3, 7, 8, 9, 16, rng.randrange(0, 47)]))
    plus = rng.choice([0, prongs, rng.randrange(prongs + 1)])
    return prongs, 2 * plus - prongs, strips


def random_tau(rng, rel_iso, prongs, charge, strips):
    pt = rng.choice([PT_MAX, rng.randrange(64), rng.randrange(PT_MAX + 1), rng.randrange(PT_MAX + 1)])
    cut = pt * rel_iso // 256
    iso = rng.choice([ISO_MAX, 0, rng.randrange(ISO_MAX + 1), cut, cut + 1, cut - 1])
    iso = max(0, min(ISO_MAX, iso))
    eta = rng.choice([-2048, 2047, rng.randrange(-2048, 2048)])
    phi = rng.choice([-1024, 1023, rng.randrange(-720, 720)])
    return dict(pt=pt, eta=eta, phi=phi, prongs=prongs, charge=charge, strips=strips, iso=iso)


class TauEvent:
    """Taus and record of one event as the tau chain hands them to the framer."""

    def __init__(self, rng, count=None, taus=None, rel_iso=None, lost_seeds=None):
        self.rel_iso = rng.choice([0, 64, 255, rng.randrange(256)]) if rel_iso is None else rel_iso
        if taus is None:
            count = rng.choice([0, 1, 2, 3, 5, 8, 8, rng.randrange(NUM_PES + 1)]) if count is None else count
            # Lost seeds exist only beside eight seeds, and none of them is a signal member
            if lost_seeds is None:
                lost_seeds = rng.choice([0, 0, 1, rng.randrange(NUM_SLOTS - NUM_PES + 1)]) if count == NUM_PES else 0
            budget = NUM_SLOTS - lost_seeds - count
            taus = []
            for _ in range(count):
                prongs, charge, strips = draw_counts(rng, budget + 1)
                budget -= prongs + strips - 1
                taus.append(random_tau(rng, self.rel_iso, prongs, charge, strips))
        self.taus = taus
        self.lost_seeds = lost_seeds or 0
        members = sum(tau["prongs"] + tau["strips"] for tau in taus)
        assert members + self.lost_seeds <= NUM_SLOTS, "more members than slots"
        self.emitted = rng.randrange(members + self.lost_seeds, NUM_SLOTS + 1)
        self.bx = rng.randrange(3564)
        self.flags = sum((rng.randrange(32) if rng.random() < 0.3 else 0) << (5 * link) for link in range(4))
        self.vtx_missing = rng.randrange(2)
        self.halo = rng.randrange(4)  # minus in bit 0, plus in bit 1
        # Fields that the frame does not carry
        self.commit = rng.randrange(2)
        self.pup_written = rng.randrange(2)
        self.capture = 0  # set by the capture test only
        self.cfg_other = dict(seed_threshold=rng.randrange(1 << 14), signal_dr2=rng.randrange(1 << 16),
                              iso_dr2=rng.randrange(1 << 16))
        self.close_offsets = [PE_STEP * pe for pe in range(NUM_PES)]  # from CLOSE_CYCLE

    def respace(self, rng, gaps):
        """Closes in PE order with gaps drawn from gaps, the record after the last one."""
        self.close_offsets = [0]
        for _ in range(NUM_PES - 1):
            self.close_offsets.append(self.close_offsets[-1] + rng.choice(gaps))
        return self

    def record_offset(self):
        """Record cycle from event cycle 0: the chain's, or the cycle after a later last close."""
        return max(EVENT_CYCLE, CLOSE_CYCLE + self.close_offsets[-1] + 1)

    def tau_input(self, pe, junk=None):
        """tau_t of PE pe. With junk, a PE without a seed still shows a seed position."""
        if pe < len(self.taus):
            return TAU.pack(dict(valid=1, **self.taus[pe]))
        if junk is None:
            return 0
        return TAU.pack(dict(valid=0, eta=junk.randrange(-2048, 2048), phi=junk.randrange(-1024, 1024)))

    def cfg(self):
        return CFG.pack(dict(rel_iso=self.rel_iso, **self.cfg_other))

    def record(self):
        tap = TAP_EVT.pack(dict(bx=self.bx, flags=self.flags, vtx_missing=self.vtx_missing, halo=self.halo,
                                commit=self.commit, capture=self.capture, written=self.pup_written,
                                emitted=self.emitted))
        return TAU_EVT.pack(dict(tap=tap, seeds=len(self.taus), lost_seeds=self.lost_seeds))

    def outcome(self):
        taus = []
        for pe, fields in enumerate(self.taus):
            tau = model.Tau(seed=pe, eta=fields["eta"], phi=fields["phi"], total=fields["pt"],
                            prongs=fields["prongs"], charge=fields["charge"], strips=fields["strips"],
                            iso_total=fields["iso"])
            tau.isolated = model.passes_isolation(tau.pt, tau.iso, self.rel_iso)
            taus.append(tau)
        return model.TauOutcome(taus=taus, blocked=[], lost_seeds=list(range(self.lost_seeds)))

    def frame(self, dropped):
        """The model's frame, checked against the encoding written from the specification."""
        link_flags = [{name: (self.flags >> (5 * link + bit)) & 1 for bit, name in enumerate(FLAG_NAMES)}
                      for link in range(4)]
        words = model.build_tau_frame(self.bx, self.outcome(), self.emitted, link_flags, self.vtx_missing, dropped,
                                      dict(minus=self.halo & 1, plus=self.halo >> 1))
        independent = spec_frame(self, dropped)
        assert words == independent, (
            f"reference model and specification encodings differ: {[hex(w) for w in words]} "
            f"{[hex(w) for w in independent]}")
        return words

    def counts(self, written):
        return COUNTS.pack(dict(frame_written=int(written), frame_dropped=int(not written), taus=len(self.taus),
                                isolated=self.outcome().isolated_count, lost_seeds=self.lost_seeds))


def describe(number, got, want):
    """Field-by-field text of a word that differs from the model's."""
    if number == 0:
        return f"header {model.unpack_tau_header(got)}, expected {model.unpack_tau_header(want)}"
    if number == FRAME_WORDS - 1:
        return f"trailer {model.unpack_tau_trailer(got)}, expected {model.unpack_tau_trailer(want)}"
    return f"tau {model.unpack_tau_word(got)}, expected {model.unpack_tau_word(want)}"


# BENCH
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.junk = random.Random(11)  # inputs outside their cycles
        self.cases = {}
        self.loose = False  # seed positions on unseeded PEs, settings changing between closes

    def hit(self, name, count=1):
        self.cases[name] = self.cases.get(name, 0) + count

    def idle_inputs(self):
        dut = self.dut
        dut.tau_i.value = 0
        dut.tau_index_i.value = 0
        dut.tau_close_i.value = 0
        dut.cfg_i.value = 0
        dut.evt_i.value = 0
        dut.evt_valid_i.value = 0
        dut.tau_tready_i.value = 0

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_ni.value = 0
        self.idle_inputs()
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            assert read(dut.tau_tvalid_o) == 0, "tvalid high in reset"
        dut.rst_ni.value = 1

    def schedule(self, events, bases, reset_at, reset_cycles):
        """Inputs by cycle: closes, settings and records. Nothing of an event is driven once a reset cut it."""
        closes, settings, records = {}, {}, {}
        for index, (event, base) in enumerate(zip(events, bases)):
            first = base + CLOSE_CYCLE
            if reset_at is not None and first < reset_at + reset_cycles and base + DECISION_CYCLE >= reset_at:
                assert first < reset_at, "close inside the reset"
                cut = True
            else:
                cut = False
            for pe in range(NUM_PES):
                cycle = first + event.close_offsets[pe]
                if not (cut and cycle >= reset_at):
                    closes[cycle] = (pe, event.tau_input(pe, self.junk if self.loose else None))
            if not (cut and first >= reset_at):
                settings[first] = event.cfg()
            if not (cut and base + event.record_offset() >= reset_at):
                records[base + event.record_offset()] = index
        return closes, settings, records

    async def run(self, events, bases, ready, check_latency=False, reset_at=None, reset_cycles=5):
        """Drive event k with its event cycle 0 at bases[k] and check every lane word, decision and count.

        ready(cycle) gives tau_tready_i. With reset_at, reset is asserted in that
        cycle for reset_cycles cycles. Frames not yet wholly on the lane and
        events not yet decided are lost, and the model starts again. Returns the
        level W seen by the model at each decision.
        """
        dut = self.dut
        await self.reset()
        closes, settings, records = self.schedule(events, bases, reset_at, reset_cycles)

        last = max(bases) + HEADER_CYCLE + FRAME_WORDS + 10
        buffer = OutputBuffer([], FRAME_WORDS)
        assert buffer.limit == BUFFER_LIMIT
        decisions = {}  # decision cycle to event index
        expected, received, levels = [], [], []
        counts = {}
        spy_expected = {}  # cycle -> spy_o
        self.spy_words = []  # written bit of every captured word seen
        beat, current, held = 0, [], None
        transfers = 0
        cfg = self.junk.getrandbits(CFG.width)
        cycle = 0

        while cycle < last or beat != 0 or transfers < buffer.written_words:
            assert cycle < last + 3000, "lane did not drain"
            await FallingEdge(dut.clk_i)

            # RESET IN A RUN
            if cycle == reset_at:
                dut.rst_ni.value = 0
                self.idle_inputs()
                await Timer(1, "ns")
                assert read(dut.tau_tvalid_o) == 0, "tvalid high right after reset"
                assert read(dut.cnt_o) == 0, "count right after reset"
                for _ in range(reset_cycles):
                    await FallingEdge(dut.clk_i)
                    assert read(dut.tau_tvalid_o) == 0, "tvalid high in reset"
                    assert read(dut.cnt_o) == 0, "count in reset"
                dut.rst_ni.value = 1
                expected = expected[: len(received)]
                buffer = OutputBuffer([], FRAME_WORDS)
                decisions = {c: k for c, k in decisions.items() if c < reset_at}
                transfers = 0
                beat, current, held = 0, [], None
                counts.clear()
                spy_expected.clear()
                cycle += reset_cycles
                self.hit("reset")

            # LANE
            # tready set at this falling edge decides the transfer at the next rising edge
            ready_now = ready(cycle)
            dut.tau_tready_i.value = ready_now
            valid = read(dut.tau_tvalid_o)
            data = read(dut.tau_tdata_o)
            tlast = read(dut.tau_tlast_o)
            if held is not None:
                assert valid == 1, f"cycle {cycle}: tvalid dropped before the transfer"
                assert (data, tlast) == held, f"cycle {cycle}: tdata or tlast changed under backpressure"
            held = None
            if valid:
                assert tlast == (beat == FRAME_WORDS - 1), f"cycle {cycle}: tlast {tlast} on beat {beat}"
                if ready_now:
                    current.append((cycle, data))
                    beat += 1
                    if beat == FRAME_WORDS:
                        received.append(current)
                        current, beat = [], 0
                else:
                    held = (data, tlast)
                    self.hit("held")

            # DECISION MODEL
            index = decisions.pop(cycle, None)
            if index is not None:
                event = events[index]
                level = buffer.waiting(cycle)
                levels.append(level)
                pending = int(buffer.drop_pending)
                written, dropped = buffer.decide(cycle, cycle + HEADER_CYCLE - DECISION_CYCLE)
                counts[cycle + 1] = event.counts(written)
                # A captured frame goes to the capture one cycle after each word forms, written or dropped
                if event.capture:
                    for number, word in enumerate(event.frame(pending)):
                        spy_expected[cycle + 1 + number] = (1 << 71) | (int(written) << 70) | (number << 64) | word
                if written:
                    expected.append((index, event.frame(dropped), cycle + HEADER_CYCLE - DECISION_CYCLE))
                    self.hit("dropped_flag" if dropped else "written")
                else:
                    self.hit("dropped")
            if valid and ready_now:
                buffer.transfer_cycles.append(cycle)
                transfers += 1

            # COUNTS
            cnt = read(dut.cnt_o)
            want = counts.pop(cycle, 0)
            assert cnt == want, (f"cycle {cycle}: cnt_o {COUNTS.unpack(cnt)}, expected {COUNTS.unpack(want)}")

            # CAPTURE TAP
            spy = read(dut.spy_o)
            want = spy_expected.pop(cycle, 0)
            assert spy == want, f"cycle {cycle}: spy_o {spy:#x}, expected {want:#x}"
            if want:
                self.spy_words.append((want >> 70) & 1)

            # INPUT DRIVE
            close = closes.get(cycle)
            dut.tau_close_i.value = int(close is not None)
            if close is None:
                dut.tau_index_i.value = self.junk.randrange(NUM_PES)
                dut.tau_i.value = 0
            else:
                dut.tau_index_i.value = close[0]
                dut.tau_i.value = close[1]
            cfg = settings.get(cycle, cfg)
            if self.loose and close is None:
                dut.cfg_i.value = self.junk.getrandbits(CFG.width)
            else:
                dut.cfg_i.value = cfg
            index = records.get(cycle)
            dut.evt_valid_i.value = int(index is not None)
            if index is None:
                dut.evt_i.value = self.junk.getrandbits(TAU_EVT.width)
            else:
                dut.evt_i.value = events[index].record()
                decisions[cycle + DECISION_CYCLE - EVENT_CYCLE] = index
            cycle += 1

        # FRAMES
        assert not counts, f"counts not seen: {counts}"
        assert not spy_expected, f"captured words left at cycles {sorted(spy_expected)}"
        assert not decisions, f"decisions not made: {decisions}"
        assert len(received) == len(expected), (
            f"{len(received)} frames on the lane, expected {len(expected)} (levels {levels})")
        for number, (got, (index, want, header_cycle)) in enumerate(zip(received, expected)):
            words = [data for _, data in got]
            for j in range(FRAME_WORDS):
                assert words[j] == want[j], (
                    f"frame {number} (event {index}) word {j}: {words[j]:#018x}, expected {want[j]:#018x}, "
                    + describe(j, words[j], want[j]))
            data = b"".join(word.to_bytes(8, "little") for word in words[:-1])
            data += (words[-1] & 0xFFFFFFFF).to_bytes(4, "little")
            assert words[-1] >> 32 == zlib.crc32(data), f"frame {number}: CRC is not zlib's"
            if check_latency:
                cycles = [beat_cycle for beat_cycle, _ in got]
                assert cycles == list(range(header_cycle, header_cycle + FRAME_WORDS)), (
                    f"event {index}: frame in cycles {cycles}, header expected in {header_cycle}")
            self.tally(events[index], want)
        self.received = len(received)
        return levels

    def tally(self, event, words):
        """Cases seen in the written frames."""
        self.hit(f"taus{len(event.taus)}")
        for tau, word in zip(event.taus, words[1:]):
            fields = model.unpack_tau_word(word)
            self.hit(f"mode{fields.mode}")
            self.hit("prongs_clamped", tau["prongs"] > 7)
            self.hit("strips_clamped", tau["strips"] > 7)
            self.hit("charge_high", tau["charge"] > 3)
            self.hit("charge_low", tau["charge"] < -4)
            self.hit("pt_max", tau["pt"] == PT_MAX)
            self.hit("iso_max", tau["iso"] == ISO_MAX)
            self.hit("iso_at_cut", tau["iso"] * 256 == tau["pt"] * event.rel_iso)
            self.hit("iso_past_cut", tau["iso"] == tau["pt"] * event.rel_iso // 256 + 1)
            self.hit("isolated", fields.isolated)


def grid(count, rng=None, first=20 - CLOSE_CYCLE):
    """Event cycle 0 of each event, 48 apart, or with grid slots skipped and shifted when rng is given.

    The first event starts before the bench so that its first close comes 20 cycles after reset.
    """
    bases = [first]
    for _ in range(count - 1):
        step = CADENCE if rng is None else rng.choice([CADENCE, CADENCE, 2 * CADENCE, CADENCE + rng.randrange(1, 60)])
        bases.append(bases[-1] + step)
    return bases


async def start(dut, cycles):
    dut.rst_ni.value = 0
    await Timer(1, "ns")
    start_clock(dut.clk_i)
    cocotb.start_soon(watchdog(dut.clk_i, cycles, "tau framer"))
    return Bench(dut)


def always(cycle):
    return 1


# DIRECTED TAUS
def clamp_events(rng):
    """Every clamp, decay mode and truncation trap of the tau word, at random PEs of events that fit 46 slots."""
    counts = [
        (1, 1, 0), (1, -1, 1), (1, 1, 7), (1, -1, 8), (1, 1, 9), (1, -1, 16), (1, 1, 45), (3, 3, 0),
        (3, -3, 8), (3, 1, 43), (2, 0, 0), (2, 2, 5), (4, 4, 0), (4, -4, 1), (5, 5, 0), (5, -5, 0),
        (7, 7, 0), (7, -7, 7), (8, 8, 0), (8, -8, 0), (9, 9, 0), (9, -9, 0), (11, 1, 0), (11, -11, 8),
        (17, -1, 0), (19, 3, 0), (46, 46, 0), (46, -46, 0), (33, 33, 13), (35, -35, 11), (43, 5, 3), (6, 0, 0),
    ]
    events = []
    for _ in range(2):
        rng.shuffle(counts)
        pending = list(counts)
        while pending:
            taus, members = [], 0
            while pending and len(taus) < NUM_PES and members + sum(pending[0][::2]) <= NUM_SLOTS:
                entry = pending.pop(0)
                members += entry[0] + entry[2]
                taus.append(random_tau(rng, 0, *entry))
            # Fill up with one-prong taus where slots remain
            while len(taus) < NUM_PES and members < NUM_SLOTS and rng.random() < 0.6:
                members += 1
                taus.insert(rng.randrange(len(taus) + 1), random_tau(rng, 0, 1, rng.choice([-1, 1]), 0))
            events.append(TauEvent(rng, taus=taus, rel_iso=rng.randrange(256)))
    return events


def isolation_events(rng):
    """Isolation exactly at the cut and one past it, at the extremes of pt, iso and rel_iso."""
    cases = [
        # (pt, iso, rel_iso)
        (4 * 1000, 1000, 64), (4 * 1000, 1001, 64), (256, 1, 1), (256, 2, 1), (0, 0, 0), (1, 0, 0),
        (5, 1, 0), (PT_MAX, 0, 0), (PT_MAX, ISO_MAX, 255), (PT_MAX, ISO_MAX, 32), (8 * ISO_MAX, ISO_MAX, 32),
        (8 * ISO_MAX - 1, ISO_MAX, 32), (8192, 8160, 255), (8191, 8160, 255), (256, 255, 255), (256, 256, 255),
        (PT_MAX, 8191, 31), (PT_MAX, 7935, 31), (PT_MAX, 7936, 31), (2 * 3000, 3000, 128), (2 * 3000, 3001, 128),
        (65280, 8160, 32), (65280, 8161, 32), (PT_MAX, 0, 1), (0, 1, 255),
    ]
    events = []
    for pt, iso, rel_iso in cases:
        # The case sits at a random PE among three-prong taus of the same event
        taus = [random_tau(rng, rel_iso, 3, 1, 0) for _ in range(rng.randrange(NUM_PES))]
        case = random_tau(rng, rel_iso, 1, rng.choice([-1, 1]), rng.randrange(3))
        case.update(pt=pt, iso=iso)
        taus.insert(rng.randrange(len(taus) + 1), case)
        events.append(TauEvent(rng, taus=taus, rel_iso=rel_iso))
    return events


# TESTS
@cocotb.test()
async def latency_and_content(dut):
    """Lane always ready: every frame written, header three cycles after the decision, words back to back."""
    bench = await start(dut, 6000)
    rng = random.Random(5)
    counts = [NUM_PES, NUM_PES, NUM_PES, 0, NUM_PES, 0, 0, NUM_PES, 1, 0, 7, NUM_PES]
    events = [TauEvent(rng, count) for count in counts] + [TauEvent(rng) for _ in range(40)]
    levels = await bench.run(events, grid(len(events)), always, check_latency=True)
    assert bench.received == len(events)
    assert max(levels) <= 0, f"levels {levels}"
    dut._log.info("cases %s", bench.cases)
    for name in ("taus0", "taus8", "mode0", "mode1", "mode2", "mode3", "isolated"):
        assert bench.cases.get(name), f"no {name} in {bench.cases}"


@cocotb.test()
async def clamps_and_modes(dut):
    """Every clamp of prongs, strips and charge, and each decay mode from the exact counts."""
    bench = await start(dut, 8000)
    rng = random.Random(7)
    events = clamp_events(rng)
    await bench.run(events, grid(len(events)), always, check_latency=True)
    assert bench.received == len(events)
    dut._log.info("cases %s", bench.cases)
    for name in ("mode0", "mode1", "mode2", "mode3", "prongs_clamped", "strips_clamped", "charge_high",
                 "charge_low"):
        assert bench.cases.get(name), f"no {name} in {bench.cases}"


@cocotb.test()
async def isolation_cut(dut):
    """iso * 256 exactly pt * rel_iso and one past it, with pt and iso at their maxima."""
    bench = await start(dut, 6000)
    rng = random.Random(13)
    events = isolation_events(rng)
    await bench.run(events, grid(len(events)), always, check_latency=True)
    assert bench.received == len(events)
    dut._log.info("cases %s", bench.cases)
    for name in ("iso_at_cut", "iso_past_cut", "pt_max", "iso_max"):
        assert bench.cases.get(name), f"no {name} in {bench.cases}"


@cocotb.test()
async def gaps(dut):
    """Events with skipped and shifted grid slots, lane ready."""
    bench = await start(dut, 8000)
    rng = random.Random(9)
    events = [TauEvent(rng) for _ in range(50)]
    await bench.run(events, grid(len(events), rng), always, check_latency=True)
    assert bench.received == len(events)


@cocotb.test()
async def stall_sweep(dut):
    """A single stall of every length from 0 to 100 cycles from the first header."""
    bench = await start(dut, 101 * 500)
    rng = random.Random(17)
    seen = set()
    for length in range(101):
        events = [TauEvent(rng) for _ in range(5)]
        bases = grid(len(events))
        first_header = bases[0] + HEADER_CYCLE
        levels = await bench.run(events, bases, lambda cycle: int(not first_header <= cycle < first_header + length))
        seen.update(levels)
    # Exactly at the limit the frame is written, one word past it dropped
    assert BUFFER_LIMIT in seen and BUFFER_LIMIT + 1 in seen, f"levels seen {sorted(seen)}"


@cocotb.test()
async def random_backpressure(dut):
    """Random backpressure with long stalls, so frames are dropped and the dropped flag is set."""
    bench = await start(dut, 80 * 100 + 4000)
    rng = random.Random(29)
    events = [TauEvent(rng) for _ in range(80)]
    bases = grid(len(events), random.Random(31))

    pattern = []
    while len(pattern) < bases[-1] + HEADER_CYCLE + 200:
        pattern += [0] * rng.choice([0, 0, 1, 3, 10, 30, 90, 150])
        pattern += [1] * rng.choice([1, 2, 5, 20, 60])

    levels = await bench.run(events, bases, lambda cycle: pattern[cycle] if cycle < len(pattern) else 1)
    dut._log.info("cases %s, levels %s", bench.cases, levels)
    assert any(level > BUFFER_LIMIT for level in levels), f"no drop in {levels}"
    assert any(0 < level <= BUFFER_LIMIT for level in levels), f"no written frame behind a backlog in {levels}"
    assert bench.cases.get("dropped_flag"), f"no frame flagged after a drop in {bench.cases}"


@cocotb.test()
async def capture_tap(dut):
    """Captured frames, written and dropped, next to uncaptured ones and back to back."""
    bench = await start(dut, 80 * 100 + 4000)
    rng = random.Random(59)
    events = [TauEvent(rng) for _ in range(80)]
    for number, event in enumerate(events):
        event.capture = int(number in (1, 2, 3, 7) or (number > 8 and rng.random() < 0.4))
    bases = grid(len(events), random.Random(61))

    pattern = []
    while len(pattern) < bases[-1] + HEADER_CYCLE + 200:
        pattern += [0] * rng.choice([0, 0, 1, 3, 10, 30, 90, 150])
        pattern += [1] * rng.choice([1, 2, 5, 20, 60])

    await bench.run(events, bases, lambda cycle: pattern[cycle] if cycle < len(pattern) else 1)
    assert len(bench.spy_words) == FRAME_WORDS * sum(event.capture for event in events)
    assert set(bench.spy_words) == {0, 1}, "captured frames not both written and dropped"


@cocotb.test()
async def reset_in_run(dut):
    """Reset with a drop pending, with frames on the lane, being formed, between closes and before a decision."""
    bench = await start(dut, 12000)
    rng = random.Random(43)

    # Frame 0 leaves before the stall, frames 1 and 2 wait and frame 3 is
    # dropped. Reset then clears the buffer and the pending dropped flag.
    events = [TauEvent(rng, NUM_PES) for _ in range(8)]
    bases = grid(4) + [grid(1)[0] + (6 + k) * CADENCE for k in range(4)]
    first_header = bases[0] + HEADER_CYCLE
    reset_at = bases[3] + DECISION_CYCLE + 4
    levels = await bench.run(events, bases, lambda cycle: int(cycle < first_header + 20 or cycle > reset_at + 30),
                             reset_at=reset_at)
    assert levels == [0, 0, 10, 20, 0, 0, 0, 0], f"levels {levels}"
    assert bench.received == 5, f"{bench.received} frames"

    # Frame 1 half on the lane and still being formed
    events = [TauEvent(rng) for _ in range(6)]
    bases = grid(len(events))
    await bench.run(events, bases, always, reset_at=bases[1] + HEADER_CYCLE + 4, reset_cycles=3)
    assert bench.received == 5, f"{bench.received} frames"

    # Frame 1 being formed, its header not yet on the lane
    events = [TauEvent(rng) for _ in range(6)]
    bases = grid(len(events))
    await bench.run(events, bases, always, reset_at=bases[1] + DECISION_CYCLE + 1, reset_cycles=1)
    assert bench.received == 5, f"{bench.received} frames"

    # Between the closes of event 2, so its other closes and its record never come
    events = [TauEvent(rng, NUM_PES) for _ in range(6)]
    bases = grid(len(events))
    await bench.run(events, bases, always, reset_at=bases[2] + CLOSE_CYCLE + 3 * PE_STEP + 1, reset_cycles=2)
    assert bench.received == 5, f"{bench.received} frames"

    # Between the record of event 1 and its decision
    events = [TauEvent(rng) for _ in range(5)]
    bases = grid(len(events))
    await bench.run(events, bases, always, reset_at=bases[1] + EVENT_CYCLE + 1, reset_cycles=1)
    assert bench.received == 4, f"{bench.received} frames"
    dut._log.info("cases %s", bench.cases)


@cocotb.test()
async def first_close_after_reset(dut):
    """The first close one cycle after reset, and in the first cycle after a reset in a run."""
    bench = await start(dut, 6000)
    rng = random.Random(61)
    for count in (NUM_PES, 1, 0):
        events = [TauEvent(rng, count)] + [TauEvent(rng) for _ in range(3)]
        await bench.run(events, grid(len(events), first=-CLOSE_CYCLE), always, check_latency=True)
        assert bench.received == len(events)

    # Reset while frame 0 is on the lane, and event 1 closes at the first rising edge after it
    events = [TauEvent(rng, NUM_PES) for _ in range(4)]
    reset_at = grid(1)[0] + HEADER_CYCLE + 2
    bases = grid(1) + [reset_at + 2 - CLOSE_CYCLE + k * CADENCE for k in range(3)]
    await bench.run(events, bases, always, check_latency=True, reset_at=reset_at, reset_cycles=2)
    assert bench.received == 3, f"{bench.received} frames"


@cocotb.test()
async def closes_at_other_spacings(dut):
    """Closes in PE order one to five cycles apart, the record after the last close.

    The chain spaces its closes three cycles apart, and the framer's port
    contract allows any spacing down to one close a cycle.
    """
    bench = await start(dut, 12000)
    rng = random.Random(67)
    events = [TauEvent(rng, NUM_PES).respace(rng, [1]) for _ in range(4)]
    events += [TauEvent(rng, NUM_PES).respace(rng, [2]) for _ in range(2)]
    events += [TauEvent(rng).respace(rng, [1, 2, 3, 4, 5]) for _ in range(40)]
    await bench.run(events, grid(len(events)), always, check_latency=True)
    assert bench.received == len(events)

    pattern = []
    while len(pattern) < 50 * CADENCE:
        pattern += [0] * rng.choice([0, 1, 5, 40, 120]) + [1] * rng.choice([1, 10, 60])
    events = [TauEvent(rng).respace(rng, [1, 2, 3, 4, 5]) for _ in range(40)]
    await bench.run(events, grid(len(events), random.Random(71)),
                    lambda cycle: pattern[cycle] if cycle < len(pattern) else 1)


@cocotb.test()
async def settings_read_on_closes(dut):
    """Settings that change outside the closes, and seed positions shown by PEs without a seed.

    The chain holds its settings from one PE 0 close to the next and clears
    unseeded taus, so this goes past its behaviour to the framer's own port
    contract: rel_iso is read only on a close, and an unseeded PE gives an
    idle word whatever position it shows.
    """
    bench = await start(dut, 12000)
    bench.loose = True
    rng = random.Random(53)
    events = [TauEvent(rng, count) for count in (0, 1, 3, 7, 0)] + [TauEvent(rng) for _ in range(40)]
    pattern = []
    while len(pattern) < 60 * CADENCE:
        pattern += [0] * rng.choice([0, 1, 5, 40, 120]) + [1] * rng.choice([1, 10, 60])
    await bench.run(events, grid(len(events), random.Random(59)),
                    lambda cycle: pattern[cycle] if cycle < len(pattern) else 1)
    dut._log.info("cases %s", bench.cases)


def sources(macro):
    models = ["dv/models/fakeregfile_64x64.sv", "dv/models/fakeregfile_128x64.sv"] if macro else []
    return ["rtl/gpf_pkg.sv", "rtl/gpf_crc_pkg.sv", *models, "rtl/gpf_ram_1r1w.sv", "rtl/gpf_frame_buffer.sv",
            "rtl/gpf_tau_framer.sv"]


def test_tau_framer():
    run_cocotb(
        name="tau/unit_tau_framer",
        toplevel="gpf_tau_framer",
        test_module="test_tau_framer",
        filelist=None,
        sources=sources(macro=False),
        build_args=["-j", "2"],
        plusargs=TIME_ZERO_PLUSARGS,
    )


def test_tau_framer_macro():
    """The same tests on the 64x64 register-file macro model."""
    run_cocotb(
        name="tau/unit_tau_framer_macro",
        toplevel="gpf_tau_framer",
        test_module="test_tau_framer",
        filelist=None,
        sources=sources(macro=True),
        defines={"GPF_MACRO_RAM": 1},
        build_args=["-j", "2"],
        plusargs=TIME_ZERO_PLUSARGS,
    )
