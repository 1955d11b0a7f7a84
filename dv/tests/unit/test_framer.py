import itertools
import os
import random
import zlib

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Timer
from cocotbext.axi import AxiStreamBus, AxiStreamSink

from common.fields import DESC
from common.runner import run_cocotb, start_clock, watchdog

# Schedule of doc/microarchitecture.rst, in event cycles
CADENCE = 48
FLAG_CYCLE = 50
DESC_CYCLE = 219
SORTER_DRAIN_CYCLE = 222
DECISION_CYCLE = 251
HEADER_LANE_CYCLE = 254
TAP_CYCLE = 253
WORD_READ_LATENCY = 2

FRAME_WORDS = 48
SLOTS = 46
BUFFER_WORDS = 96
NUM_INDEX = 72
FLAG_DEPTH = 4

# Header and trailer tags of the main frame and of the PUPPI frame
TAGS = {"main": (0xA5, 0x5A), "puppi": (0xC3, 0x3C)}
STREAM = os.environ.get("GPF_FRAMER_STREAM", "main")
HEADER_TAG, TRAILER_TAG = TAGS[STREAM]
TAP_ENABLE = os.environ.get("GPF_FRAMER_TAP", "0") == "1"

# See test_sorter.py: random initial values give a clock edge at time zero.
TIME_ZERO_PLUSARGS = ["+verilator+rand+reset+1"]


class LaneBus(AxiStreamBus):
    _signals = {"tdata": "tdata_o"}
    _optional_signals = {"tvalid": "tvalid_o", "tready": "tready_i", "tlast": "tlast_o"}


class EventData:
    """Descriptor and sorter drain of one event, with the frame the interface asks for."""

    def __init__(self, rng, kept=None):
        self.kept = rng.randrange(SLOTS + 1) if kept is None else kept
        self.truncated = rng.randrange(72 - SLOTS + 1) if self.kept == SLOTS else 0
        self.suppressed = rng.randrange(72 - self.kept - self.truncated + 1)
        self.built = self.kept + self.truncated + self.suppressed
        # The descriptor's own count belongs to the other stream and must not reach this frame
        self.desc_suppressed = rng.randrange(128)
        self.bx = rng.randrange(3564)
        self.flags = [rng.randrange(32) if rng.random() < 0.3 else 0 for _ in range(4)]
        self.vtx_missing = rng.randrange(2)
        self.commit = int(rng.random() < 0.2)
        self.capture = 0  # set by the capture test only
        self.set = 0
        self.indices = rng.sample(range(NUM_INDEX), self.kept)
        self.words = []
        for _ in range(self.kept):
            pt = rng.randrange(1, 1 << 14)
            self.words.append(pt | (rng.randrange(1 << 50) << 14))
        # Idle drain slots carry indices of no candidate of the event, which must not be read
        unused = sorted(set(range(1 << 7)) - set(self.indices))
        self.junk = [rng.choice(unused) for _ in range(SLOTS - self.kept)]
        # Halo flags, minus in bit 0 and plus in bit 1, and their report cycle, set by the bench
        self.halo = 0
        self.flag_cycle = FLAG_CYCLE
        # Class counts of the histograms, which must not reach the frame either
        self.objects = rng.getrandbits(32)

    def desc_value(self):
        flags = sum(f << (5 * n) for n, f in enumerate(self.flags))
        return DESC.pack(
            dict(
                bx=self.bx,
                flags=flags,
                vtx_missing=self.vtx_missing,
                commit=self.commit,
                capture=self.capture,
                set=self.set,
                built=self.built,
                suppressed=self.desc_suppressed,
                objects=self.objects,
            )
        )

    def tap(self, slot):
        """Slot word on the tap, with the event fields on slot 0."""
        valid = int(slot < self.kept)
        word = self.words[slot] if valid else 0
        tap = (1 << 67) | (int(slot == 0) << 66) | (int(slot == SLOTS - 1) << 65) | (valid << 64) | word
        if slot != 0:
            return tap, None
        flags = sum(f << (5 * n) for n, f in enumerate(self.flags))
        evt = (
            (self.bx << 33)
            | (flags << 13)
            | (self.vtx_missing << 12)
            | (self.halo << 10)
            | (self.commit << 9)
            | (self.capture << 8)
            | (self.written << 7)
            | self.kept
        )
        return tap, evt

    def frame(self, dropped):
        flags = sum(f << (5 * n) for n, f in enumerate(self.flags))
        header = (
            self.bx
            | (self.built << 16)
            | (self.kept << 24)
            | (flags << 32)
            | (self.vtx_missing << 52)
            | (dropped << 53)
            | (self.halo << 54)
            | (HEADER_TAG << 56)
        )
        words = [header] + self.words + [0] * (SLOTS - self.kept)
        low = self.suppressed | (self.truncated << 8) | (TRAILER_TAG << 24)
        data = b"".join(w.to_bytes(8, "little") for w in words) + low.to_bytes(4, "little")
        assert len(data) == 380
        crc = zlib.crc32(data)
        return words + [low | (crc << 32)]


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.sink = AxiStreamSink(LaneBus.from_prefix(dut, "out"), dut.clk_i, dut.rst_ni, reset_active_level=False)
        self.junk = random.Random(3)  # suppressed_i and halo_flags_i outside their cycles
        self.flag_rng = random.Random(7)

    async def reset(self):
        dut = self.dut
        assert len(dut.desc_i) == DESC.width, "evt_desc_t layout differs from the package"
        dut.rst_ni.value = 0
        dut.drain_first_i.value = 0
        dut.drain_active_i.value = 0
        dut.drain_valid_i.value = 0
        dut.drain_index_i.value = 0
        dut.word_i.value = 0
        dut.drain_kept_i.value = 0
        dut.drain_truncated_i.value = 0
        dut.desc_valid_i.value = 0
        dut.desc_i.value = 0
        dut.suppressed_i.value = 0
        dut.halo_flags_i.value = 0
        dut.halo_flags_valid_i.value = 0
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        assert int(dut.out_tvalid_o.value) == 0, "tvalid high in reset"
        dut.rst_ni.value = 1
        self.sink.clear()

    async def run(self, events, pause=None, pause_start=None, check_latency=False, flag_cycles=None):
        """Drive events 48 cycles apart and check frames, decisions and counters against the model.

        Every event reports random halo flags in event cycle FLAG_CYCLE, or at
        a cycle drawn from flag_cycles. Returns the buffer level W seen by the
        model at each decision.
        """
        dut = self.dut
        await self.reset()
        self.sink.set_pause_generator(itertools.repeat(False))

        # Event cycle 0 of event k, in testbench cycles after reset
        base = [10 - DESC_CYCLE + CADENCE * k for k in range(len(events))]
        for k, event in enumerate(events):
            event.set = k % 3
            event.halo = self.flag_rng.randrange(4)
            if flag_cycles is not None:
                event.flag_cycle = self.flag_rng.choice(flag_cycles)
            # Reports that fall before the run come in its first cycles, in event order
            event.report = max(base[k] + event.flag_cycle, k)
        queue_peak = 0

        # Word store model: (set, index) to word, one event per set
        store = {}
        replies = {}
        end = base[-1] + HEADER_LANE_CYCLE + FRAME_WORDS + 10 + (300 if pause else 0)

        written = 0
        transfers = 0
        dropped_pending = 0
        expected_frames = []
        expected_done = []
        levels = []
        done_seen = []
        header_cycles = []
        beat = 0
        held = None
        taps_seen = 0
        spy_expected = {}  # cycle -> spy_o
        self.spy_words = []  # (event, written) of every captured word seen

        for cycle in range(end):
            await FallingEdge(dut.clk_i)
            if pause is not None and cycle == pause_start:
                self.sink.set_pause_generator(pause)

            # LANE
            valid = int(dut.out_tvalid_o.value)
            ready = int(dut.out_tready_i.value)
            if held is not None:
                assert valid == 1, f"cycle {cycle}: tvalid dropped before the transfer"
                assert (int(dut.out_tdata_o.value), int(dut.out_tlast_o.value)) == held, (
                    f"cycle {cycle}: tdata or tlast changed under backpressure"
                )
            held = None
            if valid:
                last = int(dut.out_tlast_o.value)
                assert last == (beat == FRAME_WORDS - 1), f"cycle {cycle}: tlast on beat {beat}"
                if ready:
                    if beat == 0:
                        header_cycles.append(cycle)
                    beat = (beat + 1) % FRAME_WORDS
                else:
                    held = (int(dut.out_tdata_o.value), last)

            # DECISION MODEL
            for k, event in enumerate(events):
                if cycle == base[k] + DECISION_CYCLE:
                    level = FRAME_WORDS * written - transfers
                    levels.append(level)
                    event.written = int(level <= FRAME_WORDS)
                    # A captured frame goes to the capture one cycle after each word forms, written or dropped
                    if event.capture:
                        for index, word in enumerate(event.frame(dropped_pending)):
                            spy = (1 << 71) | (event.written << 70) | (index << 64) | word
                            spy_expected[cycle + 1 + index] = (spy, event)
                    if level <= FRAME_WORDS:
                        expected_frames.append(event.frame(dropped_pending))
                        expected_done.append((1, 0, event))
                        written += 1
                        dropped_pending = 0
                    else:
                        expected_done.append((0, 1, event))
                        dropped_pending = 1
            if valid and ready:
                transfers += 1

            # CAPTURE TAP
            spy = int(dut.spy_o.value)
            expected_spy, spy_event = spy_expected.pop(cycle, (0, None))
            assert spy == expected_spy, f"cycle {cycle}: spy_o {spy:#x}, expected {expected_spy:#x}"
            if spy_event is not None:
                self.spy_words.append((spy_event, spy_event.written))

            # SLOT TAP
            tap = int(dut.tap_o.value)
            tap_evt = int(dut.tap_evt_o.value)
            expected_tap, expected_evt = 0, None
            if TAP_ENABLE:
                for k, event in enumerate(events):
                    slot = cycle - base[k] - TAP_CYCLE
                    if 0 <= slot < SLOTS:
                        expected_tap, expected_evt = event.tap(slot)
            assert tap == expected_tap, f"cycle {cycle}: tap {tap:#x}, expected {expected_tap:#x}"
            if expected_evt is not None:
                assert tap_evt == expected_evt, f"cycle {cycle}: tap event {tap_evt:#x}, expected {expected_evt:#x}"
                taps_seen += 1
            elif not TAP_ENABLE:
                assert tap_evt == 0, f"cycle {cycle}: tap event {tap_evt:#x} with the tap off"

            # WORD STORE
            dut.word_i.value = replies.pop(cycle, 0)
            if int(dut.word_read_o.value):
                key = (int(dut.word_set_o.value), int(dut.word_index_o.value))
                assert key in store, f"cycle {cycle}: read of set {key[0]} index {key[1]}, no such candidate"
                replies[cycle + WORD_READ_LATENCY] = store[key]

            # FRAME DONE AND COUNTERS
            if int(dut.frame_done_o.value):
                cnt = int(dut.cnt_o.value)
                done_seen.append(
                    (
                        cycle,
                        int(dut.frame_commit_o.value),
                        (cnt >> 29) & 1,
                        (cnt >> 28) & 1,
                        (cnt >> 21) & 0x7F,
                        (cnt >> 14) & 0x7F,
                        (cnt >> 7) & 0x7F,
                        cnt & 0x7F,
                        cnt >> 30,
                    )
                )
            else:
                assert int(dut.cnt_o.value) == 0, f"cycle {cycle}: counter increment without frame_done"

            # INPUT DRIVE
            desc_valid = 0
            drain = None
            dut.suppressed_i.value = self.junk.getrandbits(7)
            dut.halo_flags_i.value = self.junk.getrandbits(2)
            flag_valid = 0
            for k, event in enumerate(events):
                if cycle == event.report:
                    flag_valid = 1
                    dut.halo_flags_i.value = event.halo
                if cycle == base[k] + DESC_CYCLE:
                    desc_valid = 1
                    dut.desc_i.value = event.desc_value()
                    dut.suppressed_i.value = event.suppressed
                    for key in [key for key in store if key[0] == event.set]:
                        del store[key]
                    for index, word in zip(event.indices, event.words):
                        store[(event.set, index)] = word
                slot = cycle - base[k] - SORTER_DRAIN_CYCLE
                if 0 <= slot < SLOTS:
                    drain = (event, slot)
            dut.desc_valid_i.value = desc_valid
            dut.halo_flags_valid_i.value = flag_valid
            reported = sum(1 for event in events if event.report <= cycle)
            framed = sum(1 for k in range(len(events)) if base[k] + DESC_CYCLE < cycle)
            queue_peak = max(queue_peak, reported - framed)
            if drain is None:
                dut.drain_first_i.value = 0
                dut.drain_active_i.value = 0
                dut.drain_valid_i.value = 0
            else:
                event, slot = drain
                dut.drain_first_i.value = int(slot == 0)
                dut.drain_active_i.value = 1
                dut.drain_valid_i.value = int(slot < event.kept)
                dut.drain_index_i.value = event.indices[slot] if slot < event.kept else event.junk[slot - event.kept]
                dut.drain_kept_i.value = event.kept
                dut.drain_truncated_i.value = event.truncated

        # FRAMES
        assert beat == 0, f"lane stopped inside a frame at beat {beat}"
        received = []
        while not self.sink.empty():
            frame = self.sink.recv_nowait()
            data = bytes(frame.tdata)
            assert len(data) == FRAME_WORDS * 8, f"frame of {len(data) // 8} words"
            received.append([int.from_bytes(data[8 * j : 8 * j + 8], "little") for j in range(FRAME_WORDS)])
        assert len(received) == len(expected_frames), (
            f"{len(received)} frames on the lane, expected {len(expected_frames)} (levels {levels})"
        )
        for number, (got, want) in enumerate(zip(received, expected_frames)):
            for j in range(FRAME_WORDS):
                assert got[j] == want[j], f"frame {number} word {j}: {got[j]:#018x}, expected {want[j]:#018x}"

        # Done pulses come in event order, one cycle after each decision
        assert len(done_seen) == len(expected_done), f"{len(done_seen)} frame_done pulses, expected {len(expected_done)}"
        for k, (seen, (was_written, was_dropped, event)) in enumerate(zip(done_seen, expected_done)):
            cycle = seen[0]
            assert cycle == base[k] + DECISION_CYCLE + 1, f"event {k}: done at {cycle}"
            assert seen[1:] == (
                event.commit,
                was_written,
                was_dropped,
                event.built,
                event.suppressed,
                event.truncated,
                event.kept,
                0,
            ), f"event {k}: done fields {seen[1:]}"

        if TAP_ENABLE:
            assert taps_seen == len(events), f"{taps_seen} events on the tap, expected {len(events)}"
        captured = sum(event.capture for event in events)
        assert len(self.spy_words) == FRAME_WORDS * captured, f"{len(self.spy_words)} captured words"
        assert not spy_expected, f"captured words left at cycles {sorted(spy_expected)}"

        assert queue_peak <= FLAG_DEPTH, f"the bench queued {queue_peak} flag reports"
        self.queue_peak = queue_peak

        if check_latency:
            assert len(header_cycles) == len(events)
            for k, cycle in enumerate(header_cycles):
                assert cycle == base[k] + HEADER_LANE_CYCLE, (
                    f"event {k}: header on the lane at event cycle {cycle - base[k]}"
                )
        return levels


async def start(dut, cycles):
    dut.rst_ni.value = 0
    await Timer(1, "ns")
    start_clock(dut.clk_i)
    cocotb.start_soon(watchdog(dut.clk_i, cycles, "framer"))
    return Bench(dut)


@cocotb.test()
async def latency_and_content(dut):
    """Lane always ready: every frame written, header at event cycle 254, words back to back."""
    bench = await start(dut, 3000)
    rng = random.Random(5)
    events = [EventData(rng, kept) for kept in (0, 1, SLOTS, 45, 20)]
    events += [EventData(rng) for _ in range(20)]
    levels = await bench.run(events, check_latency=True)
    assert max(levels) <= 3, f"levels {levels}"


@cocotb.test()
async def stall_sweep(dut):
    """A single stall of every length from 0 to 100 cycles, starting at the first header."""
    bench = await start(dut, 101 * 900)
    rng = random.Random(17)
    seen = set()
    for length in range(101):
        events = [EventData(rng) for _ in range(5)]
        pause = itertools.chain(itertools.repeat(True, length), itertools.repeat(False))
        first_header = 10 - DESC_CYCLE + HEADER_LANE_CYCLE
        levels = await bench.run(events, pause=pause, pause_start=first_header)
        seen.update(levels)
    # Exactly at the limit the frame is written, one word past it dropped
    assert FRAME_WORDS in seen and FRAME_WORDS + 1 in seen, f"levels seen {sorted(seen)}"


@cocotb.test()
async def random_backpressure(dut):
    bench = await start(dut, 40 * 48 + 3000)
    rng = random.Random(29)
    events = [EventData(rng) for _ in range(40)]

    def pause_pattern():
        while True:
            burst = rng.choice([0, 0, 1, 2, 5, 20, 60])
            yield from itertools.repeat(True, burst)
            yield from itertools.repeat(False, rng.choice([1, 3, 10, 50]))

    levels = await bench.run(events, pause=pause_pattern(), pause_start=0)
    assert any(level > FRAME_WORDS for level in levels), f"no drop in {levels}"
    assert any(0 < level <= FRAME_WORDS for level in levels[1:]), f"no written frame in {levels}"


@cocotb.test()
async def capture_tap(dut):
    """Captured frames, written and dropped, next to uncaptured ones and back to back."""
    bench = await start(dut, 40 * 48 + 3000)
    rng = random.Random(53)
    events = [EventData(rng) for _ in range(40)]
    for number, event in enumerate(events):
        event.capture = int(number in (1, 2, 3, 7) or (number > 8 and rng.random() < 0.4))

    def pause_pattern():
        while True:
            burst = rng.choice([0, 0, 1, 5, 20, 60])
            yield from itertools.repeat(True, burst)
            yield from itertools.repeat(False, rng.choice([1, 3, 10, 50]))

    await bench.run(events, pause=pause_pattern(), pause_start=0)
    outcomes = {written for _, written in bench.spy_words}
    assert outcomes == {0, 1}, f"captured frames only {'written' if 1 in outcomes else 'dropped'}"


@cocotb.test()
async def halo_flags(dut):
    """Flags reported anywhere from event cycle 28 to 75, so the queue fills to four entries, with drops."""
    bench = await start(dut, 40 * 48 + 3000)
    rng = random.Random(41)
    events = [EventData(rng) for _ in range(40)]

    def pause_pattern():
        while True:
            yield from itertools.repeat(True, rng.choice([0, 0, 10, 60]))
            yield from itertools.repeat(False, rng.choice([1, 10, 50]))

    levels = await bench.run(events, pause=pause_pattern(), pause_start=0, flag_cycles=range(28, 76))
    assert bench.queue_peak == FLAG_DEPTH, f"queue peak {bench.queue_peak}"
    assert any(level > FRAME_WORDS for level in levels), f"no drop in {levels}"
    assert {event.halo for event in events} == {0, 1, 2, 3}


def test_framer():
    run_cocotb(
        name="back/unit_framer",
        toplevel="gpf_framer",
        test_module="test_framer",
        filelist=None,
        sources=[
            "rtl/gpf_pkg.sv",
            "rtl/gpf_crc_pkg.sv",
            "rtl/gpf_ram_1r1w.sv",
            "rtl/gpf_frame_buffer.sv",
            "rtl/gpf_framer.sv",
        ],
        build_args=["-j", "2"],
        plusargs=TIME_ZERO_PLUSARGS,
        extra_env={"GPF_FRAMER_STREAM": "main"},
    )


def test_framer_puppi_tags():
    """The same tests on a framer built as the PUPPI one, with its tags and the slot tap."""
    header, trailer = TAGS["puppi"]
    run_cocotb(
        name="back/unit_framer_puppi",
        toplevel="gpf_framer",
        test_module="test_framer",
        filelist=None,
        sources=[
            "rtl/gpf_pkg.sv",
            "rtl/gpf_crc_pkg.sv",
            "rtl/gpf_ram_1r1w.sv",
            "rtl/gpf_frame_buffer.sv",
            "rtl/gpf_framer.sv",
        ],
        parameters={"HeaderTag": header, "TrailerTag": trailer, "TapEnable": 1},
        build_args=["-j", "2"],
        plusargs=TIME_ZERO_PLUSARGS,
        extra_env={"GPF_FRAMER_STREAM": "puppi", "GPF_FRAMER_TAP": "1"},
    )


def test_framer_macro():
    """The same tests on the register-file macro models."""
    run_cocotb(
        name="back/unit_framer_macro",
        toplevel="gpf_framer",
        test_module="test_framer",
        filelist=None,
        sources=[
            "rtl/gpf_pkg.sv",
            "rtl/gpf_crc_pkg.sv",
            "dv/models/fakeregfile_64x64.sv",
            "dv/models/fakeregfile_128x64.sv",
            "rtl/gpf_ram_1r1w.sv",
            "rtl/gpf_frame_buffer.sv",
            "rtl/gpf_framer.sv",
        ],
        defines={"GPF_MACRO_RAM": 1},
        build_args=["-j", "2"],
        plusargs=TIME_ZERO_PLUSARGS,
        extra_env={"GPF_FRAMER_STREAM": "main"},
    )
