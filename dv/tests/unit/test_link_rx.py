import random

import cocotb

from test_cadence import (
    BX_PER_ORBIT,
    CADENCE,
    CAPACITY,
    CLOSE,
    COUNTER_BITS,
    FLAG_BITS,
    MUON_LINK,
    NUM_LINKS,
    RX_DELAY,
    WINDOW,
    WINDOW_END,
    Stimulus,
    bx_advance,
    build_front,
    grid_events,
    run_front,
    run_reference,
)


# RECEIVER REFERENCE
class LinkRef:
    """The receiver rules of the interface specification for one link, one port cycle at a time."""

    def __init__(self, link):
        self.link = link
        self.capacity = CAPACITY[link]
        self.has_vertex = link == MUON_LINK
        self.open = None  # [event, count, beats so far]
        self.has_header = set()  # event numbers
        self.flags = {}  # event number -> names
        self.flag_log = []  # (event, name, port cycle)
        self.counts = {}  # port cycle -> {name: increments}
        self.objects = {}  # port cycle -> (vertex, parity, data)
        self.accepts = set()

    def _count(self, cycle, name):
        per_cycle = self.counts.setdefault(cycle, {})
        per_cycle[name] = per_cycle.get(name, 0) + 1

    def _flag(self, cycle, event, name):
        names = self.flags.setdefault(event.number, set())
        if name not in names:
            names.add(name)
            self.flag_log.append((event, name, cycle))
            self._count(cycle, name)

    def _announced(self, count):
        return count + 1 if self.has_vertex else count

    def step(self, cycle, beat, cadence):
        if self.open and cycle == self.open[0].phase0 + CLOSE:
            self._flag(cycle, self.open[0], "truncated")
            self.open = None

        latest = cadence.latest(cycle)
        if latest and cycle == latest.phase0 + WINDOW_END and latest.number not in self.has_header:
            self._flag(cycle, latest, "missing")

        if beat is None:
            return
        data, last, user = beat
        if user:
            self._header(cycle, data, last, latest)
        elif self.open:
            self._object(cycle, data, last)
        else:
            self._count(cycle, "discarded")

    def _header(self, cycle, data, last, latest):
        if self.open:
            self._flag(cycle, self.open[0], "truncated")
            self.open = None
        age = cycle - latest.phase0 if latest else None
        if age is not None and age < WINDOW and latest.number not in self.has_header:
            self.has_header.add(latest.number)
            self.accepts.add(cycle)
            bx, count = data & 0xFFF, (data >> 16) & 0xFF
            if bx != latest.bx:
                self._flag(cycle, latest, "bx_mismatch")
            if last:
                if self._announced(count) > 0:
                    self._flag(cycle, latest, "truncated")
            else:
                self.open = [latest, count, 0]
            return
        if age is not None and age < CADENCE:
            self._flag(cycle, latest, "framing")
        self._count(cycle, "discarded")

    def _object(self, cycle, data, last):
        event, count, n = self.open
        if self.has_vertex:
            kept = n == 0 or (n <= count and n <= self.capacity)
        else:
            kept = n < count and n < self.capacity
        if kept:
            self.objects[cycle] = (int(self.has_vertex and n == 0), event.parity, data)
        else:
            self._flag(cycle, event, "overlong")
            self._count(cycle, "overflow")
        self.open[2] = n + 1
        if last:
            if n + 1 < self._announced(count):
                self._flag(cycle, event, "truncated")
            self.open = None


def flag_value(names):
    return sum(1 << FLAG_BITS.index(name) for name in names)


class LinkChecker:
    """Compares the receiver outputs of every link with the reference each DUT cycle."""

    def __init__(self, stim, cycles):
        self.refs = [LinkRef(link) for link in range(NUM_LINKS)]
        self.cadence = run_reference(stim, cycles, self.refs)
        self.truncated = [[0, 0] for _ in range(NUM_LINKS)]  # reference and DUT totals
        self.seen = {name: 0 for name in COUNTER_BITS}
        self.flags_seen = set()

    def expected_flags(self, ref, cycle, parity):
        owner = None
        for event in self.cadence.events:
            if event.parity == parity and event.phase0 + RX_DELAY <= cycle:
                owner = event
        if owner is None:
            return 0
        names = {n for e, n, c in ref.flag_log if e is owner and c + RX_DELAY <= cycle}
        return flag_value(names)

    def __call__(self, cycle, dut):
        valid = int(dut.obj_valid_o.value)
        vertex = int(dut.obj_vertex_o.value)
        parity = int(dut.obj_parity_o.value)
        data = int(dut.obj_data_o.value)
        accept = int(dut.hdr_accept_o.value)
        flags = int(dut.flags_o.value)
        counts = int(dut.cnt_o.value)
        port = cycle - RX_DELAY
        for link, ref in enumerate(self.refs):
            where = f"cycle {cycle} link {link}"
            obj = ref.objects.get(port)
            assert (valid >> link) & 1 == int(obj is not None), f"{where}: obj_valid"
            if obj:
                assert (vertex >> link) & 1 == obj[0], f"{where}: obj_vertex"
                assert (parity >> link) & 1 == obj[1], f"{where}: obj_parity"
                got = (data >> (64 * link)) & ((1 << 64) - 1)
                assert got == obj[2], f"{where}: obj_data {got:#x}, expected {obj[2]:#x}"
            assert (accept >> link) & 1 == int(port in ref.accepts), f"{where}: hdr_accept"

            for p in range(2):
                got = (flags >> (5 * (2 * link + p))) & 0x1F
                want = self.expected_flags(ref, cycle, p)
                assert got == want, f"{where}: flags[{p}] {got:05b}, expected {want:05b}"
                self.flags_seen |= {FLAG_BITS[b] for b in range(5) if got >> b & 1}

            increments = ref.counts.get(port, {})
            for bit, name in enumerate(COUNTER_BITS):
                got = (counts >> (7 * link + bit)) & 1
                want = increments.get(name, 0)
                self.seen[name] += got
                if name != "truncated":
                    assert got == want, f"{where}: cnt.{name} {got}, expected {want}"
                    continue
                # Two truncations in one cycle can only pulse once, so the second may come a
                # cycle late. Totals must agree at every other cycle.
                totals = self.truncated[link]
                totals[0] += want
                totals[1] += got
                lag = totals[0] - totals[1]
                assert lag == 0 or (lag == 1 and want == 2), f"{where}: cnt.truncated behind by {lag}"


class BeatChecker:
    """The capture beat of every link against the port as driven two cycles before."""

    BEAT_W = 67  # tdata, then taken, tuser and tlast
    DELAY = 2

    def __init__(self):
        self.ports = {}  # cycle -> [(taken, user, last, data)] per link
        self.taken = 0

    def __call__(self, cycle, dut):
        data = int(dut.tdata_i.value)
        valid = int(dut.tvalid_i.value)
        ready = int(dut.tready_o.value)
        last = int(dut.tlast_i.value)
        user = int(dut.tuser_i.value)
        self.ports[cycle] = [
            ((valid & ready) >> link & 1, user >> link & 1, last >> link & 1, (data >> (64 * link)) & ((1 << 64) - 1))
            for link in range(NUM_LINKS)
        ]
        beats = int(dut.beat_o.value)
        port = self.ports.get(cycle - self.DELAY)
        for link in range(NUM_LINKS):
            beat = (beats >> (self.BEAT_W * link)) & ((1 << self.BEAT_W) - 1)
            flags = beat >> 64
            if port is None or cycle - self.DELAY < 1:
                # The input stages still show their reset value
                assert flags == 0, f"cycle {cycle} link {link}: beat flags {flags:03b} out of reset"
                continue
            taken, user_bit, last_bit, word = port[link]
            want = (last_bit << 2) | (user_bit << 1) | taken
            assert flags == want, f"cycle {cycle} link {link}: beat flags {flags:03b}, expected {want:03b}"
            assert beat & ((1 << 64) - 1) == word, f"cycle {cycle} link {link}: beat data {beat:#x}"
            self.taken += taken


async def run_links(dut, stim, cycles, need=()):
    checker = LinkChecker(stim, cycles)
    beats = BeatChecker()
    await run_front(dut, stim, cycles, checks=[checker, beats])
    assert beats.taken > 0, "no beat reached the capture tap"
    for name in need:
        assert checker.seen.get(name) or name in checker.flags_seen, f"scenario never raised {name}"
    return checker


# SCENARIOS
@cocotb.test()
async def clean_events(dut):
    rng = random.Random(21)
    stim = Stimulus()
    bx = 300
    for k in range(8):
        for link in range(NUM_LINKS):
            count = rng.randint(0, CAPACITY[link])
            stim.event(link, 30 + k * CADENCE + link, bx, count, rng=rng)
        bx = bx_advance(bx)
    before_lock = sum(1 for beats in stim.beats for cycle in beats if cycle < 30 + CADENCE)
    checker = await run_links(dut, stim, 520)
    assert checker.seen["discarded"] == before_lock, "only the candidate event is discarded"
    stimulated = [e.number for e in checker.cadence.events if e.phase0 < 30 + 8 * CADENCE]
    assert len(stimulated) == 7
    assert not any(ref.flags.get(number) for ref in checker.refs for number in stimulated)


@cocotb.test()
async def truncation(dut):
    stim = Stimulus()
    bx = grid_events(stim, 30, 2, 10)
    # early tlast on the tracks, a header before tlast on the hadronic link
    stim.event(0, 126, bx, 10, beats=6)
    stim.event(1, 127, bx, 10, beats=4)
    stim.event(2, 128, bx, 0)
    stim.event(3, 129, bx, 2)
    bx = bx_advance(bx)
    stim.event(0, 174, bx, 3)
    stim.event(1, 175, bx, 2)
    # open at close: announced beats still missing at phase 60
    stim.header(2, 176, bx, 50)
    for cycle in range(177, 216):
        stim.beat(2, cycle, cycle * 0x1234567)
    stim.event(3, 177, bx, 1)
    grid_events(stim, 222, 2, bx_advance(bx), links=[0, 1, 3])
    stim.header(2, 240, 0, 0)  # opens nothing: after the window
    await run_links(dut, stim, 400, need=["truncated", "framing", "discarded", "missing"])


@cocotb.test()
async def header_with_tlast_cuts_two(dut):
    stim = Stimulus()
    bx = grid_events(stim, 30, 2, 10)
    stim.header(0, 126, bx, 5)
    stim.beat(0, 127, 1)
    stim.header(0, 174, bx_advance(bx), 4, last=True)  # cuts the open event and is short itself
    grid_events(stim, 126, 3, bx, links=[1, 2, 3])
    await run_links(dut, stim, 330, need=["truncated"])


@cocotb.test()
async def overlong(dut):
    stim = Stimulus()
    bx = grid_events(stim, 30, 2, 10)
    stim.event(0, 126, bx, 2, beats=5)  # beyond the count
    stim.event(1, 126, bx, 30, beats=28)  # beyond the capacity of 24
    stim.event(2, 127, bx, 20, beats=18)  # beyond capacity and short
    stim.event(3, 128, bx, 6, beats=7)  # vertex and six muons, four kept
    grid_events(stim, 174, 2, bx_advance(bx))
    await run_links(dut, stim, 330, need=["overlong", "overflow", "truncated"])


@cocotb.test()
async def missing_and_late(dut):
    stim = Stimulus()
    bx = grid_events(stim, 30, 2, 10)
    stim.event(0, 126, bx, 1)
    stim.event(1, 126 + 8, bx, 1)  # after the window
    stim.event(2, 126 + 20, bx, 1)
    stim.event(3, 126 + 7, bx, 0)  # last window cycle
    bx = bx_advance(bx)
    grid_events(stim, 174, 1, bx, links=[0, 2, 3])
    stim.event(1, 174 + 47, bx, 0)  # last late cycle, then nothing started
    await run_links(dut, stim, 330, need=["missing", "framing", "discarded"])


@cocotb.test()
async def second_header(dut):
    stim = Stimulus()
    bx = grid_events(stim, 30, 2, 10)
    stim.event(0, 126, bx, 2)
    stim.event(0, 130, bx, 3)  # second header in the window, with its beats discarded
    stim.header(1, 126, bx, 5)
    stim.beat(1, 127, 5)
    stim.beat(1, 128, 6)
    stim.header(1, 129, bx, 1)  # second header before tlast of the first
    stim.beat(1, 130, 7, last=True)
    stim.event(2, 127, bx + 1, 2)  # wrong crossing number
    stim.event(3, 127, bx, 1)
    grid_events(stim, 174, 2, bx_advance(bx))
    await run_links(dut, stim, 330, need=["framing", "bx_mismatch", "truncated", "discarded"])


@cocotb.test()
async def muon_vertex(dut):
    rng = random.Random(8)
    stim = Stimulus()
    bx = grid_events(stim, 30, 2, 3500)
    for k, count in enumerate([0, 1, 4, 5, 3]):
        phase0 = 126 + k * CADENCE
        grid_events(stim, phase0, 1, bx, links=[0, 1, 2])
        stim.event(3, phase0 + 2, bx, count, rng=rng)
        bx = bx_advance(bx)
    stim.header(3, 126 + 5 * CADENCE, bx, 2, last=True)  # no vertex word
    grid_events(stim, 126 + 5 * CADENCE, 1, bx, links=[0, 1, 2])
    await run_links(dut, stim, 500, need=["overlong", "truncated"])


@cocotb.test()
async def discarded_beats(dut):
    stim = Stimulus()
    for cycle in range(5, 25):
        stim.beat(0, cycle, cycle)  # before any event
    bx = grid_events(stim, 30, 2, 10)
    stim.event(1, 126 + 1, bx, 2)
    for cycle in range(140, 150):
        stim.beat(1, cycle, cycle)  # after tlast
    grid_events(stim, 126, 2, bx, links=[0, 2, 3])
    await run_links(dut, stim, 330, need=["discarded"])


@cocotb.test()
async def flags_per_parity(dut):
    stim = Stimulus()
    bx = grid_events(stim, 30, 2, 10)
    for k in range(6):
        phase0 = 126 + k * CADENCE
        for link in range(NUM_LINKS):
            if (k + link) % 3 == 0:
                continue  # missing in a pattern that alternates parities
            stim.event(link, phase0 + link, bx if k % 2 else bx ^ 1, 2, beats=2 + (k % 3) - 1)
        bx = bx_advance(bx)
    await run_links(dut, stim, 500, need=["missing", "bx_mismatch", "truncated", "overlong"])


@cocotb.test()
async def strobes_after_loss(dut):
    stim = Stimulus()
    bx = grid_events(stim, 30, 2, 10)
    stim.header(0, 126, bx, 60)
    for n in range(58):
        stim.beat(0, 127 + n, n)  # still open at close, after the lock is lost
    grid_events(stim, 126, 1, bx, links=[1, 2, 3])
    await run_links(dut, stim, 460, need=["truncated", "missing"])


@cocotb.test()
@cocotb.parametrize(seed=[1, 2, 3, 4, 5, 6])
async def random_traffic(dut, seed):
    rng = random.Random(100 + seed)
    stim = Stimulus()
    cycles = 2500
    bx = rng.randrange(BX_PER_ORBIT)
    phase0 = 20 + rng.randrange(30)
    cursor = [2] * NUM_LINKS
    while phase0 < cycles - 80:
        for link in range(NUM_LINKS):
            if rng.random() < 0.08:
                continue
            start = max(cursor[link], phase0 + (0 if link == 0 else rng.randint(0, 7)))
            count = rng.randint(0, CAPACITY[link] + 3)
            announced = count + (link == MUON_LINK)
            beats = announced
            if rng.random() < 0.2:
                beats = max(0, announced + rng.randint(-4, 4))
            wrong = rng.random() < 0.05
            gap = 0.15 if rng.random() < 0.3 else 0.0
            cursor[link] = stim.event(link, start, bx + wrong, count, beats=beats, rng=rng, gap=gap)
            if rng.random() < 0.08:
                extra = cursor[link] + rng.randint(0, 12)
                cursor[link] = stim.event(link, extra, rng.randrange(BX_PER_ORBIT), rng.randint(0, 3), rng=rng)
            if rng.random() < 0.05:
                for _ in range(rng.randint(1, 5)):
                    stim.beat(link, cursor[link], rng.getrandbits(64), last=rng.random() < 0.3)
                    cursor[link] += 1
        bx = bx_advance(bx)
        phase0 += CADENCE
        if rng.random() < 0.03:
            phase0 += CADENCE * 4 + rng.randint(0, 30)  # silence long enough to lose the lock
    checker = await run_links(dut, stim, cycles)
    dut._log.info("increments seen: %s, flags seen: %s", checker.seen, sorted(checker.flags_seen))


def test_link_rx():
    build_front("test_link_rx")
