import math
import random

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from common.runner import run_cocotb, start_clock, watchdog

# Schedule in event cycles
CADENCE = 48
CLOSE_CYCLE = 302
PE_CYCLES = 3
EVENT_CYCLE = 348
DECISION_CYCLE = 359
NUM_JETS = 16
FRAME_WORDS = NUM_JETS + 2

# See test_sorter.py: random initial values give a clock edge at time zero.
TIME_ZERO_PLUSARGS = ["+verilator+rand+reset+1"]

PT_MAX = 65535
ETA_MIN, ETA_MAX = -2048, 2047
HT_ETA_MAX = 2047
MHT_MAX = 1048575
CORDIC_ANGLES = [11520, 6801, 3593, 1824, 916, 458, 229, 115, 57, 29, 14, 7]
CORDIC_GAIN = 39797
QUARTER_TURN = 23040

# Accuracy against float64, for events whose MHT is above this many LSB
ACCURACY_MIN_MHT = 40
MHT_TOLERANCE = 0.01
LSB_TOLERANCE = 2

# Fields of the words, (low bit, width, signed)
JET_WORD = {
    "pt": (0, 16, False),
    "eta": (16, 12, True),
    "phi": (28, 11, True),
    "count": (39, 6, False),
    "saturated": (45, 1, False),
    "ht": (46, 1, False),
    "reserved": (47, 17, False),
}
SUMS_WORD = {
    "ht": (0, 20, False),
    "mht": (20, 20, False),
    "mht_phi": (40, 11, True),
    "ht_jets": (51, 5, False),
    "zero": (56, 8, False),
}
MHT_WORD = {"mht_x": (0, 32, True), "mht_y": (32, 32, True)}

# Input structures, packed from bit 0 up
JET_INPUT = {
    "pt": (0, 16, False),
    "eta": (16, 12, True),
    "phi": (28, 11, True),
    "count": (39, 6, False),
    "saturated": (45, 1, False),
    "valid": (46, 1, False),
}
HT_ETA_LOW, HT_ETA_WIDTH = 0, 11
HT_THRESHOLD_LOW, HT_THRESHOLD_WIDTH = 11, 16
EVT_JETS_LOW, EVT_JETS_WIDTH = 14, 5


def pack(fields, values):
    word = 0
    for name, (low, width, _) in fields.items():
        word |= (values.get(name, 0) & ((1 << width) - 1)) << low
    return word


def unpack(fields, word):
    values = {}
    for name, (low, width, signed) in fields.items():
        value = (word >> low) & ((1 << width) - 1)
        if signed and value >> (width - 1):
            value -= 1 << width
        values[name] = value
    return values


# REFERENCE MODEL
# Integer arithmetic of the jet sums as the specification defines it.

def quarter(n):
    """Q(n) = round(16384 cos(n pi / 720)), taken here as a sine so as not to copy the generator."""
    value = 16384 * math.sin((360 - n) * math.pi / 720)
    return math.floor(value + 0.5)


QUARTER_TABLE = [quarter(n) for n in range(361)]


def cos_sin(phi):
    a = abs(phi)
    cos = QUARTER_TABLE[a] if a <= 360 else -QUARTER_TABLE[720 - a]
    sin = QUARTER_TABLE[abs(360 - a)]
    return cos, (-sin if phi < 0 else sin)


def wrap(value):
    if value >= 720:
        return value - 1440
    if value < -720:
        return value + 1440
    return value


def is_ht_jet(jet, ht_threshold, ht_eta):
    return jet["valid"] and jet["pt"] >= ht_threshold and abs(jet["eta"]) <= ht_eta


def cordic(mht_x, mht_y):
    if mht_x >= 0:
        x, y, z = mht_x, mht_y, 0
    elif mht_y >= 0:
        x, y, z = mht_y, -mht_x, QUARTER_TURN
    else:
        x, y, z = -mht_y, mht_x, -QUARTER_TURN
    for i, angle in enumerate(CORDIC_ANGLES):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + angle
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - angle
    mht = min(MHT_MAX, (x * CORDIC_GAIN + (1 << 23)) >> 24)
    return mht, wrap((z + 32) >> 6)


def fold_of(mht_x, mht_y):
    if mht_x >= 0:
        return "x+y+" if mht_y >= 0 else "x+y-"
    return "x-y+" if mht_y >= 0 else "x-y-"


def reference_words(event):
    words = []
    ht_jets = []
    for jet in event.jets:
        if not jet["valid"]:
            words.append(0)
            continue
        ht = is_ht_jet(jet, event.ht_threshold, event.ht_eta)
        if ht:
            ht_jets.append(jet)
        words.append(pack(JET_WORD, dict(jet, ht=int(ht))))
    sum_x = sum(jet["pt"] * cos_sin(jet["phi"])[0] for jet in ht_jets)
    sum_y = sum(jet["pt"] * cos_sin(jet["phi"])[1] for jet in ht_jets)
    mht_x, mht_y = (-sum_x) // 64, (-sum_y) // 64
    mht, mht_phi = cordic(mht_x, mht_y)
    ht_sum = sum(jet["pt"] for jet in ht_jets)
    words.append(pack(SUMS_WORD, {"ht": ht_sum, "mht": mht, "mht_phi": mht_phi, "ht_jets": len(ht_jets)}))
    words.append(pack(MHT_WORD, {"mht_x": mht_x, "mht_y": mht_y}))
    event.fold = fold_of(mht_x, mht_y) if ht_jets else "none"
    event.ht_jets = ht_jets
    return words


def float_misses(event, sums):
    """Compare the design's MHT and phi with float64 from the HT jets, as text for each miss."""
    if sums["mht"] <= ACCURACY_MIN_MHT:
        return []
    pt = np.array([jet["pt"] for jet in event.ht_jets], dtype=np.float64)
    angle = np.array([jet["phi"] for jet in event.ht_jets], dtype=np.float64) * np.pi / 720
    mht_x = -np.sum(pt * np.cos(angle))
    mht_y = -np.sum(pt * np.sin(angle))
    magnitude = float(np.hypot(mht_x, mht_y))
    direction = float(np.arctan2(mht_y, mht_x) * 720 / np.pi)
    misses = []
    if abs(sums["mht"] - magnitude) > max(MHT_TOLERANCE * magnitude, LSB_TOLERANCE):
        misses.append(f"event {event.number}: MHT {sums['mht']}, float {magnitude:.2f}")
    turn = (sums["mht_phi"] - direction + 720) % 1440 - 720
    if abs(turn) > LSB_TOLERANCE:
        misses.append(f"event {event.number}: MHT phi {sums['mht_phi']}, float {direction:.2f}")
    return misses


# EVENTS

def empty_jet(rng):
    """An empty PE: valid clear, the other fields arbitrary."""
    return {
        "valid": 0,
        "pt": rng.getrandbits(16),
        "eta": rng.randint(ETA_MIN, ETA_MAX),
        "phi": rng.randint(-1024, 1023),
        "count": rng.getrandbits(6),
        "saturated": rng.getrandbits(1),
    }


def make_jet(pt, eta, phi, rng):
    return {
        "valid": 1,
        "pt": pt,
        "eta": eta,
        "phi": phi,
        "count": rng.randint(1, 46),
        "saturated": int(pt == PT_MAX and rng.random() < 0.7),
    }


def random_pt(rng):
    pick = rng.random()
    if pick < 0.1:
        return PT_MAX
    if pick < 0.5:
        return rng.randint(0, 2000)
    return rng.randint(0, PT_MAX)


class Event:
    def __init__(self, rng, jets, ht_threshold, ht_eta, label):
        self.jets = jets + [empty_jet(rng) for _ in range(NUM_JETS - len(jets))]
        self.ht_threshold = ht_threshold
        self.ht_eta = ht_eta
        self.label = label
        self.record = rng.getrandbits(64)
        self.start = None
        self.number = None

    def evt_bits(self, width):
        jets = sum(jet["valid"] for jet in self.jets)
        mask = ((1 << EVT_JETS_WIDTH) - 1) << EVT_JETS_LOW
        return ((self.record & ((1 << width) - 1)) & ~mask) | (jets << EVT_JETS_LOW)

    def cfg_bits(self, width, rng):
        """The event's HT settings with random bits in the fields the unit does not use."""
        word = rng.getrandbits(width) & ~((1 << (HT_THRESHOLD_LOW + HT_THRESHOLD_WIDTH)) - 1)
        return word | (self.ht_threshold << HT_THRESHOLD_LOW) | (self.ht_eta << HT_ETA_LOW)


def random_event(rng):
    count = rng.choice([0, 16, rng.randint(0, 16), rng.randint(1, 6), rng.randint(8, 16)])
    ht_eta = rng.choice([rng.randint(0, HT_ETA_MAX), rng.randint(0, HT_ETA_MAX), 550, 550, HT_ETA_MAX, 0])
    ht_threshold = rng.choice([rng.randint(0, 3000), rng.randint(0, 3000), 120, 0, PT_MAX, rng.getrandbits(16)])
    jets = []
    for _ in range(count):
        if rng.random() < 0.8:
            eta = rng.randint(-ht_eta - 20, ht_eta + 20)
        else:
            eta = rng.randint(ETA_MIN, ETA_MAX)
        eta = max(ETA_MIN, min(ETA_MAX, eta))
        jets.append(make_jet(random_pt(rng), eta, rng.randint(-720, 719), rng))
    return Event(rng, jets, ht_threshold, ht_eta, "random")


def directed_events(rng):
    events = []

    def add(label, jets, ht_threshold=0, ht_eta=HT_ETA_MAX):
        events.append(Event(rng, jets, ht_threshold, ht_eta, label))

    add("no jets", [])
    add("16 random jets", [make_jet(random_pt(rng), rng.randint(-500, 500), rng.randint(-720, 719), rng)
                           for _ in range(16)], 100, 550)
    add("saturated jets", [make_jet(PT_MAX, rng.randint(-500, 500), rng.randint(-720, 719), rng)
                           for _ in range(16)], 120, 550)
    # At phi 106 and similar angles the table rounding takes the MHT past its 20 bits
    for phi in (0, 180, -720, 360, -540, 106, -254):
        add(f"widest HT at phi {phi}", [make_jet(PT_MAX, rng.choice([-550, 0, 550]), phi, rng)
                                        for _ in range(16)], PT_MAX, 550)
    add("widest HT spread", [make_jet(PT_MAX, 0, rng.randint(-720, 719), rng) for _ in range(16)], PT_MAX, 550)

    # MHT points away from the jets
    for pt in (1, 40, 5000, PT_MAX):
        add(f"MHT along +x, pt {pt}", [make_jet(pt, 0, -720, rng)])
        add(f"MHT along -x, pt {pt}", [make_jet(pt, 0, 0, rng)])
        add(f"MHT along +y, pt {pt}", [make_jet(pt, 0, -360, rng)])
        add(f"MHT along -y, pt {pt}", [make_jet(pt, 0, 360, rng)])
    add("MHT near -x, just below", [make_jet(3000, 0, 0, rng), make_jet(1, 0, 360, rng)])
    add("MHT near -x, just above", [make_jet(3000, 0, 0, rng), make_jet(1, 0, -360, rng)])
    add("MHT at phi 719", [make_jet(7000, 0, -1, rng)])
    add("MHT at phi -719", [make_jet(7000, 0, 1, rng)])
    add("MHT near phi 720, two jets", [make_jet(60000, 0, 1, rng), make_jet(59000, 0, -1, rng)])
    for phi in (180, -180, 540, -540, 90, -630):
        add(f"quadrant of jet phi {phi}", [make_jet(rng.randint(100, PT_MAX), 0, phi, rng)])
    add("cancelling jets", [make_jet(800, 0, 100, rng), make_jet(800, 0, -620, rng)])

    # Limits of the HT selection
    for limit in (0, 1, 550, 2046, HT_ETA_MAX):
        etas = [limit, -limit, min(limit + 1, ETA_MAX), max(-limit - 1, ETA_MIN)]
        jets = [make_jet(rng.randint(200, 9000), eta, rng.randint(-720, 719), rng) for eta in etas]
        jets += [make_jet(rng.randint(200, 9000), -2048, rng.randint(-720, 719), rng)]
        add(f"eta at limit {limit}", jets, 100, limit)
    for threshold in (0, 1, 120, PT_MAX):
        pts = [threshold, max(threshold - 1, 0), min(threshold + 1, PT_MAX), 0, PT_MAX]
        add(f"pt at threshold {threshold}",
            [make_jet(pt, 0, rng.randint(-720, 719), rng) for pt in pts], threshold, 550)
    return events


def schedule(events, rng):
    """Event cycle 0 of every event, 48 cycles apart with a few longer gaps."""
    start = 4 - CLOSE_CYCLE
    for number, event in enumerate(events):
        event.number = number
        event.start = start
        gap = CADENCE
        if rng.random() < 0.06:
            gap = rng.choice([CADENCE + 1, CADENCE + 2, 2 * CADENCE, CADENCE + rng.randint(3, 200)])
        start += gap
    return events


# TESTBENCH

async def run_events(dut, events, rng, reset=None):
    """Drive the events and check every output, with an optional (cycle, length) reset on the way.

    A reset loses whatever is in flight, so an event whose closes start before the reset ends and
    whose frame is not over when it begins gives only the outputs seen before the reset, and its
    inputs stop at the reset.
    """
    cfg_width = len(dut.jet_cfg_i)
    evt_width = len(dut.evt_i)
    dut.rst_ni.value = 0
    dut.jet_i.value = 0
    dut.jet_index_i.value = 0
    dut.jet_close_i.value = 0
    dut.jet_cfg_i.value = 0
    dut.evt_i.value = 0
    dut.evt_valid_i.value = 0
    await Timer(1, "ns")

    start_clock(dut.clk_i)
    end = events[-1].start + DECISION_CYCLE + FRAME_WORDS + 10
    cocotb.start_soon(watchdog(dut.clk_i, end + 100, "jet sums events"))
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1

    closes, cfg_windows, records = {}, {}, {}
    strobes, words = {}, {}
    for event in events:
        for pe in range(NUM_JETS):
            closes[event.start + CLOSE_CYCLE + PE_CYCLES * pe] = (event, pe)
        for cycle in range(event.start + CLOSE_CYCLE, event.start + CLOSE_CYCLE + PE_CYCLES * (NUM_JETS - 1) + 1):
            cfg_windows[cycle] = event
        records[event.start + EVENT_CYCLE] = event
        strobes[event.start + DECISION_CYCLE] = event
        for number, word in enumerate(reference_words(event)):
            words[event.start + DECISION_CYCLE + 1 + number] = (event, number + 1, word)
    if reset is not None:
        reset_cycle, reset_length = reset
        lost = {
            event.number
            for event in events
            if event.start + CLOSE_CYCLE < reset_cycle + reset_length
            and event.start + DECISION_CYCLE + FRAME_WORDS >= reset_cycle
        }
        # Outputs are read in a cycle before its inputs are driven, so the reset reaches them a
        # cycle later
        for table, first in ((closes, 0), (cfg_windows, 0), (records, 0), (strobes, 1), (words, 1)):
            for cycle in [cycle for cycle in table if cycle >= reset_cycle + first]:
                entry = table[cycle]
                event = entry[0] if isinstance(entry, tuple) else entry
                if event.number in lost:
                    del table[cycle]

    record_cycles, strobe_cycles = [], []
    misses, errors = [], []
    accuracy_checked = 0
    saturated = 0
    gain_waits = {"low": 0, "high": 0}
    gain_delays = set()
    done_cycle = None
    frame_event = None
    checked_words = 0
    for cycle in range(end):
        await FallingEdge(dut.clk_i)

        # The gain products wait for a cycle that no jet uses the multiplier in
        gain_waits["low"] += int(dut.low_wait_q.value)
        gain_waits["high"] += int(dut.high_wait_q.value) & int(dut.quarter_valid_q.value)
        if int(dut.cordic_done.value):
            done_cycle = cycle
        if int(dut.gain_ready_q.value):
            gain_delays.add(cycle - done_cycle)

        # OUTPUT CHECK
        if int(dut.frame_start_o.value):
            strobe_cycles.append(cycle)
        expected = strobes.get(cycle)
        if int(dut.frame_start_o.value) != (expected is not None):
            errors.append(f"cycle {cycle}: frame_start_o {dut.frame_start_o.value}")
        if expected is not None:
            frame_event = expected
        if frame_event is not None or reset is not None and cycle > reset[0]:
            want = 0 if frame_event is None else frame_event.evt_bits(evt_width)
            if int(dut.frame_evt_o.value) != want:
                errors.append(f"cycle {cycle}: frame_evt_o {int(dut.frame_evt_o.value):#x}, expected {want:#x}")

        expected = words.get(cycle)
        valid = int(dut.word_valid_o.value)
        if valid != (expected is not None):
            errors.append(f"cycle {cycle}: word_valid_o {valid}")
        elif expected is not None:
            event, number, want = expected
            got = int(dut.word_o.value)
            layout = JET_WORD if number <= NUM_JETS else SUMS_WORD if number == NUM_JETS + 1 else MHT_WORD
            if got != want:
                errors.append(f"event {event.number} ({event.label}) word {number}: {unpack(layout, got)}, "
                              f"expected {unpack(layout, want)}")
            checked_words += 1
            if number == NUM_JETS + 1:
                sums = unpack(SUMS_WORD, got)
                accuracy_checked += sums["mht"] > ACCURACY_MIN_MHT
                saturated += sums["mht"] == MHT_MAX
                misses += float_misses(event, sums)

        # RESET
        if reset is not None and cycle == reset[0]:
            dut.rst_ni.value = 0
            frame_event = None
        if reset is not None and cycle == reset[0] + reset[1]:
            dut.rst_ni.value = 1

        # INPUT DRIVE
        close = closes.get(cycle)
        if close is None:
            dut.jet_close_i.value = 0
            dut.jet_i.value = rng.getrandbits(len(dut.jet_i))
            dut.jet_index_i.value = rng.getrandbits(len(dut.jet_index_i))
        else:
            event, pe = close
            dut.jet_close_i.value = 1
            dut.jet_i.value = pack(JET_INPUT, event.jets[pe])
            dut.jet_index_i.value = pe

        event = cfg_windows.get(cycle)
        if event is None:
            dut.jet_cfg_i.value = rng.getrandbits(cfg_width)
        else:
            dut.jet_cfg_i.value = event.cfg_bits(cfg_width, rng)

        event = records.get(cycle)
        dut.evt_valid_i.value = int(event is not None)
        if event is None:
            dut.evt_i.value = rng.getrandbits(evt_width)
        else:
            dut.evt_i.value = event.evt_bits(evt_width)
            record_cycles.append(cycle)

    for line in errors[:40]:
        dut._log.error(line)
    for line in misses:
        dut._log.warning("float accuracy miss: %s", line)
    folds = {}
    for event in events:
        folds[event.fold] = folds.get(event.fold, 0) + 1
    dut._log.info("%d events, %d words checked, folds %s, %d against float64, %d with MHT saturated, "
                  "gain wait cycles %s, MHT %s cycles after the CORDIC", len(events), checked_words, folds,
                  accuracy_checked, saturated, gain_waits, sorted(gain_delays))

    assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"
    delays = {strobe - record for record, strobe in zip(record_cycles, strobe_cycles)}
    assert len(strobe_cycles) == len(record_cycles) == len(strobes), \
        f"{len(strobe_cycles)} strobes for {len(record_cycles)} event records"
    assert delays == {DECISION_CYCLE - EVENT_CYCLE}, f"strobe follows the record by {delays} cycles"
    assert checked_words == len(words), f"{checked_words} of {len(words)} words checked"
    if reset is None:
        assert len(strobes) == len(events)
        assert all(fold in folds for fold in ("x+y+", "x+y-", "x-y+", "x-y-", "none")), f"folds {folds}"
        assert saturated > 0, "no event saturated the MHT"
        assert min(gain_waits.values()) > 0, f"gain wait cycles {gain_waits}"
    assert not misses, f"{len(misses)} float accuracy misses, first: {misses[0]}"


@cocotb.test()
async def spec_constants(dut):
    """The angle and gain constants of the specification follow from their formulas."""
    angles = [round(math.atan(2.0**-i) * 720 * 64 / math.pi) for i in range(len(CORDIC_ANGLES))]
    assert angles == CORDIC_ANGLES, f"angles {angles}"
    gain = math.prod(math.sqrt(1 + 4.0**-i) for i in range(len(CORDIC_ANGLES)))
    assert round(2**16 / gain) == CORDIC_GAIN
    assert QUARTER_TABLE[0] == 16384 and QUARTER_TABLE[240] == 8192 and QUARTER_TABLE[360] == 0
    assert cordic(0, 0) == (0, 399)


@cocotb.test()
async def directed_and_random(dut):
    """Directed events among random ones, back to back with a few longer gaps."""
    rng = random.Random(73)
    events = directed_events(rng)
    events += [random_event(rng) for _ in range(400)]
    rng.shuffle(events)
    await run_events(dut, schedule(events, rng), rng)


@cocotb.test()
async def reset_mid_event(dut):
    """A reset while one event closes its jets and the one before sends its frame."""
    rng = random.Random(29)
    events = schedule([random_event(rng) for _ in range(30)], rng)
    cut = 12
    reset_cycle = events[cut].start + CLOSE_CYCLE + PE_CYCLES * 7 + 1
    reset_length = 5
    start = reset_cycle + reset_length + 2 - CLOSE_CYCLE
    for event in events[cut + 1 :]:
        event.start = start
        start += CADENCE
    await run_events(dut, events, rng, reset=(reset_cycle, reset_length))


SOURCES = [
    "rtl/gpf_pkg.sv",
    "rtl/gpf_jet_trig_pkg.sv",
    "rtl/gpf_ram_1r1w.sv",
    "rtl/gpf_jet_cordic.sv",
    "rtl/gpf_jet_sums.sv",
]


def test_jet_sums():
    run_cocotb(
        name="jet/unit_jet_sums",
        toplevel="gpf_jet_sums",
        test_module="test_jet_sums",
        filelist=None,
        sources=SOURCES,
        build_args=["-j", "2"],
        plusargs=TIME_ZERO_PLUSARGS,
    )


def test_jet_sums_macro():
    """The same test on the register-file macro models."""
    run_cocotb(
        name="jet/unit_jet_sums_macro",
        toplevel="gpf_jet_sums",
        test_module="test_jet_sums",
        filelist=None,
        sources=["rtl/gpf_pkg.sv", "dv/models/fakeregfile_64x64.sv", "dv/models/fakeregfile_128x64.sv"]
        + SOURCES[1:],
        defines={"GPF_MACRO_RAM": 1},
        build_args=["-j", "2"],
        plusargs=TIME_ZERO_PLUSARGS,
    )
