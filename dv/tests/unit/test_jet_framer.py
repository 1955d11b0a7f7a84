import random
import zlib

import cocotb
from cocotb.triggers import FallingEdge, Timer

from common.runner import run_cocotb, start_clock, watchdog

# Jet lane figures of the interface specification, in cycles from the decision
CADENCE = 48
FRAME_WORDS = 20
JET_SLOTS = 16
BODY_WORDS = 18  # jet words and the two sums words
LANE_DELAY = 3
HEADER_TAG = 0x96
TRAILER_TAG = 0x69
NUM_SLOTS = 46
MAX_JETS = 16

# See test_sorter.py: random initial values give a clock edge at time zero.
TIME_ZERO_PLUSARGS = ["+verilator+rand+reset+1"]


class JetEvent:
    """Record and words of one jet frame, with the frame the interface asks for."""

    def __init__(self, rng, jets=None):
        self.jets = rng.randrange(MAX_JETS + 1) if jets is None else jets
        self.emitted = rng.randrange(self.jets, NUM_SLOTS + 1)
        self.unclustered = rng.randrange(self.emitted - self.jets + 1)
        self.lost_seeds = rng.choice([0, 0, rng.randrange(self.unclustered + 1)])
        self.bx = rng.randrange(3564)
        self.flags = [rng.randrange(32) if rng.random() < 0.3 else 0 for _ in range(4)]
        self.vtx_missing = rng.randrange(2)
        self.halo = rng.randrange(4)  # minus in bit 0, plus in bit 1
        # Fields of the record that the frame does not carry
        self.commit = rng.randrange(2)
        self.pup_written = rng.randrange(2)
        self.capture = 0  # set by the capture test only
        # A jet word is never zero, and idle jet words are zero
        jet_words = [rng.randrange(1, 1 << 47) for _ in range(self.jets)]
        sums = [rng.getrandbits(56), rng.getrandbits(64)]
        self.body = jet_words + [0] * (JET_SLOTS - self.jets) + sums
        assert len(self.body) == BODY_WORDS

    def record(self):
        """jet_evt_t: tap_evt_t, jets, unclustered, lost_seeds."""
        flags = sum(f << (5 * n) for n, f in enumerate(self.flags))
        tap = (
            (self.bx << 33)
            | (flags << 13)
            | (self.vtx_missing << 12)
            | (self.halo << 10)
            | (self.commit << 9)
            | (self.capture << 8)
            | (self.pup_written << 7)
            | self.emitted
        )
        return (tap << 19) | (self.jets << 14) | (self.unclustered << 7) | self.lost_seeds

    def frame(self, dropped):
        flags = sum(f << (5 * n) for n, f in enumerate(self.flags))
        header = (
            self.bx
            | (self.jets << 16)
            | (int(self.lost_seeds != 0) << 23)
            | (self.emitted << 24)
            | (flags << 32)
            | (self.vtx_missing << 52)
            | (dropped << 53)
            | (self.halo << 54)
            | (HEADER_TAG << 56)
        )
        words = [header] + self.body
        low = self.unclustered | (self.lost_seeds << 8) | (TRAILER_TAG << 24)
        data = b"".join(w.to_bytes(8, "little") for w in words) + low.to_bytes(4, "little")
        assert len(data) == 156
        return words + [low | (zlib.crc32(data) << 32)]

    def counts(self, written):
        """jet_cnt_t of the decision."""
        return (
            (int(written) << 20)
            | (int(not written) << 19)
            | (self.jets << 14)
            | (self.unclustered << 7)
            | self.lost_seeds
        )


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.junk = random.Random(11)  # inputs outside their cycles

    def idle_inputs(self):
        dut = self.dut
        dut.frame_start_i.value = 0
        dut.frame_evt_i.value = 0
        dut.word_i.value = 0
        dut.word_valid_i.value = 0
        dut.jet_tready_i.value = 0

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_ni.value = 0
        self.idle_inputs()
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            assert int(dut.jet_tvalid_o.value) == 0, "tvalid high in reset"
        dut.rst_ni.value = 1

    async def run(self, events, starts, ready, check_latency=False, reset_at=None):
        """Strobe event k at cycle starts[k] and check every lane word, decision and count.

        ready(cycle) gives jet_tready_i. With reset_at, reset is asserted in
        that cycle for five cycles and the model starts again, which needs the
        events after it to start after the reset. Returns the level W seen by
        the model at each decision.
        """
        dut = self.dut
        await self.reset()

        end = max(starts) + LANE_DELAY + FRAME_WORDS + 10
        written = 0
        transfers = 0
        dropped_pending = 0
        expected = []
        received = []
        levels = []
        header_cycles = {}
        counts = {}
        beat = 0
        current = []
        held = None
        record = self.junk.getrandbits(64)
        spy_expected = {}  # cycle -> spy_o
        self.spy_words = []  # written bit of every captured word seen
        cycle = 0
        reset_cycle = -1

        while cycle < end or beat != 0 or transfers < FRAME_WORDS * written:
            assert cycle < end + 2000, "lane did not drain"
            await FallingEdge(dut.clk_i)

            # RESET IN A RUN
            # Frames not yet on the lane are lost, and the model starts empty.
            if cycle == reset_at:
                assert not any(cycle <= start <= cycle + 5 for start in starts), "strobe inside the reset"
                dut.rst_ni.value = 0
                self.idle_inputs()
                await Timer(1, "ns")
                assert int(dut.jet_tvalid_o.value) == 0, "tvalid high right after reset"
                for _ in range(5):
                    await FallingEdge(dut.clk_i)
                    assert int(dut.jet_tvalid_o.value) == 0, "tvalid high in reset"
                    assert int(dut.cnt_o.value) == 0, "count in reset"
                dut.rst_ni.value = 1
                expected = expected[: len(received)]
                written, transfers, dropped_pending = 0, 0, 0
                beat, current, held = 0, [], None
                counts.clear()
                spy_expected.clear()
                reset_cycle = cycle
                cycle += 5

            # LANE
            # tready set at this falling edge decides the transfer at the next rising edge
            ready_now = ready(cycle)
            dut.jet_tready_i.value = ready_now
            valid = int(dut.jet_tvalid_o.value)
            if held is not None:
                assert valid == 1, f"cycle {cycle}: tvalid dropped before the transfer"
                assert (int(dut.jet_tdata_o.value), int(dut.jet_tlast_o.value)) == held, (
                    f"cycle {cycle}: tdata or tlast changed under backpressure"
                )
            held = None
            if valid:
                data = int(dut.jet_tdata_o.value)
                last = int(dut.jet_tlast_o.value)
                assert last == (beat == FRAME_WORDS - 1), f"cycle {cycle}: tlast on beat {beat}"
                if ready_now:
                    if beat == 0:
                        header_cycles[len(received)] = cycle
                    current.append(data)
                    beat += 1
                    if beat == FRAME_WORDS:
                        received.append(current)
                        current = []
                        beat = 0
                else:
                    held = (data, last)

            # DECISION MODEL
            # W counts words of earlier frames written less those transferred before this cycle
            index = starts.index(cycle) if cycle in starts else None
            if index is not None:
                event = events[index]
                level = FRAME_WORDS * written - transfers
                levels.append(level)
                ok = level <= FRAME_WORDS
                counts[cycle + 1] = event.counts(ok)
                # A captured frame goes to the capture one cycle after each word forms, written or dropped
                if event.capture:
                    for number, word in enumerate(event.frame(dropped_pending)):
                        spy_expected[cycle + 1 + number] = (1 << 71) | (int(ok) << 70) | (number << 64) | word
                if ok:
                    expected.append((index, event.frame(dropped_pending)))
                    event.header_cycle = cycle + LANE_DELAY
                    written += 1
                    dropped_pending = 0
                else:
                    dropped_pending = 1
            if valid and ready_now:
                transfers += 1

            # COUNTS
            cnt = int(dut.cnt_o.value)
            want = counts.pop(cycle, 0)
            assert cnt == want, f"cycle {cycle}: cnt_o {cnt:#x}, expected {want:#x}"

            # CAPTURE TAP
            spy = int(dut.spy_o.value)
            want = spy_expected.pop(cycle, 0)
            assert spy == want, f"cycle {cycle}: spy_o {spy:#x}, expected {want:#x}"
            if want:
                self.spy_words.append((want >> 70) & 1)

            # INPUT DRIVE
            dut.frame_start_i.value = int(index is not None)
            if index is not None:
                record = events[index].record()
            dut.frame_evt_i.value = record
            body = None
            for k, start in enumerate(starts):
                if start > reset_cycle and 1 <= cycle - start <= BODY_WORDS:
                    body = events[k].body[cycle - start - 1]
            dut.word_valid_i.value = int(body is not None)
            dut.word_i.value = self.junk.getrandbits(64) if body is None else body
            cycle += 1

        # FRAMES
        assert not counts, f"counts not seen: {counts}"
        assert not spy_expected, f"captured words left at cycles {sorted(spy_expected)}"
        assert len(received) == len(expected), (
            f"{len(received)} frames on the lane, expected {len(expected)} (levels {levels})"
        )
        for number, (got, (index, want)) in enumerate(zip(received, expected)):
            for j in range(FRAME_WORDS):
                assert got[j] == want[j], (
                    f"frame {number} (event {index}) word {j}: {got[j]:#018x}, expected {want[j]:#018x}"
                )
        if check_latency:
            for number, (index, _) in enumerate(expected):
                assert header_cycles[number] == events[index].header_cycle, (
                    f"event {index}: header in cycle {header_cycles[number]}, expected {events[index].header_cycle}"
                )
        self.received = len(received)
        return levels


def grid(count, rng=None, first=10):
    """Strobe cycles 48 apart, or with grid slots skipped and shifted when rng is given."""
    starts = [first]
    for _ in range(count - 1):
        step = CADENCE if rng is None else rng.choice([CADENCE, CADENCE, 2 * CADENCE, CADENCE + rng.randrange(1, 60)])
        starts.append(starts[-1] + step)
    return starts


async def start(dut, cycles):
    dut.rst_ni.value = 0
    await Timer(1, "ns")
    start_clock(dut.clk_i)
    cocotb.start_soon(watchdog(dut.clk_i, cycles, "jet framer"))
    return Bench(dut)


@cocotb.test()
async def latency_and_content(dut):
    """Lane always ready: every frame written, header three cycles after the decision."""
    bench = await start(dut, 4000)
    rng = random.Random(5)
    events = [JetEvent(rng, jets) for jets in (0, 1, MAX_JETS, 15, 8)] + [JetEvent(rng) for _ in range(25)]
    levels = await bench.run(events, grid(len(events)), lambda cycle: 1, check_latency=True)
    assert bench.received == len(events)
    assert max(levels) <= 0, f"levels {levels}"


@cocotb.test()
async def gaps(dut):
    """Strobes with skipped and shifted grid slots, lane ready."""
    bench = await start(dut, 6000)
    rng = random.Random(9)
    events = [JetEvent(rng) for _ in range(40)]
    await bench.run(events, grid(len(events), rng), lambda cycle: 1, check_latency=True)
    assert bench.received == len(events)


@cocotb.test()
async def stall_sweep(dut):
    """A single stall of every length from 0 to 120 cycles from the first header."""
    bench = await start(dut, 121 * 600)
    rng = random.Random(17)
    seen = set()
    for length in range(121):
        events = [JetEvent(rng) for _ in range(5)]
        starts = grid(len(events))
        first_header = starts[0] + LANE_DELAY
        levels = await bench.run(events, starts, lambda cycle: int(not first_header <= cycle < first_header + length))
        seen.update(levels)
    # Exactly at the limit the frame is written, one word past it dropped
    assert FRAME_WORDS in seen and FRAME_WORDS + 1 in seen, f"levels seen {sorted(seen)}"


@cocotb.test()
async def random_backpressure(dut):
    """Random backpressure with long stalls, so frames are dropped and the dropped flag is set."""
    bench = await start(dut, 60 * 100 + 4000)
    rng = random.Random(29)
    events = [JetEvent(rng) for _ in range(60)]
    starts = grid(len(events), random.Random(31))

    pattern = []
    while len(pattern) < starts[-1] + 200:
        pattern += [0] * rng.choice([0, 0, 1, 3, 10, 30, 90, 150])
        pattern += [1] * rng.choice([1, 2, 5, 20, 60])

    levels = await bench.run(events, starts, lambda cycle: pattern[cycle] if cycle < len(pattern) else 1)
    assert any(level > FRAME_WORDS for level in levels), f"no drop in {levels}"
    assert any(0 < level <= FRAME_WORDS for level in levels), f"no written frame behind a backlog in {levels}"


@cocotb.test()
async def capture_tap(dut):
    """Captured frames, written and dropped, next to uncaptured ones and back to back."""
    bench = await start(dut, 60 * 100 + 4000)
    rng = random.Random(37)
    events = [JetEvent(rng) for _ in range(60)]
    for number, event in enumerate(events):
        event.capture = int(number in (1, 2, 3, 7) or (number > 8 and rng.random() < 0.4))
    starts = grid(len(events), random.Random(39))

    pattern = []
    while len(pattern) < starts[-1] + 200:
        pattern += [0] * rng.choice([0, 0, 1, 3, 10, 30, 90, 150])
        pattern += [1] * rng.choice([1, 2, 5, 20, 60])

    await bench.run(events, starts, lambda cycle: pattern[cycle] if cycle < len(pattern) else 1)
    assert len(bench.spy_words) == FRAME_WORDS * sum(event.capture for event in events)
    assert set(bench.spy_words) == {0, 1}, "captured frames not both written and dropped"


@cocotb.test()
async def reset_in_run(dut):
    """Reset while frames wait behind a stall: tvalid low in reset, and the lane starts clean."""
    bench = await start(dut, 3000)
    rng = random.Random(43)
    events = [JetEvent(rng) for _ in range(8)]
    starts = grid(4) + [10 + 6 * CADENCE + k * CADENCE for k in range(4)]
    levels = await bench.run(
        events, starts, lambda cycle: int(cycle < 40 or cycle > 200), reset_at=4 * CADENCE - 20
    )
    # Frame 0 leaves before the stall, frames 1 and 2 wait in the buffer and
    # frame 3 is still being written at the reset
    assert bench.received == 5, f"{bench.received} frames"
    assert levels[:4] == [0, 0, 20, 40], f"levels {levels}"


def test_jet_framer():
    run_cocotb(
        name="jet/unit_jet_framer",
        toplevel="gpf_jet_framer",
        test_module="test_jet_framer",
        filelist=None,
        sources=[
            "rtl/gpf_pkg.sv",
            "rtl/gpf_crc_pkg.sv",
            "rtl/gpf_ram_1r1w.sv",
            "rtl/gpf_frame_buffer.sv",
            "rtl/gpf_jet_framer.sv",
        ],
        build_args=["-j", "2"],
        plusargs=TIME_ZERO_PLUSARGS,
    )


def test_jet_framer_macro():
    """The same tests on the 64x64 register-file macro model."""
    run_cocotb(
        name="jet/unit_jet_framer_macro",
        toplevel="gpf_jet_framer",
        test_module="test_jet_framer",
        filelist=None,
        sources=[
            "rtl/gpf_pkg.sv",
            "rtl/gpf_crc_pkg.sv",
            "dv/models/fakeregfile_64x64.sv",
            "dv/models/fakeregfile_128x64.sv",
            "rtl/gpf_ram_1r1w.sv",
            "rtl/gpf_frame_buffer.sv",
            "rtl/gpf_jet_framer.sv",
        ],
        defines={"GPF_MACRO_RAM": 1},
        build_args=["-j", "2"],
        plusargs=TIME_ZERO_PLUSARGS,
    )
