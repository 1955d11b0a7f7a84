import bisect
from dataclasses import dataclass, field

from .formats import DECISION_PHASE, LINKS
from .hist import HISTOGRAMS, RESET_WIDTHS, STATUS_WIDTHS_LOW, window_address

COUNTER_MAX = 0xFFFFFFFF
ADDRESS_MASK = 0xFFC


# REGISTER MAP
@dataclass(frozen=True)
class Field:
    name: str
    low: int
    width: int
    reset: int
    signed: bool = False


@dataclass(frozen=True)
class Register:
    name: str
    offset: int
    access: str           # RO, RW (action bits), S (shadow), CNT (counter), WIN (histogram window), SPY
    fields: tuple = ()

    @property
    def reset(self):
        value = 0
        for item in self.fields:
            value |= (item.reset & ((1 << item.width) - 1)) << item.low
        return value

    @property
    def mask(self):
        value = 0
        for item in self.fields:
            value |= ((1 << item.width) - 1) << item.low
        return value


def _shadow(name, offset, *fields):
    return Register(name, offset, "S", tuple(fields))


LINK_COUNTERS = ("BX_MISMATCH", "TRUNCATED", "OVERLONG", "MISSING", "FRAMING", "DISCARDED", "ACCEPTED",
                 "OUTSIDE", "OVERFLOW")
EVENT_COUNTERS = ("EVENTS", "FRAMES", "FRAMES_DROPPED", "LOCK_LOST", "VERTEX_MISSING", "APB_ERRORS",
                  "CAND_BUILT", "CAND_SUPPRESSED", "CAND_TRUNCATED", "CAND_EMITTED", "PUP_FRAMES",
                  "PUP_FRAMES_DROPPED", "PUP_CAND_EMITTED", "PUP_CAND_TRUNCATED", "PUP_CAND_SUPPRESSED")
HALO_COUNTERS = ("HALO_MINUS_FLAGGED", "HALO_MINUS_STORED", "HALO_MINUS_DISCARDED", "HALO_PLUS_FLAGGED",
                 "HALO_PLUS_STORED", "HALO_PLUS_DISCARDED", "HALO_SENT", "HALO_LATE")
HALO_COUNTER_BASE = 0x340
JET_COUNTERS = ("JET_FRAMES", "JET_FRAMES_DROPPED", "JET_JETS", "JET_UNCLUSTERED", "JET_LOST_SEEDS")
JET_COUNTER_BASE = 0x360
TAU_COUNTERS = ("TAU_FRAMES", "TAU_FRAMES_DROPPED", "TAU_TAUS", "TAU_ISOLATED", "TAU_LOST_SEEDS")
TAU_COUNTER_BASE = 0x374
SPY_COUNTERS = ("CAPTURES", "PLAY_CADENCES") + tuple(f"PLAY_DISCARDED{link}" for link in range(len(LINKS)))
SPY_COUNTER_BASE = 0x388
FLAG_COUNTERS = {"bx_mismatch": "BX_MISMATCH", "truncated": "TRUNCATED", "overlong": "OVERLONG",
                 "missing": "MISSING", "framing": "FRAMING"}

REGISTERS = [
    Register("ID", 0x000, "RO", (Field("id", 0, 32, 0x47504643),)),
    Register("VERSION", 0x004, "RO", (Field("version", 0, 32, 0x00010600),)),
    Register("CTRL", 0x008, "RW", (Field("cnt_clear", 0, 1, 0),)),
    Register("COMMIT", 0x00C, "RW", (Field("commit", 0, 1, 0),)),
    Register("STATUS", 0x010, "RO", (Field("locked", 0, 1, 0), Field("commit_busy", 1, 1, 0),
                                      Field("commit_pending", 2, 1, 0))),
    Register("EXPECTED_BX", 0x014, "RO", (Field("expected_bx", 0, 12, 0),)),
    Register("HIST_CTRL", 0x018, "RW", (Field("swap", 0, 1, 0),)),
    Register("HIST_WIDTHS", 0x01C, "RW", tuple(Field(f"width{h}", 2 * h, 2, RESET_WIDTHS[h])
                                                for h in range(HISTOGRAMS))),
    Register("HIST_STATUS", 0x020, "RO", (Field("pending", 0, 1, 0),)
             + tuple(Field(f"frozen_width{h}", STATUS_WIDTHS_LOW + 2 * h, 2, RESET_WIDTHS[h])
                     for h in range(HISTOGRAMS))),
    Register("HIST_EVENTS", 0x024, "RO", (Field("events", 0, 32, 0),)),
    _shadow("REGION_CENTER", 0x040, Field("center_eta", 0, 12, 0, True), Field("center_phi", 16, 11, 0, True)),
    _shadow("REGION_CORE", 0x044, Field("core_eta_half", 0, 9, 172), Field("core_phi_half", 16, 9, 80)),
    _shadow("REGION_HALO", 0x048, Field("halo_eta", 0, 9, 72), Field("halo_phi", 16, 9, 72)),
    _shadow("SUPPRESS", 0x04C, Field("chs_enable", 0, 1, 1), Field("weight_threshold", 16, 9, 26)),
    _shadow("THR_HADRON", 0x050, Field("thr_hadron", 0, 14, 4)),
    _shadow("THR_ELECTRON", 0x054, Field("thr_electron", 0, 14, 4)),
    _shadow("THR_MUON", 0x058, Field("thr_muon", 0, 14, 4)),
    _shadow("THR_NEUTRAL", 0x05C, Field("thr_neutral", 0, 14, 4)),
    _shadow("THR_PHOTON", 0x060, Field("thr_photon", 0, 14, 4)),
    _shadow("BAND_EDGE01", 0x064, Field("band_edge0", 0, 11, 344), Field("band_edge1", 16, 11, 573)),
    _shadow("BAND_EDGE2", 0x068, Field("band_edge2", 0, 11, 688)),
    _shadow("DZ_CUT01", 0x06C, Field("dz_cut0", 0, 10, 8), Field("dz_cut1", 16, 10, 12)),
    _shadow("DZ_CUT23", 0x070, Field("dz_cut2", 0, 10, 16), Field("dz_cut3", 16, 10, 24)),
    _shadow("HAD_DR2", 0x074, Field("had_dr2_max", 0, 16, 2101)),
    _shadow("EM_DR2", 0x078, Field("em_dr2_max", 0, 16, 525)),
    _shadow("MU_DR2", 0x07C, Field("mu_dr2_max", 0, 16, 132)),
    _shadow("ELE_TAG", 0x080, Field("ele_quality_min", 0, 4, 8), Field("ele_ep_tolerance", 8, 8, 8)),
    _shadow("RES_K", 0x084, Field("res_k", 0, 8, 0x20)),
    _shadow("PUPPI_R2", 0x088, Field("rmin_sq", 0, 16, 5), Field("r0_sq", 16, 16, 4727)),
    _shadow("HALO_CTRL", 0x08C, Field("send_enable", 0, 1, 0), Field("rx_minus_enable", 1, 1, 0),
            Field("rx_plus_enable", 2, 1, 0)),
]
REGISTERS += [_shadow(f"PUPPI_MEDIAN{b}", 0x090 + 4 * b, Field(f"puppi_median{b}", 0, 16, 1024, True))
              for b in range(4)]
REGISTERS += [_shadow(f"PUPPI_RMS{b}", 0x0A0 + 4 * b, Field(f"puppi_rms{b}", 0, 16, 512)) for b in range(4)]
REGISTERS += [
    _shadow("PUP_SUPPRESS", 0x0B0, Field("pup_weight_threshold", 16, 9, 16)),
    _shadow("PUP_THR_HADRON", 0x0B4, Field("pup_thr_hadron", 0, 14, 4)),
    _shadow("PUP_THR_ELECTRON", 0x0B8, Field("pup_thr_electron", 0, 14, 4)),
    _shadow("PUP_THR_MUON", 0x0BC, Field("pup_thr_muon", 0, 14, 4)),
    _shadow("PUP_THR_NEUTRAL", 0x0C0, Field("pup_thr_neutral", 0, 14, 4)),
    _shadow("PUP_THR_PHOTON", 0x0C4, Field("pup_thr_photon", 0, 14, 4)),
    _shadow("JET_SEED", 0x0C8, Field("seed_threshold", 0, 14, 20)),
    _shadow("JET_CONE", 0x0CC, Field("cone_dr2", 0, 16, 8404)),
    _shadow("JET_HT", 0x0D0, Field("ht_threshold", 0, 16, 120), Field("ht_eta", 16, 11, 550)),
    _shadow("TAU_SEED", 0x0D4, Field("tau_seed_threshold", 0, 14, 20)),
    _shadow("TAU_CONE", 0x0D8, Field("signal_dr2", 0, 16, 525), Field("iso_dr2", 16, 16, 8404)),
    _shadow("TAU_ISO", 0x0DC, Field("rel_iso", 0, 8, 64)),
]
REGISTERS += [_shadow(f"HAD_RES{i}", 0x100 + 4 * i, Field(f"had_res{i}", 0, 16, 16 + 8 * i)) for i in range(16)]
REGISTERS += [_shadow(f"EM_RES{i}", 0x140 + 4 * i, Field(f"em_res{i}", 0, 16, 8 + 4 * i)) for i in range(16)]
REGISTERS += [Register(f"{prefix}_{name}", 0x200 + 0x40 * link + 4 * index, "CNT")
              for link, prefix in enumerate(LINKS) for index, name in enumerate(LINK_COUNTERS)]
REGISTERS += [Register(name, 0x300 + 4 * index, "CNT") for index, name in enumerate(EVENT_COUNTERS)]
REGISTERS += [Register(name, HALO_COUNTER_BASE + 4 * index, "CNT") for index, name in enumerate(HALO_COUNTERS)]
REGISTERS += [Register(name, JET_COUNTER_BASE + 4 * index, "CNT") for index, name in enumerate(JET_COUNTERS)]
REGISTERS += [Register(name, TAU_COUNTER_BASE + 4 * index, "CNT") for index, name in enumerate(TAU_COUNTERS)]
REGISTERS += [Register(name, SPY_COUNTER_BASE + 4 * index, "CNT") for index, name in enumerate(SPY_COUNTERS)]
REGISTERS += [Register(f"HIST_WINDOW{h}_{b}", window_address(h, b), "WIN", (Field("bin", 0, 32, 0),))
              for h in range(HISTOGRAMS) for b in range(32)]

# Capture and playback registers, answered by the spy model
REGISTERS += [
    Register("CAPTURE_CTRL", 0x800, "SPY", (Field("arm", 0, 1, 0), Field("abort", 1, 1, 0), Field("mode", 4, 2, 1))),
    Register("CAPTURE_BX", 0x804, "SPY", (Field("capture_bx", 0, 12, 0),)),
    Register("CAPTURE_MASK", 0x808, "SPY", (Field("capture_mask", 0, 20, 0xFFFFF),)),
    Register("CAPTURE_STATUS", 0x80C, "SPY"),
    Register("PLAYBACK_CTRL", 0x810, "SPY", (Field("enable", 0, 1, 0), Field("bank", 1, 1, 0),
                                             Field("rewrite", 2, 1, 0))),
    Register("PLAYBACK_BX", 0x814, "SPY", (Field("playback_bx", 0, 12, 0),)),
    Register("PLAYBACK_STATUS", 0x818, "SPY"),
    Register("SPY_ADDR", 0x820, "SPY", (Field("half", 0, 1, 0), Field("word", 1, 7, 0), Field("buffer", 8, 3, 0))),
    Register("SPY_DATA", 0x824, "SPY"),
    Register("SPY_FLAGS", 0x828, "SPY", (Field("taken", 0, 1, 0), Field("tuser", 1, 1, 0), Field("tlast", 2, 1, 0))),
]

BY_OFFSET = {register.offset: register for register in REGISTERS}
BY_NAME = {register.name: register for register in REGISTERS}
SHADOW = [register for register in REGISTERS if register.access == "S"]
COUNTER_NAMES = [register.name for register in REGISTERS if register.access == "CNT"]


def reset_shadow():
    return {register.name: register.reset for register in SHADOW}


def config_from_shadow(shadow):
    """Decode the shadow register contents into the configuration fields the datapath uses."""
    values = {}
    for register in SHADOW:
        for item in register.fields:
            raw = (shadow[register.name] >> item.low) & ((1 << item.width) - 1)
            if item.signed and raw >> (item.width - 1):
                raw -= 1 << item.width
            values[item.name] = raw
    config = dict(values)
    for group, count in GROUP_SIZES.items():
        config[group] = tuple(config.pop(f"{group}{index}") for index in range(count))
    return config


GROUP_SIZES = {"band_edge": 3, "dz_cut": 4, "puppi_median": 4, "puppi_rms": 4, "had_res": 16, "em_res": 16}
GROUPS = tuple(GROUP_SIZES)
RESET_CONFIG = config_from_shadow(reset_shadow())


def shadow_from_config(config):
    """Encode a configuration dict into shadow register words, the inverse of config_from_shadow."""
    values = {name: value for name, value in config.items() if name not in GROUPS}
    for group in GROUPS:
        for index, value in enumerate(config[group]):
            values[f"{group}{index}"] = value
    shadow = {}
    for register in SHADOW:
        word = 0
        for item in register.fields:
            value = values[item.name]
            low, high = (-(1 << (item.width - 1)), (1 << (item.width - 1)) - 1) if item.signed else (
                0, (1 << item.width) - 1)
            if not low <= value <= high:
                raise ValueError(f"{item.name}={value} does not fit its {item.width}-bit field")
            word |= (value & ((1 << item.width) - 1)) << item.low
        shadow[register.name] = word
    return shadow


def config_writes(config, first_cycle, commit=True):
    """APB writes, one per cycle, that load every shadow register differing from reset, then COMMIT."""
    reset = reset_shadow()
    words = [(BY_NAME[name].offset, word) for name, word in shadow_from_config(config).items() if word != reset[name]]
    if commit:
        words.append((BY_NAME["COMMIT"].offset, 1))
    return [(first_cycle + index, True, offset, word, 0xF) for index, (offset, word) in enumerate(words)]


# TIMELINES
class Timeline:
    """A bit over time, as a read in a given cycle returns it, None where the cycle is not known."""

    def __init__(self, initial=0):
        self.initial = initial
        self.segments = []            # (first cycle, last cycle or None, value), later ones win

    def set(self, first, last, value):
        self.segments.append((first, last, value))

    def at(self, cycle):
        value = self.initial
        for first, last, segment_value in self.segments:
            if cycle >= first and (last is None or cycle <= last):
                value = segment_value
        return value


# COUNTERS
@dataclass
class Increment:
    nominal: int
    low: int
    high: int
    amount: int


@dataclass
class CounterBank:
    increments: dict = field(default_factory=lambda: {name: [] for name in COUNTER_NAMES})
    clears: list = field(default_factory=list)

    def add(self, name, nominal, low=None, high=None, amount=1):
        low = nominal if low is None else low
        high = nominal if high is None else high
        self.increments[name].append(Increment(nominal, min(low, nominal), max(high, nominal), amount))

    def _last_clear(self, cycle):
        index = bisect.bisect_left(self.clears, cycle)
        return self.clears[index - 1] if index else None

    def read(self, name, cycle):
        """Value returned by a read in this cycle, or None when it depends on internal timing."""
        cleared = self._last_clear(cycle)
        total = 0
        for item in self.increments[name]:
            after_clear = cleared is None or item.low >= cleared
            before_read = item.high <= cycle - 1
            never = (cleared is not None and item.high < cleared) or item.low > cycle - 1
            if never:
                continue
            if not (after_clear and before_read):
                return None
            total += item.amount
        return min(total, COUNTER_MAX)

    def nominal(self, name, cycle):
        cleared = self._last_clear(cycle)
        total = 0
        for item in self.increments[name]:
            if (cleared is None or item.nominal >= cleared) and item.nominal <= cycle - 1:
                total += item.amount
        return min(total, COUNTER_MAX)


# APB
@dataclass
class ApbOutcome:
    responses: list = field(default_factory=list)     # per access, (prdata or None, pslverr or None)
    commits: list = field(default_factory=list)       # (cycle, shadow snapshot)
    swap_requests: list = field(default_factory=list)  # access cycles of accepted SWAP writes
    hist_widths: list = field(default_factory=list)   # (access cycle, value) of accepted HIST_WIDTHS writes


def decode(address):
    return BY_OFFSET.get(address & ADDRESS_MASK)


def merge_strobes(old, data, strobes, mask):
    merged = old
    for byte in range(4):
        if strobes >> byte & 1:
            lane = 0xFF << (8 * byte)
            merged = (merged & ~lane) | (data & lane)
    return merged & mask


# COMMIT_BUSY reads 1 up to the cycle after the token event's frame decision
BUSY_LAST = DECISION_PHASE + 1
FLIGHT_LAST = 254         # an event is in flight from its phase 0 up to this offset


class CommitTracker:
    """COMMIT_BUSY and COMMIT_PENDING over time, derived from the event starts."""

    def __init__(self, phase0s):
        self.phase0s = phase0s
        self.busy = Timeline()
        self.pending = Timeline()

    def in_flight(self, cycle):
        return [phase0 for phase0 in self.phase0s if phase0 <= cycle <= phase0 + FLIGHT_LAST]

    def commit(self, cycle):
        index = bisect.bisect_left(self.phase0s, cycle)
        token = self.phase0s[index] if index < len(self.phase0s) else None
        flying = self.in_flight(cycle)

        # Token, unless the events in flight leave first and the commit applies then
        if flying:
            empty = max(flying) + FLIGHT_LAST + 1
            if token is not None and token < empty:
                self.busy.set(cycle + 1, token + BUSY_LAST, 1)
                self.busy.set(token + BUSY_LAST + 1, None, 0)
                self.pending.set(cycle + 1, token - 1, 1)
                self.pending.set(token, token + 8, None)
                self.pending.set(token + 9, None, 0)
                return
            self.busy.set(cycle + 1, empty, 1)
            self.pending.set(cycle + 1, empty, 1)
            self.busy.set(empty + 1, None, 0)
            self.pending.set(empty + 1, None, 0)
            return

        # Idle commit applies at once, also one cycle before a phase 0
        self.busy.set(cycle + 1, cycle + 1, 1)
        self.pending.set(cycle + 1, cycle + 1, 1)
        self.busy.set(cycle + 2, None, 0)
        self.pending.set(cycle + 2, None, 0)


def run_apb_writes(accesses, phase0s, counters):
    """First pass: decide every write, commit and clear. Reads are answered later."""
    outcome = ApbOutcome()
    tracker = CommitTracker(phase0s)
    shadow = reset_shadow()
    history = []                      # (cycle, register name, value) of accepted shadow writes

    for cycle, write, address, data, strobes in accesses:
        register = decode(address)
        if register is not None and register.access == "SPY":
            outcome.responses.append(None)
            continue
        if not write:
            outcome.responses.append(None)
            if register is None:
                counters.add("APB_ERRORS", cycle)
            continue

        if register is None or register.access in ("RO", "CNT", "WIN"):
            counters.add("APB_ERRORS", cycle)
            outcome.responses.append((0, 1))
            continue

        guarded = register.access == "S" or register.name == "COMMIT"
        if guarded and tracker.busy.at(cycle):
            counters.add("APB_ERRORS", cycle)
            outcome.responses.append((0, 1))
            continue
        outcome.responses.append((0, 0))

        if register.access == "S":
            shadow[register.name] = merge_strobes(shadow[register.name], data, strobes, register.mask)
            history.append((cycle, register.name, shadow[register.name]))
        elif register.name == "COMMIT" and strobes & 1 and data & 1:
            outcome.commits.append((cycle, dict(shadow)))
            tracker.commit(cycle)
        elif register.name == "CTRL" and strobes & 1 and data & 1:
            counters.clears.append(cycle)
        elif register.name == "HIST_CTRL" and strobes & 1 and data & 1:
            outcome.swap_requests.append(cycle)
        elif register.name == "HIST_WIDTHS":
            previous = outcome.hist_widths[-1][1] if outcome.hist_widths else register.reset
            outcome.hist_widths.append((cycle, merge_strobes(previous, data, strobes, register.mask)))

    outcome.tracker = tracker
    outcome.history = history
    return outcome


def shadow_at(history, name, cycle):
    value = BY_NAME[name].reset
    for write_cycle, written, written_value in history:
        if write_cycle < cycle and written == name:
            value = written_value
    return value


def config_for(phase0, commits):
    snapshot = None
    for cycle, shadow in commits:
        if cycle <= phase0:
            snapshot = shadow
    return RESET_CONFIG if snapshot is None else config_from_shadow(snapshot)
