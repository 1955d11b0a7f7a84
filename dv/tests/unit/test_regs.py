import logging
import random
import subprocess
from collections import Counter
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

from common.runner import BUILD_ROOT, run_cocotb, start_clock, watchdog

# REGISTER MAP
# Typed in from the interface specification, section "Register map".
WORD_MASK = 0xFFFF_FFFF
COUNTER_MAX = 0xFFFF_FFFF
NUM_LINKS = 4
COUNT_WIDTH = 7
NUM_HIST = 8
HIST_BINS = 32
WINDOW_BASE = 0x400
WINDOW_END = 0x800
SPY_READ_WAITS = 5
SPY_LINK_BUFFERS = 4
SPY_BUFFERS = 6
SPY_STEPS = 256  # {WORD, HALF}


@dataclass(frozen=True)
class Field:
    name: str
    lsb: int
    width: int
    reset: int

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.lsb


@dataclass(frozen=True)
class Register:
    offset: int
    name: str
    access: str  # RO, RW or S (shadow)
    fields: tuple = ()
    array: tuple | None = None  # (name, index) of a table entry

    @property
    def mask(self):
        mask = 0
        for f in self.fields:
            mask |= f.mask
        return mask

    @property
    def reset(self):
        value = 0
        for f in self.fields:
            value |= f.reset << f.lsb
        return value


def field_mask(reg, name):
    return next(f.mask for f in reg.fields if f.name == name)


LINK_COUNTERS = [
    "BX_MISMATCH",
    "TRUNCATED",
    "OVERLONG",
    "MISSING",
    "FRAMING",
    "DISCARDED",
    "ACCEPTED",
    "OUTSIDE",
    "OVERFLOW",
]
EVENT_COUNTERS = [
    "EVENTS",
    "FRAMES",
    "FRAMES_DROPPED",
    "LOCK_LOST",
    "VERTEX_MISSING",
    "APB_ERRORS",
    "CAND_BUILT",
    "CAND_SUPPRESSED",
    "CAND_TRUNCATED",
    "CAND_EMITTED",
    "PUP_FRAMES",
    "PUP_FRAMES_DROPPED",
    "PUP_CAND_EMITTED",
    "PUP_CAND_TRUNCATED",
    "PUP_CAND_SUPPRESSED",
]
HALO_COUNTERS = [
    "HALO_MINUS_FLAGGED",
    "HALO_MINUS_STORED",
    "HALO_MINUS_DISCARDED",
    "HALO_PLUS_FLAGGED",
    "HALO_PLUS_STORED",
    "HALO_PLUS_DISCARDED",
    "HALO_SENT",
    "HALO_LATE",
]
JET_COUNTERS = [
    "JET_FRAMES",
    "JET_FRAMES_DROPPED",
    "JET_JETS",
    "JET_UNCLUSTERED",
    "JET_LOST_SEEDS",
]
TAU_COUNTERS = [
    "TAU_FRAMES",
    "TAU_FRAMES_DROPPED",
    "TAU_TAUS",
    "TAU_ISOLATED",
    "TAU_LOST_SEEDS",
]
SPY_COUNTERS = ["CAPTURES", "PLAY_CADENCES"] + [f"PLAY_DISCARDED[{n}]" for n in range(NUM_LINKS)]


def build_register_map():
    regs = [
        Register(0x000, "ID", "RO", (Field("id", 0, 32, 0x47504643),)),
        Register(0x004, "VERSION", "RO", (Field("version", 0, 32, 0x00010600),)),
        Register(0x008, "CTRL", "RW", (Field("cnt_clear", 0, 1, 0),)),
        Register(0x00C, "COMMIT", "RW", (Field("commit", 0, 1, 0),)),
        Register(
            0x010,
            "STATUS",
            "RO",
            (Field("locked", 0, 1, 0), Field("commit_busy", 1, 1, 0), Field("commit_pending", 2, 1, 0)),
        ),
        Register(0x014, "EXPECTED_BX", "RO", (Field("bx", 0, 12, 0),)),
        Register(0x018, "HIST_CTRL", "RW", (Field("swap", 0, 1, 0),)),
        Register(0x01C, "HIST_WIDTHS", "RW", (Field("widths", 0, 16, 0x6A01),)),
        Register(0x020, "HIST_STATUS", "RO", (Field("pending", 0, 1, 0), Field("frozen_widths", 16, 16, 0x6A01))),
        Register(0x024, "HIST_EVENTS", "RO", (Field("events", 0, 32, 0),)),
        Register(0x040, "REGION_CENTER", "S", (Field("center_eta", 0, 12, 0), Field("center_phi", 16, 11, 0))),
        Register(
            0x044, "REGION_CORE", "S", (Field("core_eta_half", 0, 9, 172), Field("core_phi_half", 16, 9, 80))
        ),
        Register(0x048, "REGION_HALO", "S", (Field("halo_eta", 0, 9, 72), Field("halo_phi", 16, 9, 72))),
        Register(0x04C, "SUPPRESS", "S", (Field("chs_enable", 0, 1, 1), Field("weight_threshold", 16, 9, 26))),
        Register(0x050, "THR_HADRON", "S", (Field("threshold", 0, 14, 4),)),
        Register(0x054, "THR_ELECTRON", "S", (Field("threshold", 0, 14, 4),)),
        Register(0x058, "THR_MUON", "S", (Field("threshold", 0, 14, 4),)),
        Register(0x05C, "THR_NEUTRAL", "S", (Field("threshold", 0, 14, 4),)),
        Register(0x060, "THR_PHOTON", "S", (Field("threshold", 0, 14, 4),)),
        Register(0x064, "BAND_EDGE01", "S", (Field("band_edge0", 0, 11, 344), Field("band_edge1", 16, 11, 573))),
        Register(0x068, "BAND_EDGE2", "S", (Field("band_edge2", 0, 11, 688),)),
        Register(0x06C, "DZ_CUT01", "S", (Field("dz_cut0", 0, 10, 8), Field("dz_cut1", 16, 10, 12))),
        Register(0x070, "DZ_CUT23", "S", (Field("dz_cut2", 0, 10, 16), Field("dz_cut3", 16, 10, 24))),
        Register(0x074, "HAD_DR2", "S", (Field("limit", 0, 16, 2101),)),
        Register(0x078, "EM_DR2", "S", (Field("limit", 0, 16, 525),)),
        Register(0x07C, "MU_DR2", "S", (Field("limit", 0, 16, 132),)),
        Register(
            0x080, "ELE_TAG", "S", (Field("ele_quality_min", 0, 4, 8), Field("ele_ep_tolerance", 8, 8, 8))
        ),
        Register(0x084, "RES_K", "S", (Field("res_k", 0, 8, 0x20),)),
        Register(0x088, "PUPPI_R2", "S", (Field("rmin_sq", 0, 16, 5), Field("r0_sq", 16, 16, 4727))),
        Register(
            0x08C,
            "HALO_CTRL",
            "S",
            (Field("send_enable", 0, 1, 0), Field("rx_minus_enable", 1, 1, 0), Field("rx_plus_enable", 2, 1, 0)),
        ),
    ]
    for b in range(4):
        regs.append(
            Register(0x090 + 4 * b, f"PUPPI_MEDIAN[{b}]", "S", (Field("value", 0, 16, 1024),), ("PUPPI_MEDIAN", b))
        )
        regs.append(Register(0x0A0 + 4 * b, f"PUPPI_RMS[{b}]", "S", (Field("value", 0, 16, 512),), ("PUPPI_RMS", b)))
    regs.append(Register(0x0B0, "PUP_SUPPRESS", "S", (Field("pup_weight_threshold", 16, 9, 16),)))
    for k, name in enumerate(["HADRON", "ELECTRON", "MUON", "NEUTRAL", "PHOTON"]):
        regs.append(Register(0x0B4 + 4 * k, f"PUP_THR_{name}", "S", (Field("threshold", 0, 14, 4),)))
    regs.append(Register(0x0C8, "JET_SEED", "S", (Field("seed_threshold", 0, 14, 20),)))
    regs.append(Register(0x0CC, "JET_CONE", "S", (Field("cone_dr2", 0, 16, 8404),)))
    regs.append(
        Register(0x0D0, "JET_HT", "S", (Field("ht_threshold", 0, 16, 120), Field("ht_eta", 16, 11, 550)))
    )
    regs.append(Register(0x0D4, "TAU_SEED", "S", (Field("seed_threshold", 0, 14, 20),)))
    regs.append(
        Register(0x0D8, "TAU_CONE", "S", (Field("signal_dr2", 0, 16, 525), Field("iso_dr2", 16, 16, 8404)))
    )
    regs.append(Register(0x0DC, "TAU_ISO", "S", (Field("rel_iso", 0, 8, 64),)))
    for i in range(16):
        regs.append(Register(0x100 + 4 * i, f"HAD_RES[{i}]", "S", (Field("value", 0, 16, 16 + 8 * i),), ("HAD_RES", i)))
        regs.append(Register(0x140 + 4 * i, f"EM_RES[{i}]", "S", (Field("value", 0, 16, 8 + 4 * i),), ("EM_RES", i)))
    for n in range(NUM_LINKS):
        for k, name in enumerate(LINK_COUNTERS):
            regs.append(Register(0x200 + 0x40 * n + 4 * k, f"LINK{n}_{name}", "RO", (Field("count", 0, 32, 0),)))
    for k, name in enumerate(EVENT_COUNTERS):
        regs.append(Register(0x300 + 4 * k, name, "RO", (Field("count", 0, 32, 0),)))
    for k, name in enumerate(HALO_COUNTERS):
        regs.append(Register(0x340 + 4 * k, name, "RO", (Field("count", 0, 32, 0),)))
    for k, name in enumerate(JET_COUNTERS):
        regs.append(Register(0x360 + 4 * k, name, "RO", (Field("count", 0, 32, 0),)))
    for k, name in enumerate(TAU_COUNTERS):
        regs.append(Register(0x374 + 4 * k, name, "RO", (Field("count", 0, 32, 0),)))
    regs.append(Register(0x388, "CAPTURES", "RO", (Field("count", 0, 32, 0),)))
    regs.append(Register(0x38C, "PLAY_CADENCES", "RO", (Field("count", 0, 32, 0),)))
    for n in range(NUM_LINKS):
        regs.append(
            Register(0x390 + 4 * n, f"PLAY_DISCARDED[{n}]", "RO", (Field("count", 0, 32, 0),), ("PLAY_DISCARDED", n))
        )
    regs += [
        Register(0x800, "CAPTURE_CTRL", "RW", (Field("arm", 0, 1, 0), Field("abort", 1, 1, 0), Field("mode", 4, 2, 1))),
        Register(0x804, "CAPTURE_BX", "RW", (Field("bx", 0, 12, 0),)),
        Register(0x808, "CAPTURE_MASK", "RW", (Field("mask", 0, 20, 0xFFFFF),)),
        Register(
            0x80C,
            "CAPTURE_STATUS",
            "RO",
            (
                Field("armed", 0, 1, 0),
                Field("marked", 1, 1, 0),
                Field("done", 2, 1, 0),
                Field("busy", 3, 1, 0),
                Field("aborted", 4, 1, 0),
                Field("late", 5, 1, 0),
                Field("bank", 6, 1, 0),
                Field("mode", 8, 2, 0),
                Field("landed", 12, 4, 0),
                Field("dropped", 16, 4, 0),
                Field("bx", 20, 12, 0),
            ),
        ),
        Register(
            0x810, "PLAYBACK_CTRL", "RW", (Field("enable", 0, 1, 0), Field("bank", 1, 1, 0), Field("rewrite", 2, 1, 0))
        ),
        Register(0x814, "PLAYBACK_BX", "RW", (Field("bx", 0, 12, 0),)),
        Register(
            0x818,
            "PLAYBACK_STATUS",
            "RO",
            (Field("on", 0, 1, 0), Field("source", 1, 1, 0), Field("bank", 2, 1, 0), Field("bx", 16, 12, 0)),
        ),
        Register(0x820, "SPY_ADDR", "RW", (Field("half", 0, 1, 0), Field("word", 1, 7, 0), Field("buffer", 8, 3, 0))),
        Register(0x824, "SPY_DATA", "RW", (Field("data", 0, 32, 0),)),
        Register(0x828, "SPY_FLAGS", "RW", (Field("taken", 0, 1, 0), Field("tuser", 1, 1, 0), Field("tlast", 2, 1, 0))),
    ]
    return regs


REGISTERS = build_register_map()
WINDOW = [
    Register(
        WINDOW_BASE + 128 * h + 4 * b, f"HIST_WINDOW[{h}][{b}]", "RO", (Field("count", 0, 32, 0),), ("HIST_WINDOW", (h, b))
    )
    for h in range(NUM_HIST)
    for b in range(HIST_BINS)
]
REG = {r.name: r for r in REGISTERS}
REG_AT = {r.offset: r for r in REGISTERS + WINDOW}
SHADOW_REGS = [r for r in REGISTERS if r.access == "S"]
COUNTER_REGS = [
    r
    for r in REGISTERS
    if r.name in EVENT_COUNTERS + HALO_COUNTERS + JET_COUNTERS + TAU_COUNTERS + SPY_COUNTERS
    or r.name.startswith("LINK")
]
# Capture and playback registers that hold a written value, with the bits they keep
SPY_RW = {
    r.offset: (r.mask if r.name != "CAPTURE_CTRL" else field_mask(r, "mode"))
    for r in REGISTERS
    if r.offset >= 0x800 and r.access == "RW" and r.name != "SPY_DATA"
}
UNMAPPED = [a for a in range(0, 0x1000, 4) if a not in REG_AT]

STATUS_LOCKED = 1 << 0
STATUS_BUSY = 1 << 1
STATUS_PENDING = 1 << 2
HIST_PENDING = 1 << 0
HIST_WIDTHS_RESET = REG["HIST_WIDTHS"].reset


def in_window(address):
    return WINDOW_BASE <= address & 0xFFC < WINDOW_END


def window_place(address):
    """Histogram and bin of a window address, 0x400 + 128h + 4b."""
    offset = (address & 0xFFC) - WINDOW_BASE
    return offset // 128, offset % 128 // 4

# cfg_o fields in declaration order of cfg_t, most significant first, each
# taken from the shadow register field that holds it
CFG_LAYOUT = (
    [
        ("REGION_CENTER", "center_eta"),
        ("REGION_CENTER", "center_phi"),
        ("REGION_CORE", "core_eta_half"),
        ("REGION_CORE", "core_phi_half"),
        ("REGION_HALO", "halo_eta"),
        ("REGION_HALO", "halo_phi"),
        ("SUPPRESS", "chs_enable"),
        ("SUPPRESS", "weight_threshold"),
        # pt_threshold[4:0] by class: hadron, electron, muon, neutral, photon
        ("THR_PHOTON", "threshold"),
        ("THR_NEUTRAL", "threshold"),
        ("THR_MUON", "threshold"),
        ("THR_ELECTRON", "threshold"),
        ("THR_HADRON", "threshold"),
        ("BAND_EDGE2", "band_edge2"),
        ("BAND_EDGE01", "band_edge1"),
        ("BAND_EDGE01", "band_edge0"),
        ("DZ_CUT23", "dz_cut3"),
        ("DZ_CUT23", "dz_cut2"),
        ("DZ_CUT01", "dz_cut1"),
        ("DZ_CUT01", "dz_cut0"),
        ("HAD_DR2", "limit"),
        ("EM_DR2", "limit"),
        ("MU_DR2", "limit"),
        ("ELE_TAG", "ele_quality_min"),
        ("ELE_TAG", "ele_ep_tolerance"),
        ("RES_K", "res_k"),
    ]
    + [(f"HAD_RES[{i}]", "value") for i in reversed(range(16))]
    + [(f"EM_RES[{i}]", "value") for i in reversed(range(16))]
    + [("PUPPI_R2", "rmin_sq"), ("PUPPI_R2", "r0_sq")]
    + [(f"PUPPI_MEDIAN[{b}]", "value") for b in reversed(range(4))]
    + [(f"PUPPI_RMS[{b}]", "value") for b in reversed(range(4))]
)

# pup_cfg_o fields in declaration order of pup_cfg_t, most significant first
PUP_CFG_LAYOUT = [
    ("PUP_SUPPRESS", "pup_weight_threshold"),
    ("PUP_THR_PHOTON", "threshold"),
    ("PUP_THR_NEUTRAL", "threshold"),
    ("PUP_THR_MUON", "threshold"),
    ("PUP_THR_ELECTRON", "threshold"),
    ("PUP_THR_HADRON", "threshold"),
]

# halo_cfg_o fields in declaration order of halo_cfg_t, most significant first
HALO_CFG_LAYOUT = [
    ("HALO_CTRL", "rx_plus_enable"),
    ("HALO_CTRL", "rx_minus_enable"),
    ("HALO_CTRL", "send_enable"),
]

# jet_cfg_o fields in declaration order of jet_cfg_t, most significant first
JET_CFG_LAYOUT = [
    ("JET_SEED", "seed_threshold"),
    ("JET_CONE", "cone_dr2"),
    ("JET_HT", "ht_threshold"),
    ("JET_HT", "ht_eta"),
]

# tau_cfg_o fields in declaration order of tau_cfg_t, most significant first
TAU_CFG_LAYOUT = [
    ("TAU_SEED", "seed_threshold"),
    ("TAU_CONE", "signal_dr2"),
    ("TAU_CONE", "iso_dr2"),
    ("TAU_ISO", "rel_iso"),
]


def field_of(reg_name, field_name):
    return next(f for f in REG[reg_name].fields if f.name == field_name)


def settings_bits(layout, values):
    """Pack register values (by offset) into the fields of a settings port."""
    bits = 0
    for reg_name, field_name in layout:
        f = field_of(reg_name, field_name)
        bits = bits << f.width | (values[REG[reg_name].offset] >> f.lsb & ((1 << f.width) - 1))
    return bits


def byte_mask(strobe):
    return sum(0xFF << (8 * b) for b in range(4) if strobe >> b & 1)


# COUNTER INCREMENT PORTS
# Bit positions follow rx_cnt_t, region_cnt_t and event_cnt_t. The PUPPI
# framer reports on its own event_cnt_t port.
RX_FIELDS = ["bx_mismatch", "truncated", "overlong", "missing", "framing", "discarded", "overflow"]
LINK_SOURCE = {
    "BX_MISMATCH": ("rx", "bx_mismatch"),
    "TRUNCATED": ("rx", "truncated"),
    "OVERLONG": ("rx", "overlong"),
    "MISSING": ("rx", "missing"),
    "FRAMING": ("rx", "framing"),
    "DISCARDED": ("rx", "discarded"),
    "OVERFLOW": ("rx", "overflow"),
    "ACCEPTED": ("region", "accepted"),
    "OUTSIDE": ("region", "outside"),
}
EVENT_SOURCE = {
    "EVENTS": "events",
    "FRAMES": "frame_written",
    "FRAMES_DROPPED": "frame_dropped",
    "LOCK_LOST": "lock_lost",
    "VERTEX_MISSING": "vertex_missing",
    "CAND_BUILT": "built",
    "CAND_SUPPRESSED": "suppressed",
    "CAND_TRUNCATED": "truncated",
    "CAND_EMITTED": "emitted",
}
PUP_EVENT_SOURCE = {
    "PUP_FRAMES": "frame_written",
    "PUP_FRAMES_DROPPED": "frame_dropped",
    "PUP_CAND_EMITTED": "emitted",
    "PUP_CAND_TRUNCATED": "truncated",
    "PUP_CAND_SUPPRESSED": "suppressed",
}
# Counters that count at a frame decision, on the main lane and on the PUPPI lane
MAIN_FRAME_COUNTERS = ["FRAMES", "FRAMES_DROPPED", "CAND_BUILT", "CAND_SUPPRESSED", "CAND_TRUNCATED", "CAND_EMITTED"]
EVENT_LAYOUT = [  # most significant first
    ("events", 1),
    ("lock_lost", 1),
    ("vertex_missing", 1),
    ("frame_written", 1),
    ("frame_dropped", 1),
    ("built", COUNT_WIDTH),
    ("suppressed", COUNT_WIDTH),
    ("truncated", COUNT_WIDTH),
    ("emitted", COUNT_WIDTH),
]


def unpack_fields(bits, layout):
    fields = {}
    shift = sum(width for _, width in layout)
    for name, width in layout:
        shift -= width
        fields[name] = bits >> shift & ((1 << width) - 1)
    return fields


def pack_fields(layout, **fields):
    bits = 0
    for name, width in layout:
        bits = bits << width | fields.get(name, 0)
    return bits


def unpack_event(bits):
    return unpack_fields(bits, EVENT_LAYOUT)


def pack_event(**fields):
    return pack_fields(EVENT_LAYOUT, **fields)


# halo_rx_cnt_t per side (minus at the bottom) and halo_cnt_t, most significant first
HALO_SIDES = ["MINUS", "PLUS"]
HALO_RX_LAYOUT = [("flagged", 1), ("discarded", 3)]
HALO_RX_WIDTH = sum(width for _, width in HALO_RX_LAYOUT)
HALO_LAYOUT = [("sent", 3), ("late", 3), ("stored_plus", 7), ("stored_minus", 7), ("lost_plus", 4), ("lost_minus", 4)]


# jet_cnt_t, most significant first, and the counter each field feeds
JET_CNT_LAYOUT = [("frame_written", 1), ("frame_dropped", 1), ("jets", 5), ("unclustered", 7), ("lost_seeds", 7)]
JET_SOURCE = {
    "JET_FRAMES": "frame_written",
    "JET_FRAMES_DROPPED": "frame_dropped",
    "JET_JETS": "jets",
    "JET_UNCLUSTERED": "unclustered",
    "JET_LOST_SEEDS": "lost_seeds",
}


def pack_jet(**fields):
    return pack_fields(JET_CNT_LAYOUT, **fields)


def jet_amounts(jet_bits):
    jet = unpack_fields(jet_bits, JET_CNT_LAYOUT)
    return {REG[name].offset: jet[source] for name, source in JET_SOURCE.items()}


def random_jet(rng, density):
    """A jet decision, written or dropped, with counts up to their port widths."""
    if rng.random() >= density:
        return 0
    outcome = rng.choice(["frame_written", "frame_dropped"])
    fields = {name: rng.randrange(1 << width) for name, width in JET_CNT_LAYOUT[2:]}
    return pack_jet(**{outcome: 1}, **fields)


# tau_cnt_t, most significant first, and the counter each field feeds
TAU_CNT_LAYOUT = [("frame_written", 1), ("frame_dropped", 1), ("taus", 4), ("isolated", 4), ("lost_seeds", 7)]
TAU_SOURCE = {
    "TAU_FRAMES": "frame_written",
    "TAU_FRAMES_DROPPED": "frame_dropped",
    "TAU_TAUS": "taus",
    "TAU_ISOLATED": "isolated",
    "TAU_LOST_SEEDS": "lost_seeds",
}


def pack_tau(**fields):
    return pack_fields(TAU_CNT_LAYOUT, **fields)


def tau_amounts(tau_bits):
    tau = unpack_fields(tau_bits, TAU_CNT_LAYOUT)
    return {REG[name].offset: tau[source] for name, source in TAU_SOURCE.items()}


def random_tau(rng, density):
    """A tau decision, written or dropped, with counts up to their port widths."""
    if rng.random() >= density:
        return 0
    outcome = rng.choice(["frame_written", "frame_dropped"])
    fields = {name: rng.randrange(1 << width) for name, width in TAU_CNT_LAYOUT[2:]}
    return pack_tau(**{outcome: 1}, **fields)


def halo_amounts(halo_rx_bits, halo_bits):
    """Increments of the halo counters, by the rules of the register map."""
    halo = unpack_fields(halo_bits, HALO_LAYOUT)
    amounts = {}
    for side, name in enumerate(HALO_SIDES):
        rx = unpack_fields(halo_rx_bits >> (HALO_RX_WIDTH * side), HALO_RX_LAYOUT)
        amounts[REG[f"HALO_{name}_FLAGGED"].offset] = rx["flagged"]
        amounts[REG[f"HALO_{name}_STORED"].offset] = halo[f"stored_{name.lower()}"]
        amounts[REG[f"HALO_{name}_DISCARDED"].offset] = rx["discarded"] + halo[f"lost_{name.lower()}"]
    amounts[REG["HALO_SENT"].offset] = halo["sent"]
    amounts[REG["HALO_LATE"].offset] = halo["late"]
    return amounts


def random_halo(rng, density):
    """Halo increments up to the widths of their ports."""
    rx = 0
    for side in range(len(HALO_SIDES)):
        fields = {name: rng.randrange(1 << width) for name, width in HALO_RX_LAYOUT if rng.random() < density}
        rx |= pack_fields(HALO_RX_LAYOUT, **fields) << (HALO_RX_WIDTH * side)
    fields = {name: rng.randrange(1 << width) for name, width in HALO_LAYOUT if rng.random() < density}
    return rx, pack_fields(HALO_LAYOUT, **fields)


# Ports to gpf_spy, most significant first, as spy_status_t, spy_ctrl_t, spy_access_t, spy_read_t
# and spy_cnt_t declare them
SPY_STATUS_LAYOUT = [
    ("play_bx", 12),
    ("play_bank", 1),
    ("play_source", 1),
    ("play_on", 1),
    ("bx", 12),
    ("dropped", 4),
    ("landed", 4),
    ("mode", 2),
    ("bank", 1),
    ("late", 1),
    ("aborted", 1),
    ("busy", 1),
    ("done", 1),
    ("marked", 1),
    ("armed", 1),
]
SPY_CTRL_LAYOUT = [
    ("arm", 1),
    ("stop", 1),
    ("mode", 2),
    ("bx", 12),
    ("mask", 20),
    ("play_enable", 1),
    ("play_bank", 1),
    ("play_rewrite", 1),
    ("play_bx", 12),
]
SPY_ACCESS_LAYOUT = [("read", 1), ("write", 1), ("buffer", 3), ("word", 7), ("half", 1), ("data", 32), ("flags", 3)]
SPY_READ_LAYOUT = [("valid", 1), ("data", 32), ("flags", 3)]
SPY_CNT_LAYOUT = [("captured", 1), ("played", 1), ("discarded", NUM_LINKS)]

# Status register fields and the spy_status_t field each one shows
CAPTURE_STATUS_SOURCE = {name: name for name in ["armed", "marked", "done", "busy", "aborted", "late", "bank"]}
CAPTURE_STATUS_SOURCE.update(mode="mode", landed="landed", dropped="dropped", bx="bx")
PLAYBACK_STATUS_SOURCE = {"on": "play_on", "source": "play_source", "bank": "play_bank", "bx": "play_bx"}


def status_word(reg_name, sources, status):
    word = 0
    for f in REG[reg_name].fields:
        word |= (status[sources[f.name]] & ((1 << f.width) - 1)) << f.lsb
    return word


def is_spy_data(address):
    return address & 0xFFC == REG["SPY_DATA"].offset


def spy_amounts(spy_bits):
    cnt = unpack_fields(spy_bits, SPY_CNT_LAYOUT)
    amounts = {REG["CAPTURES"].offset: cnt["captured"], REG["PLAY_CADENCES"].offset: cnt["played"]}
    for n in range(NUM_LINKS):
        amounts[REG[f"PLAY_DISCARDED[{n}]"].offset] = cnt["discarded"] >> n & 1
    return amounts


def random_spy_cnt(rng, density):
    width = sum(width for _, width in SPY_CNT_LAYOUT)
    return sum(1 << b for b in range(width) if rng.random() < density)


def unpack_increments(
    rx_bits, region_bits, event_bits, pup_event_bits, halo_rx_bits=0, halo_bits=0, jet_bits=0, tau_bits=0, spy_bits=0
):
    """Return the increment of every counter offset for one cycle."""
    amounts = {}
    for n in range(NUM_LINKS):
        rx_word = rx_bits >> (len(RX_FIELDS) * n) & ((1 << len(RX_FIELDS)) - 1)
        rx = {name: rx_word >> (len(RX_FIELDS) - 1 - i) & 1 for i, name in enumerate(RX_FIELDS)}
        region = {"accepted": region_bits >> (2 * n + 1) & 1, "outside": region_bits >> (2 * n) & 1}
        for name, (group, source) in LINK_SOURCE.items():
            amounts[REG[f"LINK{n}_{name}"].offset] = rx[source] if group == "rx" else region[source]
    event = unpack_event(event_bits)
    for name, source in EVENT_SOURCE.items():
        amounts[REG[name].offset] = event[source]
    pup_event = unpack_event(pup_event_bits)
    for name, source in PUP_EVENT_SOURCE.items():
        amounts[REG[name].offset] = pup_event[source]
    amounts[REG["APB_ERRORS"].offset] = 0
    amounts.update(halo_amounts(halo_rx_bits, halo_bits))
    amounts.update(jet_amounts(jet_bits))
    amounts.update(tau_amounts(tau_bits))
    amounts.update(spy_amounts(spy_bits))
    return amounts


def random_event(rng, density):
    """Every field of event_cnt_t, the ones the block must not read included."""
    event = 0
    for name, width in EVENT_LAYOUT:
        value = 0
        if rng.random() < density:
            value = rng.randrange(1, 1 << width)
        event = event << width | value
    return event


def random_increments(rng, density):
    rx = sum(1 << b for b in range(len(RX_FIELDS) * NUM_LINKS) if rng.random() < density)
    region = sum(1 << b for b in range(2 * NUM_LINKS) if rng.random() < density)
    return rx, region, random_event(rng, density), random_event(rng, density)


# REFERENCE MODEL
class RegisterModel:
    """Cycle model of the register block as the interface specification states it."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.out_of_reset = False
        self.access_cycles = 0  # earlier cycles of the running access phase, out of reset
        self.access_late = False  # that access phase was already running when reset was released
        self.hist_swap = False
        self.hist_widths = HIST_WIDTHS_RESET
        self.shadow = {r.offset: r.reset for r in SHADOW_REGS}
        self.pending = False
        self.busy = False
        self.commit_now = False
        self.in_flight = 0
        self.counters = {r.offset: 0 for r in COUNTER_REGS}
        self.spy = {offset: REG_AT[offset].reset & mask for offset, mask in SPY_RW.items()}
        self.spy_arm = 0  # strobes and access pulse expected in the next sampled cycle
        self.spy_stop = 0
        self.spy_pulse = None
        self.spy_accept = False  # SPY_DATA read decision of the running access phase

    @staticmethod
    def lookup(address):
        return REG_AT.get(address & 0xFFC)

    @property
    def spy_buffer(self):
        return self.spy[REG["SPY_ADDR"].offset] >> 8 & 7

    @property
    def spy_step(self):
        return self.spy[REG["SPY_ADDR"].offset] & (SPY_STEPS - 1)

    def late(self):
        """The running access phase was already under way when reset was released."""
        return not self.out_of_reset if self.access_cycles == 0 else self.access_late

    def waits(self, s):
        """Wait states of the access in sampled cycle s. An access phase that runs across the
        release of reset takes its request in the first cycle after it, so it waits one more.
        A SPY_DATA read refused at its request answers at once."""
        if not (s.psel and s.penable and not s.pwrite):
            return 0
        if in_window(s.paddr):
            return 2 + int(self.late())
        if is_spy_data(s.paddr) and self.spy_accept:
            return SPY_READ_WAITS + int(self.late())
        return 0

    def ready(self, s):
        if not self.out_of_reset:
            return False
        return not (s.psel and s.penable) or self.access_cycles >= self.waits(s)

    def hist_read(self, s):
        """The request to gpf_hist is seen in the first cycle of the two waits."""
        waits = self.waits(s) if in_window(s.paddr) else 0
        return bool(waits) and s.psel and s.penable and self.access_cycles == waits - 2

    def playback_on(self, s):
        """PLAYBACK_STATUS.ON: the ENABLE flop, or a cadence that gpf_spy has in flight."""
        return bool(self.spy[REG["PLAYBACK_CTRL"].offset] & 1 or s.spy_status["play_on"])

    def error(self, address, write, s):
        reg = self.lookup(address)
        if reg is None:
            return True
        if write and reg.access == "RO":
            return True
        if write and self.busy and (reg.access == "S" or reg.name == "COMMIT"):
            return True
        status = s.spy_status
        if reg.name == "SPY_DATA" and not write:
            return not self.spy_accept
        if reg.name == "SPY_DATA":
            return self.spy_buffer >= SPY_LINK_BUFFERS or self.playback_on(s) or bool(status["armed"])
        if reg.name == "SPY_ADDR" and write:
            merged = (self.spy[reg.offset] & ~byte_mask(s.pstrb)) | (s.pwdata & byte_mask(s.pstrb))
            return (merged >> 8 & 7) >= SPY_BUFFERS
        if reg.name == "CAPTURE_CTRL" and write:
            arm = s.pstrb & 1 and s.pwdata & 1
            abort = s.pstrb & 1 and s.pwdata >> 1 & 1
            return bool(arm and not abort and status["busy"])
        return False

    def spy_ctrl_bits(self):
        ctrl = self.spy[REG["CAPTURE_CTRL"].offset]
        play = self.spy[REG["PLAYBACK_CTRL"].offset]
        return pack_fields(
            SPY_CTRL_LAYOUT,
            arm=self.spy_arm,
            stop=self.spy_stop,
            mode=ctrl >> 4 & 3,
            bx=self.spy[REG["CAPTURE_BX"].offset],
            mask=self.spy[REG["CAPTURE_MASK"].offset],
            play_enable=play & 1,
            play_bank=play >> 1 & 1,
            play_rewrite=play >> 2 & 1,
            play_bx=self.spy[REG["PLAYBACK_BX"].offset],
        )

    def spy_place(self):
        step = self.spy_step
        return {"buffer": self.spy_buffer, "word": step >> 1, "half": step & 1}

    def spy_advance(self):
        offset = REG["SPY_ADDR"].offset
        self.spy[offset] = (self.spy[offset] & ~(SPY_STEPS - 1)) | (self.spy_step + 1) % SPY_STEPS

    def read(self, address, s):
        reg = self.lookup(address)
        if reg is None or reg.name in ("CTRL", "COMMIT", "HIST_CTRL"):
            return 0
        if reg.name == "CAPTURE_STATUS":
            return status_word(reg.name, CAPTURE_STATUS_SOURCE, s.spy_status)
        if reg.name == "PLAYBACK_STATUS":
            return status_word(reg.name, PLAYBACK_STATUS_SOURCE, {**s.spy_status, "play_on": int(self.playback_on(s))})
        if reg.name == "SPY_DATA":
            return s.spy_read["data"] if self.spy_accept else 0
        if reg.offset in self.spy:
            return self.spy[reg.offset]
        if reg.access == "S":
            return self.shadow[reg.offset]
        if reg.name == "STATUS":
            return s.locked | self.busy << 1 | self.pending << 2
        if reg.name == "EXPECTED_BX":
            return s.expected_bx & 0xFFF
        if reg.name == "HIST_WIDTHS":
            return self.hist_widths
        if reg.name == "HIST_STATUS":
            return (self.hist_swap | s.hist_pending) | s.frozen_widths << 16
        if reg.name == "HIST_EVENTS":
            return s.frozen_events
        if in_window(address):
            h, b = window_place(address)
            return self.bins[h][b]
        if reg.offset in self.counters:
            return self.counters[reg.offset]
        return reg.reset

    def cfg_bits(self):
        return settings_bits(CFG_LAYOUT, self.shadow)

    def pup_cfg_bits(self):
        return settings_bits(PUP_CFG_LAYOUT, self.shadow)

    def halo_cfg_bits(self):
        return settings_bits(HALO_CFG_LAYOUT, self.shadow)

    def jet_cfg_bits(self):
        return settings_bits(JET_CFG_LAYOUT, self.shadow)

    def tau_cfg_bits(self):
        return settings_bits(TAU_CFG_LAYOUT, self.shadow)

    def step(self, s, stats):
        """Advance over the rising edge that ends the sampled cycle s."""
        amounts = unpack_increments(
            s.rx, s.region, s.event, s.pup_event, s.halo_rx, s.halo, s.jet, s.tau, s.spy_cnt
        )
        clear = False
        commit = False
        swap = False
        ready = self.ready(s)
        arm = stop = 0
        pulse = None
        on = self.playback_on(s)  # before this cycle's write of PLAYBACK_CTRL

        # A SPY_DATA read is decided where its request is taken: in the setup phase, or in the
        # first cycle after reset of an access phase under way. Its buffer read follows in the
        # first access cycle after that, a0.
        request = s.psel and (not s.penable or (self.access_cycles == 0 and not self.out_of_reset))
        first = s.psel and s.penable and self.out_of_reset and self.access_cycles == int(self.late())
        spy_read = s.psel and s.penable and not s.pwrite and is_spy_data(s.paddr)
        if spy_read and first and self.spy_accept and not ready:
            pulse = {"read": 1, "write": 0, **self.spy_place(), "flags": self.spy[REG["SPY_FLAGS"].offset]}

        if s.psel and s.penable and ready:
            reg = self.lookup(s.paddr)
            if self.error(s.paddr, s.pwrite, s):
                amounts[REG["APB_ERRORS"].offset] = 1
            elif reg.name == "SPY_DATA" and s.pwrite:
                flags = self.spy[REG["SPY_FLAGS"].offset]
                pulse = {"read": 0, "write": 1, **self.spy_place(), "data": s.pwdata, "flags": flags}
                self.spy_advance()
            elif reg.name == "SPY_DATA":
                if self.spy_buffer < SPY_LINK_BUFFERS and self.spy_step % 2 == 0:
                    self.spy[REG["SPY_FLAGS"].offset] = s.spy_read["flags"]
                self.spy_advance()
            elif s.pwrite and reg.offset in self.spy:
                keep = byte_mask(s.pstrb)
                merged = (self.spy[reg.offset] & ~keep) | (s.pwdata & keep)
                self.spy[reg.offset] = merged & SPY_RW[reg.offset]
                if reg.name == "CAPTURE_CTRL" and s.pstrb & 1:
                    stop = s.pwdata >> 1 & 1
                    arm = s.pwdata & 1 & ~stop
            elif s.pwrite and reg.access == "S":
                keep = byte_mask(s.pstrb)
                merged = (self.shadow[reg.offset] & ~keep) | (s.pwdata & keep)
                self.shadow[reg.offset] = merged & reg.mask
            elif s.pwrite and reg.name == "CTRL":
                clear = bool(s.pstrb & 1 and s.pwdata & 1)
            elif s.pwrite and reg.name == "COMMIT":
                commit = bool(s.pstrb & 1 and s.pwdata & 1)
            elif s.pwrite and reg.name == "HIST_CTRL":
                swap = bool(s.pstrb & 1 and s.pwdata & 1)
            elif s.pwrite and reg.name == "HIST_WIDTHS":
                keep = byte_mask(s.pstrb)
                self.hist_widths = ((self.hist_widths & ~keep) | (s.pwdata & keep)) & reg.mask
        self.hist_swap = swap
        self.spy_arm, self.spy_stop, self.spy_pulse = arm, stop, pulse
        if request:
            link = self.spy_buffer < SPY_LINK_BUFFERS
            self.spy_accept = not (link and on)
        if s.psel and s.penable and not ready:
            if self.access_cycles == 0:
                self.access_late = not self.out_of_reset
            self.access_cycles += 1
        else:
            self.access_cycles = 0
            self.access_late = False

        now = self.pending and self.in_flight == 0 and not s.evt_start and not s.commit_take
        if s.commit_take:
            self.pending = False
        if s.frame_done and s.frame_commit:
            self.busy = False
        if now:
            self.pending = False
            self.busy = False
        if commit:
            self.pending = True
            self.busy = True
        self.commit_now = now
        self.in_flight += s.evt_start - s.frame_done

        for offset, amount in amounts.items():
            if amount and not clear and self.counters[offset] + amount > COUNTER_MAX:
                stats["saturated_increments"] += 1
            if clear:
                self.counters[offset] = amount
            else:
                self.counters[offset] = min(COUNTER_MAX, self.counters[offset] + amount)
        if clear:
            stats["clears"] += 1
            stats["clear_collisions"] += sum(1 for a in amounts.values() if a)
            main = any(amounts[REG[name].offset] for name in MAIN_FRAME_COUNTERS)
            pup = any(amounts[REG[name].offset] for name in PUP_EVENT_SOURCE)
            stats["clear_meets_both_lanes"] += int(main and pup)
            stats["clear_meets_jet"] += int(any(amounts[REG[name].offset] for name in JET_COUNTERS))
            stats["clear_meets_tau"] += int(any(amounts[REG[name].offset] for name in TAU_COUNTERS))
            stats["clear_meets_spy"] += int(any(amounts[REG[name].offset] for name in SPY_COUNTERS))
        stats["saturated"] += sum(1 for c in self.counters.values() if c == COUNTER_MAX)
        self.out_of_reset = True


# TESTBENCH
def value_of(signal):
    value = signal.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


@dataclass
class Sample:
    psel: int
    penable: int
    pwrite: int
    paddr: int
    pwdata: int
    pstrb: int
    commit_take: int
    evt_start: int
    frame_done: int
    frame_commit: int
    locked: int
    expected_bx: int
    rx: int
    region: int
    event: int
    pup_event: int
    halo_rx: int
    halo: int
    jet: int
    tau: int
    hist_pending: int
    frozen_widths: int
    frozen_events: int
    spy_status: dict
    spy_read: dict
    spy_cnt: int


class Scoreboard:
    """Compares every output of the block with the model once per cycle."""

    def __init__(self, dut, model):
        self.dut = dut
        self.model = model
        self.stats = Counter()
        self.default_cfg = RegisterModel().cfg_bits()
        self.default_pup_cfg = RegisterModel().pup_cfg_bits()
        self.default_halo_cfg = RegisterModel().halo_cfg_bits()
        self.default_jet_cfg = RegisterModel().jet_cfg_bits()
        self.default_tau_cfg = RegisterModel().tau_cfg_bits()
        assert len(dut.halo_cfg_o) == len(HALO_CFG_LAYOUT), "halo_cfg_t width"
        assert len(dut.halo_cnt_i) == sum(width for _, width in HALO_LAYOUT), "halo_cnt_t width"
        assert len(dut.halo_rx_cnt_i) == 2 * HALO_RX_WIDTH, "halo_rx_cnt_t width"
        assert len(dut.cfg_o) == sum(field_of(r, f).width for r, f in CFG_LAYOUT), "cfg_t width"
        assert len(dut.pup_cfg_o) == sum(field_of(r, f).width for r, f in PUP_CFG_LAYOUT), "pup_cfg_t width"
        assert len(dut.pup_event_cnt_i) == sum(width for _, width in EVENT_LAYOUT), "event_cnt_t width"
        assert len(dut.jet_cfg_o) == sum(field_of(r, f).width for r, f in JET_CFG_LAYOUT), "jet_cfg_t width"
        assert len(dut.jet_cnt_i) == sum(width for _, width in JET_CNT_LAYOUT), "jet_cnt_t width"
        assert len(dut.tau_cfg_o) == sum(field_of(r, f).width for r, f in TAU_CFG_LAYOUT), "tau_cfg_t width"
        assert len(dut.tau_cnt_i) == sum(width for _, width in TAU_CNT_LAYOUT), "tau_cnt_t width"
        for port, layout in [
            (dut.spy_status_i, SPY_STATUS_LAYOUT),
            (dut.spy_ctrl_o, SPY_CTRL_LAYOUT),
            (dut.spy_access_o, SPY_ACCESS_LAYOUT),
            (dut.spy_read_i, SPY_READ_LAYOUT),
            (dut.spy_cnt_i, SPY_CNT_LAYOUT),
        ]:
            assert len(port) == sum(width for _, width in layout), f"{port._name} width"
        self.default_spy_ctrl = RegisterModel().spy_ctrl_bits()

    def sample(self):
        d = self.dut
        return Sample(
            psel=value_of(d.psel_i),
            penable=value_of(d.penable_i),
            pwrite=value_of(d.pwrite_i),
            paddr=value_of(d.paddr_i),
            pwdata=value_of(d.pwdata_i),
            pstrb=value_of(d.pstrb_i),
            commit_take=value_of(d.commit_take_i),
            evt_start=value_of(d.evt_start_i),
            frame_done=value_of(d.frame_done_i),
            frame_commit=value_of(d.frame_commit_i),
            locked=value_of(d.locked_i),
            expected_bx=value_of(d.expected_bx_i),
            rx=value_of(d.rx_cnt_i),
            region=value_of(d.region_cnt_i),
            event=value_of(d.event_cnt_i),
            pup_event=value_of(d.pup_event_cnt_i),
            halo_rx=value_of(d.halo_rx_cnt_i),
            halo=value_of(d.halo_cnt_i),
            jet=value_of(d.jet_cnt_i),
            tau=value_of(d.tau_cnt_i),
            hist_pending=value_of(d.hist_pending_i),
            frozen_widths=value_of(d.hist_frozen_widths_i),
            frozen_events=value_of(d.hist_frozen_events_i),
            spy_status=unpack_fields(value_of(d.spy_status_i), SPY_STATUS_LAYOUT),
            spy_read=unpack_fields(value_of(d.spy_read_i), SPY_READ_LAYOUT),
            spy_cnt=value_of(d.spy_cnt_i),
        )

    def expect(self, what, actual, expected):
        assert actual == expected, f"{what}: got 0x{actual:x}, expected 0x{expected:x}"

    async def run(self):
        d, m = self.dut, self.model
        reset_run = 0
        while True:
            await FallingEdge(d.clk_i)
            await ReadOnly()
            self.stats["cycles"] += 1
            if not value_of(d.rst_ni):
                m.reset()
                self.stats["reset_cycles"] += 1
                reset_run += 1
                self.expect("pready_o in reset", value_of(d.pready_o), 0)
                self.expect("commit_pending_o in reset", value_of(d.commit_pending_o), 0)
                self.expect("hist_swap_o in reset", value_of(d.hist_swap_o), 0)
                self.expect("hist_widths_o in reset", value_of(d.hist_widths_o), HIST_WIDTHS_RESET)
                self.expect("hist_read_o in reset", value_of(d.hist_read_o), 0)
                access = unpack_fields(value_of(d.spy_access_o), SPY_ACCESS_LAYOUT)
                self.expect("spy_access_o write pulse in reset", access["write"], 0)

                # Cleared at the first rising edge with rst_ni low, which lies
                # before the second sample of a reset.
                if reset_run >= 2:
                    self.expect("commit_now_o in reset", value_of(d.commit_now_o), 0)
                    self.expect("cfg_o in reset", value_of(d.cfg_o), self.default_cfg)
                    self.expect("pup_cfg_o in reset", value_of(d.pup_cfg_o), self.default_pup_cfg)
                    self.expect("halo_cfg_o in reset", value_of(d.halo_cfg_o), self.default_halo_cfg)
                    self.expect("jet_cfg_o in reset", value_of(d.jet_cfg_o), self.default_jet_cfg)
                    self.expect("tau_cfg_o in reset", value_of(d.tau_cfg_o), self.default_tau_cfg)
                    self.expect("spy_ctrl_o in reset", value_of(d.spy_ctrl_o), self.default_spy_ctrl)
                    self.expect("spy_access_o read pulse in reset", access["read"], 0)
                continue
            reset_run = 0

            s = self.sample()
            ready = m.ready(s)
            self.expect("pready_o", value_of(d.pready_o), int(ready))
            self.expect("hist_swap_o", value_of(d.hist_swap_o), int(m.hist_swap))
            self.expect("hist_widths_o", value_of(d.hist_widths_o), m.hist_widths)
            hist_read = m.hist_read(s)
            self.expect("hist_read_o", value_of(d.hist_read_o), int(hist_read))
            if hist_read:
                h, b = window_place(s.paddr)
                self.expect("hist_read_hist_o", value_of(d.hist_read_hist_o), h)
                self.expect("hist_read_bin_o", value_of(d.hist_read_bin_o), b)
                self.stats["hist_reads"] += 1
                self.stats["late_hist_reads"] += int(m.access_late)
            self.stats["swaps"] += int(m.hist_swap)
            self.expect("commit_pending_o", value_of(d.commit_pending_o), int(m.pending))
            self.expect("commit_now_o", value_of(d.commit_now_o), int(m.commit_now))
            self.expect("cfg_o", value_of(d.cfg_o), m.cfg_bits())
            self.expect("pup_cfg_o", value_of(d.pup_cfg_o), m.pup_cfg_bits())
            self.expect("halo_cfg_o", value_of(d.halo_cfg_o), m.halo_cfg_bits())
            self.expect("jet_cfg_o", value_of(d.jet_cfg_o), m.jet_cfg_bits())
            self.expect("tau_cfg_o", value_of(d.tau_cfg_o), m.tau_cfg_bits())
            self.stats["commit_now"] += int(m.commit_now)
            self.check_spy(s)

            if s.psel and s.penable:
                if ready:
                    where = f"{'write' if s.pwrite else 'read'} 0x{s.paddr:03x}"
                    error = m.error(s.paddr, s.pwrite, s)
                    self.expect(f"pslverr_o on {where}", value_of(d.pslverr_o), int(error))
                    self.stats["accesses"] += 1
                    self.stats["errors"] += int(error)
                    if not s.pwrite:
                        expected = m.read(s.paddr, s)
                        self.expect(f"prdata_o on {where}", value_of(d.prdata_o), expected)
                        self.stats["reads"] += 1
                        self.stats["window_reads"] += int(in_window(s.paddr))
                    if is_spy_data(s.paddr):
                        kind = "spy_data_reads" if not s.pwrite else "spy_data_writes"
                        self.stats[kind if not error else kind.replace("data", "refused")] += 1
                        self.stats["late_spy_reads"] += int(not s.pwrite and not error and m.access_late)
                else:
                    self.stats["waited_accesses"] += 1
            m.step(s, self.stats)

    def check_spy(self, s):
        d, m = self.dut, self.model
        self.expect("spy_ctrl_o", value_of(d.spy_ctrl_o), m.spy_ctrl_bits())
        self.stats["spy_arms"] += m.spy_arm
        self.stats["spy_stops"] += m.spy_stop
        access = unpack_fields(value_of(d.spy_access_o), SPY_ACCESS_LAYOUT)
        pulse = m.spy_pulse or {"read": 0, "write": 0}
        for name, value in pulse.items():
            self.expect(f"spy_access_o.{name}", access[name], value)
        if m.spy_pulse:
            self.stats["spy_pulses"] += 1
        # gpf_spy answers exactly in the sixth access cycle, as the stand-in plays it
        waits = m.waits(s)
        last = s.psel and s.penable and is_spy_data(s.paddr) and waits > 0 and m.access_cycles == waits
        self.expect("spy_read_i.valid", s.spy_read["valid"], int(bool(last)))


async def arm_reset(dut):
    """Give the testbench top its first reset edge before the clock starts."""
    dut.rst_ni.value = 1
    await Timer(1, "ns")
    dut.rst_ni.value = 0
    await Timer(1, "ns")


class Bench:
    def __init__(self, dut, cycles):
        self.dut = dut
        self.rng = random.Random(0x6F1)
        self.halo_rng = random.Random(0x4A1)  # apart, so the other draws keep their sequence
        self.jet_rng = random.Random(0x1E7)
        self.tau_rng = random.Random(0x7A0)
        self.spy_rng = random.Random(0x5B7)
        self.spy_status = {name: 0 for name, _ in SPY_STATUS_LAYOUT}
        self.spy_returned = []  # (data, flags) of every answer of the gpf_spy stand-in
        dut.rst_ni.value = 0
        for name in (
            "commit_take_i",
            "evt_start_i",
            "frame_done_i",
            "frame_commit_i",
            "locked_i",
            "expected_bx_i",
            "rx_cnt_i",
            "region_cnt_i",
            "event_cnt_i",
            "pup_event_cnt_i",
            "halo_rx_cnt_i",
            "halo_cnt_i",
            "jet_cnt_i",
            "tau_cnt_i",
            "hist_read_data_i",
            "hist_pending_i",
            "hist_frozen_events_i",
            "spy_status_i",
            "spy_read_i",
            "spy_cnt_i",
        ):
            getattr(dut, name).value = 0
        dut.hist_frozen_widths_i.value = HIST_WIDTHS_RESET
        bus = ApbBus(
            dut,
            None,
            signals={
                "psel": "psel_i",
                "pwrite": "pwrite_i",
                "paddr": "paddr_i",
                "pwdata": "pwdata_i",
                "pready": "pready_o",
                "prdata": "prdata_o",
            },
            optional_signals={
                "penable": "penable_i",
                "pstrb": "pstrb_i",
                "pprot": "pprot_i",
                "pslverr": "pslverr_o",
            },
        )
        self.apb = ApbMaster(bus, dut.clk_i, seednum=1)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)
        self.model = RegisterModel()
        self.scoreboard = Scoreboard(dut, self.model)
        self.cycles = cycles

        # Frozen bank of the gpf_hist stand-in, empty as after reset
        self.bins = [[0] * HIST_BINS for _ in range(NUM_HIST)]
        self.model.bins = self.bins
        self.noise_rng = random.Random(0x415)

    async def start(self):
        await arm_reset(self.dut)
        start_clock(self.dut.clk_i)
        cocotb.start_soon(watchdog(self.dut.clk_i, self.cycles))

        # Reset held from time zero has no edge, so the flops take it at the first clock edge
        await RisingEdge(self.dut.clk_i)
        cocotb.start_soon(self.scoreboard.run())
        cocotb.start_soon(self.hist_standin())
        cocotb.start_soon(self.spy_standin())
        await self.reset(4)

    async def hist_standin(self):
        """Play gpf_hist: the bin asked for in the hist_read_o cycle comes from a flop two cycles
        later. In every other cycle hist_read_data_i carries noise."""
        dut = self.dut
        request = None
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            seen = None
            if value_of(dut.hist_read_o):
                seen = (value_of(dut.hist_read_hist_o), value_of(dut.hist_read_bin_o))
            await RisingEdge(dut.clk_i)
            if request is None:
                dut.hist_read_data_i.value = self.noise_rng.getrandbits(32)
            else:
                dut.hist_read_data_i.value = self.bins[request[0]][request[1]]
            request = seen

    async def spy_standin(self):
        """Play gpf_spy's read port: the read pulse of cycle a1 is answered with valid high in a5,
        with fresh random data and flags. In every other cycle valid is low and the data noise."""
        dut = self.dut
        rng = random.Random(0x5C1)
        countdown = []
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            live = value_of(dut.rst_ni) == 1
            pulse = live and unpack_fields(value_of(dut.spy_access_o), SPY_ACCESS_LAYOUT)["read"]
            await RisingEdge(dut.clk_i)
            countdown = [c - 1 for c in countdown] if live else []
            if pulse:
                countdown.append(SPY_READ_WAITS - 2)
            data, flags = rng.getrandbits(32), rng.getrandbits(3)
            if 0 in countdown:
                countdown.remove(0)
                self.spy_returned.append((data, flags))
                dut.spy_read_i.value = pack_fields(SPY_READ_LAYOUT, valid=1, data=data, flags=flags)
            else:
                dut.spy_read_i.value = pack_fields(SPY_READ_LAYOUT, data=data, flags=flags)

    def set_spy_status(self, **fields):
        """Change the gpf_spy status fields named, keeping the others. Call after a rising edge."""
        self.spy_status.update(fields)
        self.dut.spy_status_i.value = pack_fields(SPY_STATUS_LAYOUT, **self.spy_status)

    async def fill_bins(self, rng):
        """New frozen bank content, changed in place so the model sees it too. Call between accesses.

        A read returns in the falling-edge step where the scoreboard still checks it, so the
        content changes only after the next rising edge."""
        await RisingEdge(self.dut.clk_i)
        for h in range(NUM_HIST):
            for b in range(HIST_BINS):
                self.bins[h][b] = rng.choice([0, COUNTER_MAX, rng.getrandbits(32)])

    async def reset(self, cycles):
        """Assert reset asynchronously after a rising edge and release it synchronously."""
        clk = self.dut.clk_i
        await RisingEdge(clk)
        await Timer(500, "ps")
        self.dut.rst_ni.value = 0
        for _ in range(cycles):
            await RisingEdge(clk)
        self.dut.rst_ni.value = 1

    async def pulse(self, **inputs):
        """Drive inputs for exactly one cycle, starting at the next rising edge."""
        await RisingEdge(self.dut.clk_i)
        for name, value in inputs.items():
            getattr(self.dut, name).value = value
        await RisingEdge(self.dut.clk_i)
        for name in inputs:
            getattr(self.dut, name).value = 0

    async def idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)

    async def take_token(self, **expected):
        """Take the commit token, check the settings outputs in that cycle and start the token's event."""
        dut = self.dut
        await RisingEdge(dut.clk_i)
        dut.commit_take_i.value = 1
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        for port, value in expected.items():
            assert value_of(getattr(dut, port)) == value, f"{port} at the token"
        await RisingEdge(dut.clk_i)
        dut.commit_take_i.value = 0
        dut.evt_start_i.value = 1
        await RisingEdge(dut.clk_i)
        dut.evt_start_i.value = 0

    async def commit_now(self):
        """Write COMMIT with nothing in flight and return in the read-only phase of the commit_now_o pulse."""
        dut = self.dut
        await self.write("COMMIT", 1)
        for _ in range(4):
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if value_of(dut.commit_now_o):
                break
        assert value_of(dut.commit_now_o) == 1, "commit_now_o with nothing in flight"

    async def read(self, name_or_address):
        address = REG[name_or_address].offset if isinstance(name_or_address, str) else name_or_address
        return await self.apb.read(address, error_expected=self.model.lookup(address) is None)

    async def write(self, name_or_address, data, strobe=0xF, error=False):
        address = REG[name_or_address].offset if isinstance(name_or_address, str) else name_or_address
        await self.apb.write(address, data, strb=strobe, error_expected=error)

    async def finish(self, **minimum):
        # The scoreboard checks the last access at the falling edge after it returned
        await RisingEdge(self.dut.clk_i)
        stats = self.scoreboard.stats
        self.dut._log.info("scoreboard: %s", dict(stats))
        for key, value in minimum.items():
            assert stats[key] >= value, f"scoreboard saw {stats[key]} {key}, expected at least {value}"


async def drive_increments(bench, density, stop):
    dut = bench.dut
    while not stop["now"]:
        await RisingEdge(dut.clk_i)
        rx, region, event, pup_event = random_increments(bench.rng, density)
        dut.rx_cnt_i.value = rx
        dut.region_cnt_i.value = region
        dut.event_cnt_i.value = event
        dut.pup_event_cnt_i.value = pup_event
        dut.halo_rx_cnt_i.value, dut.halo_cnt_i.value = random_halo(bench.halo_rng, density)
        dut.jet_cnt_i.value = random_jet(bench.jet_rng, density)
        dut.tau_cnt_i.value = random_tau(bench.tau_rng, density)
        dut.spy_cnt_i.value = random_spy_cnt(bench.spy_rng, density)
        if bench.rng.random() < 0.05:
            dut.locked_i.value = bench.rng.getrandbits(1)
            dut.expected_bx_i.value = bench.rng.randrange(3564)
    dut.rx_cnt_i.value = 0
    dut.region_cnt_i.value = 0
    dut.event_cnt_i.value = 0
    dut.pup_event_cnt_i.value = 0
    dut.halo_rx_cnt_i.value = 0
    dut.halo_cnt_i.value = 0
    dut.jet_cnt_i.value = 0
    dut.tau_cnt_i.value = 0
    dut.spy_cnt_i.value = 0


async def saturate(bench, names, counters, margin, reads, address):
    """Preset counters near the top through the hierarchy, then read under dense increments until all saturate."""
    # Preset between two cycles, so the model and the counters start from the same value
    await RisingEdge(bench.dut.clk_i)
    for k, name in enumerate(names):
        value = COUNTER_MAX - margin(name)
        counters[k].u_counter.count_q.value = value
        bench.model.counters[REG[name].offset] = value

    stop = {"now": False}
    task = cocotb.start_soon(drive_increments(bench, 0.9, stop))
    for _ in range(reads):
        await bench.read(address())
    stop["now"] = True
    await task
    await bench.idle(2)
    for name in names:
        assert await bench.read(name) == COUNTER_MAX, f"{name} did not saturate"


async def trace_accesses(bench, accesses, after=3, noise=None):
    """Drive APB accesses back to back by hand and record the outputs in every cycle.

    Each access is (address, write, data, strobe). The record of a cycle names its access and
    phase, and the cycles after the last access are recorded as idle. With noise, a
    random.Random, a read drives a new pwdata_i in every cycle, which APB allows.
    """
    dut = bench.dut
    clk = dut.clk_i
    trace = []

    def record(index, phase):
        trace.append(
            {
                "index": index,
                "phase": phase,
                "pready": value_of(dut.pready_o),
                "pslverr": value_of(dut.pslverr_o),
                "prdata": value_of(dut.prdata_o),
                "pwdata": value_of(dut.pwdata_i),
                "swap": value_of(dut.hist_swap_o),
                "hist_read": value_of(dut.hist_read_o),
                "hist": value_of(dut.hist_read_hist_o),
                "bin": value_of(dut.hist_read_bin_o),
                "read_data": value_of(dut.u_regs.read_data),
                "spy_ctrl": unpack_fields(value_of(dut.spy_ctrl_o), SPY_CTRL_LAYOUT),
                "spy_access": unpack_fields(value_of(dut.spy_access_o), SPY_ACCESS_LAYOUT),
                "spy_valid": unpack_fields(value_of(dut.spy_read_i), SPY_READ_LAYOUT)["valid"],
            }
        )

    await RisingEdge(clk)
    for index, (address, write, data, strobe) in enumerate(accesses):
        wdata = data if write or noise is None else noise.getrandbits(32)
        dut.psel_i.value = 1
        dut.penable_i.value = 0
        dut.pwrite_i.value = int(write)
        dut.paddr_i.value = address
        dut.pwdata_i.value = wdata
        dut.pstrb_i.value = strobe
        await FallingEdge(clk)
        await ReadOnly()
        record(index, "setup")
        await RisingEdge(clk)
        dut.penable_i.value = 1
        for cycle in range(10):
            if cycle:
                await RisingEdge(clk)
            if noise is not None and not write:
                wdata ^= noise.getrandbits(32) | 1
                dut.pwdata_i.value = wdata
            await FallingEdge(clk)
            await ReadOnly()
            record(index, "access")
            if trace[-1]["pready"]:
                break
        assert trace[-1]["pready"], f"access {index} at 0x{address:03x} still waits after 10 cycles"
        await RisingEdge(clk)
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    dut.pwrite_i.value = 0
    for _ in range(after):
        await FallingEdge(clk)
        await ReadOnly()
        record(len(accesses), "idle")
    await RisingEdge(clk)
    return trace


def access_cycles(trace, index):
    return [t for t in trace if t["index"] == index and t["phase"] == "access"]


# TESTS
@cocotb.test()
async def reset_values(dut):
    bench = Bench(dut, 2_000)
    await bench.start()
    for reg in REGISTERS + WINDOW:
        value = await bench.read(reg.offset)
        # Buffer words are not reset, so SPY_DATA returns what the gpf_spy stand-in gave
        expected = bench.spy_returned[-1][0] if reg.name == "SPY_DATA" else reg.reset
        assert value == expected, f"{reg.name} reset value 0x{value:08x}, expected 0x{expected:08x}"
    assert await bench.read("ID") == 0x47504643
    assert await bench.read("VERSION") == 0x00010600
    assert await bench.read("CAPTURE_CTRL") == 0x10, "MODE resets to 1"
    assert await bench.read("CAPTURE_MASK") == 0xFFFFF
    assert value_of(dut.hist_widths_o) == 0x6A01
    await bench.finish(reads=len(REGISTERS) + len(WINDOW) + 4, window_reads=len(WINDOW), spy_data_reads=1)


@cocotb.test()
async def shadow_write_read(dut):
    bench = Bench(dut, 20_000)
    await bench.start()
    rng = bench.rng

    # Every shadow register, full words then random strobes
    for reg in SHADOW_REGS:
        await bench.write(reg.offset, WORD_MASK)
        assert await bench.read(reg.offset) == reg.mask, reg.name
        await bench.write(reg.offset, 0)
        assert await bench.read(reg.offset) == 0, reg.name
    for _ in range(600):
        reg = rng.choice(SHADOW_REGS)
        before = bench.model.shadow[reg.offset]
        data = rng.getrandbits(32)
        strobe = rng.randrange(16)
        await bench.write(reg.offset | rng.randrange(4), data, strobe)
        keep = byte_mask(strobe)
        expected = ((before & ~keep) | (data & keep)) & reg.mask
        assert await bench.read(reg.offset) == expected, reg.name
    await bench.finish(reads=600 + 2 * len(SHADOW_REGS), accesses=1200 + 4 * len(SHADOW_REGS))


@cocotb.test()
async def access_errors(dut):
    bench = Bench(dut, 20_000)
    await bench.start()
    rng = bench.rng
    errors = 0

    # Read-only registers refuse writes and keep their value
    for reg in [r for r in REGISTERS if r.access == "RO"]:
        await bench.write(reg.offset, rng.getrandbits(32), rng.randrange(16), error=True)
        errors += 1
    for reg in [r for r in REGISTERS if r.access == "RO" and r not in COUNTER_REGS]:
        assert await bench.read(reg.offset) == reg.reset, reg.name

    # The histogram window refuses writes
    for reg in WINDOW:
        await bench.write(reg.offset | rng.randrange(4), rng.getrandbits(32), rng.randrange(16), error=True)
        errors += 1

    # Unmapped words read zero with an error and ignore writes
    for address in UNMAPPED:
        value = await bench.apb.read(address, error_expected=True)
        assert value == 0, f"unmapped 0x{address:03x} read 0x{value:x}"
        await bench.write(address, rng.getrandbits(32), rng.randrange(16), error=True)
        errors += 2

    # Protection attributes are ignored
    await bench.apb.write(REG["RES_K"].offset, 0x5A, prot=7)
    assert await bench.apb.read(REG["RES_K"].offset, prot=0) == 0x5A

    count = await bench.read("APB_ERRORS")
    assert count == errors, f"APB_ERRORS {count}, expected {errors}"
    await bench.finish(errors=errors)


@cocotb.test()
async def commit_with_events(dut):
    bench = Bench(dut, 2_000)
    await bench.start()

    # One event in flight, then a commit
    await bench.pulse(evt_start_i=1)
    await bench.write("REGION_CENTER", 0x0123_0456)
    await bench.write("COMMIT", 1)
    assert await bench.read("STATUS") == STATUS_BUSY | STATUS_PENDING

    # Shadow and COMMIT writes are refused while busy, CTRL and reads are not
    await bench.write("REGION_CENTER", 0x0000_0001, error=True)
    await bench.write("HAD_RES[3]", 0x1234, error=True)
    await bench.write("COMMIT", 1, error=True)
    await bench.write("COMMIT", 0, error=True)
    await bench.write("CTRL", 0)
    assert await bench.read("REGION_CENTER") == 0x0123_0456

    # The next event takes the token
    await bench.pulse(commit_take_i=1)
    await bench.pulse(evt_start_i=1)
    assert await bench.read("STATUS") == STATUS_BUSY

    # The earlier frame leaves, then the token's frame
    await bench.pulse(frame_done_i=1)
    assert await bench.read("STATUS") == STATUS_BUSY
    await bench.write("THR_HADRON", 9, error=True)
    await bench.pulse(frame_done_i=1, frame_commit_i=1)
    assert await bench.read("STATUS") == 0

    await bench.write("REGION_CENTER", 0x0000_0002)
    assert await bench.read("REGION_CENTER") == 0x0000_0002
    assert await bench.read("APB_ERRORS") == 5
    await bench.finish(commit_now=0, errors=5)
    assert bench.scoreboard.stats["commit_now"] == 0, "commit_now_o pulsed while an event was in flight"


@cocotb.test()
async def commit_immediate(dut):
    bench = Bench(dut, 2_000)
    await bench.start()
    clk = dut.clk_i

    await bench.write("DZ_CUT23", 0x0033_0022)
    await bench.write("COMMIT", 1)
    await RisingEdge(clk)
    await ReadOnly()
    assert value_of(dut.commit_pending_o) == 1, "pending in the cycle after the COMMIT access"
    assert value_of(dut.commit_now_o) == 0
    await RisingEdge(clk)
    await ReadOnly()
    assert value_of(dut.commit_now_o) == 1, "commit_now_o with nothing in flight"
    assert value_of(dut.commit_pending_o) == 0
    await RisingEdge(clk)
    await ReadOnly()
    assert value_of(dut.commit_now_o) == 0, "commit_now_o is a single pulse"
    assert await bench.read("STATUS") == 0

    # Writes are accepted again at once
    await bench.write("DZ_CUT23", 0x0011_0044)
    assert await bench.read("DZ_CUT23") == 0x0011_0044
    await bench.finish(commit_now=1)
    assert bench.scoreboard.stats["commit_now"] == 1


@cocotb.test()
async def commit_deferred(dut):
    """A take or an event start in the first pending cycle defers the commit."""
    bench = Bench(dut, 3_000)
    await bench.start()
    clk = dut.clk_i

    # The cadence takes the token in the first pending cycle
    await bench.write("COMMIT", 1)
    await RisingEdge(clk)
    dut.commit_take_i.value = 1
    await RisingEdge(clk)
    dut.commit_take_i.value = 0
    dut.evt_start_i.value = 1
    await RisingEdge(clk)
    dut.evt_start_i.value = 0
    assert await bench.read("STATUS") == STATUS_BUSY
    await bench.pulse(frame_done_i=1, frame_commit_i=1)
    assert await bench.read("STATUS") == 0
    assert bench.scoreboard.stats["commit_now"] == 0

    # An event starts in the first pending cycle without the token
    await bench.write("COMMIT", 1)
    await RisingEdge(clk)
    dut.evt_start_i.value = 1
    await RisingEdge(clk)
    dut.evt_start_i.value = 0
    assert await bench.read("STATUS") == STATUS_BUSY | STATUS_PENDING
    assert bench.scoreboard.stats["commit_now"] == 0

    # That event ends without a frame carrying the token, so the commit applies then
    await bench.pulse(frame_done_i=1)
    await bench.idle(2)
    assert bench.scoreboard.stats["commit_now"] == 1
    assert await bench.read("STATUS") == 0
    await bench.finish(commit_now=1)


@cocotb.test()
async def counters(dut):
    bench = Bench(dut, 30_000)
    await bench.start()
    rng = bench.rng
    stop = {"now": False}
    task = cocotb.start_soon(drive_increments(bench, 0.5, stop))

    for _ in range(2_000):
        choice = rng.random()
        if choice < 0.05:
            await bench.write("CTRL", 1)
        elif choice < 0.08:
            # No clear without bit 0 written as 1
            if rng.random() < 0.5:
                await bench.write("CTRL", rng.getrandbits(32) | 1, strobe=rng.choice([0, 0x2, 0xE]))
            else:
                await bench.write("CTRL", rng.getrandbits(32) & ~1, strobe=0xF)
        elif choice < 0.10:
            await bench.write(rng.choice(UNMAPPED), 0, error=True)
        elif choice < 0.15:
            await bench.read(rng.choice(["STATUS", "EXPECTED_BX"]))
        else:
            await bench.read(rng.choice(COUNTER_REGS).offset)

    stop["now"] = True
    await task
    await bench.idle(2)
    for reg in COUNTER_REGS:
        value = await bench.read(reg.offset)
        assert value == bench.model.counters[reg.offset], reg.name
    await bench.finish(
        clears=50, clear_collisions=500, clear_meets_both_lanes=20, clear_meets_jet=10, clear_meets_tau=10, reads=1_500
    )


@cocotb.test()
async def pup_settings_commit(dut):
    """The PUPPI settings follow the shadow and commit rules of every other setting."""
    bench = Bench(dut, 4_000)
    await bench.start()
    rng = bench.rng
    clk = dut.clk_i
    pup_regs = [r for r in SHADOW_REGS if r.name.startswith("PUP_")]
    assert len(pup_regs) == 6
    values = {r.offset: r.reset for r in SHADOW_REGS}
    errors = 0

    async def write_random(reg):
        data = rng.getrandbits(32)
        strobe = rng.randrange(1, 16)
        await bench.write(reg.offset, data, strobe)
        keep = byte_mask(strobe)
        values[reg.offset] = ((values[reg.offset] & ~keep) | (data & keep)) & reg.mask

    # New PUPPI settings and one main setting, then a commit with an event in flight
    for reg in pup_regs:
        await write_random(reg)
    await write_random(REG["THR_MUON"])
    committed_pup = settings_bits(PUP_CFG_LAYOUT, values)
    committed = settings_bits(CFG_LAYOUT, values)
    assert committed_pup != settings_bits(PUP_CFG_LAYOUT, {r.offset: r.reset for r in SHADOW_REGS})
    await bench.pulse(evt_start_i=1)
    await bench.write("COMMIT", 1)

    # Refused while busy, the shadow keeps the committed content
    for reg in pup_regs:
        await bench.write(reg.offset, rng.getrandbits(32), rng.randrange(1, 16), error=True)
        errors += 1
    for reg in pup_regs:
        assert await bench.read(reg.offset) == values[reg.offset], reg.name

    # The token's event sees the content of the COMMIT write on both ports
    await bench.take_token(pup_cfg_o=committed_pup, cfg_o=committed)

    # Held until the token's frame decision, whatever the earlier frame does
    await bench.pulse(frame_done_i=1)
    await bench.write("PUP_THR_MUON", 0x1234, error=True)
    errors += 1
    await FallingEdge(clk)
    await ReadOnly()
    assert value_of(dut.pup_cfg_o) == committed_pup, "pup_cfg_o after an earlier frame"
    await bench.pulse(frame_done_i=1, frame_commit_i=1)
    assert await bench.read("STATUS") == 0

    # Accepted again, then an immediate commit
    for reg in pup_regs:
        await write_random(reg)
    committed_pup = settings_bits(PUP_CFG_LAYOUT, values)
    await bench.commit_now()
    assert value_of(dut.pup_cfg_o) == committed_pup, "pup_cfg_o at commit_now_o"

    assert await bench.read("APB_ERRORS") == errors
    await bench.finish(commit_now=1, errors=errors)


async def ctrl_clear_with(bench, event, pup_event, jet=0, tau=0, spy=0):
    """CTRL.CNT_CLEAR written by hand, with the framers reporting in its access phase."""
    dut = bench.dut
    await RisingEdge(dut.clk_i)
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    dut.pwrite_i.value = 1
    dut.paddr_i.value = REG["CTRL"].offset
    dut.pwdata_i.value = 1
    dut.pstrb_i.value = 0xF
    await RisingEdge(dut.clk_i)
    dut.penable_i.value = 1
    dut.event_cnt_i.value = event
    dut.pup_event_cnt_i.value = pup_event
    dut.jet_cnt_i.value = jet
    dut.tau_cnt_i.value = tau
    dut.spy_cnt_i.value = spy
    await RisingEdge(dut.clk_i)
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    dut.pwrite_i.value = 0
    dut.event_cnt_i.value = 0
    dut.pup_event_cnt_i.value = 0
    dut.jet_cnt_i.value = 0
    dut.tau_cnt_i.value = 0
    dut.spy_cnt_i.value = 0


@cocotb.test()
async def clear_meets_both_lanes(dut):
    """A clear in the cycle both lanes decide a frame leaves every increment of that cycle."""
    bench = Bench(dut, 3_000)
    await bench.start()
    rng = bench.rng

    cases = [
        ({"frame_written": 1}, {"frame_dropped": 1}),
        ({"frame_dropped": 1}, {"frame_written": 1}),
        ({"frame_written": 1}, {"frame_written": 1}),
    ]
    for main, pup in cases:
        # Counts before the clear, from both lanes
        for _ in range(rng.randrange(3, 8)):
            await bench.pulse(
                event_cnt_i=pack_event(frame_written=1, built=60, suppressed=10, truncated=4, emitted=46),
                pup_event_cnt_i=pack_event(frame_written=1, built=60, suppressed=14, emitted=46),
            )
        for fields in (main, pup):
            fields.update(built=rng.randrange(1, 73), suppressed=rng.randrange(1, 73))
            fields.update(truncated=rng.randrange(1, 30), emitted=rng.randrange(1, 47))
        await ctrl_clear_with(bench, pack_event(**main), pack_event(**pup))

        expected = {name: main.get(source, 0) for name, source in EVENT_SOURCE.items()}
        expected.update({name: pup.get(source, 0) for name, source in PUP_EVENT_SOURCE.items()})
        expected["APB_ERRORS"] = 0
        for name in EVENT_COUNTERS:
            value = await bench.read(name)
            assert value == expected[name], f"{name} after the clear: {value}, expected {expected[name]}"
    await bench.finish(clears=3, clear_meets_both_lanes=3)


@cocotb.test()
async def event_counters_saturate(dut):
    """Event counters preset near the top through the hierarchy, so that every one saturates."""
    bench = Bench(dut, 6_000)
    await bench.start()
    rng = bench.rng

    await saturate(
        bench,
        EVENT_COUNTERS,
        dut.u_regs.u_counters.gen_event,
        lambda name: 2 if name == "APB_ERRORS" else rng.randrange(1, 200),
        500,
        lambda: rng.choice(UNMAPPED) if rng.random() < 0.02 else rng.choice(EVENT_COUNTERS),
    )

    # A clear from saturation keeps only its own cycle's increment
    await ctrl_clear_with(bench, pack_event(frame_written=1, emitted=5), pack_event(frame_dropped=1, suppressed=9))
    assert await bench.read("FRAMES") == 1
    assert await bench.read("PUP_FRAMES_DROPPED") == 1
    assert await bench.read("PUP_CAND_SUPPRESSED") == 9
    assert await bench.read("PUP_FRAMES") == 0
    await bench.finish(saturated_increments=1_000, clears=1)


@cocotb.test()
async def halo_settings_commit(dut):
    """HALO_CTRL follows the shadow, refusal and freeze rules of every other setting."""
    bench = Bench(dut, 3_000)
    await bench.start()
    errors = 0

    # Bits above 2 read zero, each enable on its own bit
    for bit in range(3):
        await bench.write("HALO_CTRL", 1 << bit)
        assert await bench.read("HALO_CTRL") == 1 << bit
    await bench.write("HALO_CTRL", 0xFFFF_FFF8)
    assert await bench.read("HALO_CTRL") == 0
    await bench.write("HALO_CTRL", 0x0000_0007, strobe=0xE)
    assert await bench.read("HALO_CTRL") == 0

    # Committed with an event in flight, frozen until the token's frame decision
    await bench.write("HALO_CTRL", 0b101)
    await bench.pulse(evt_start_i=1)
    await bench.write("COMMIT", 1)
    await bench.write("HALO_CTRL", 0b010, error=True)
    errors += 1
    assert await bench.read("HALO_CTRL") == 0b101
    await bench.take_token(halo_cfg_o=0b101)
    await bench.pulse(frame_done_i=1)
    await bench.write("HALO_CTRL", 0b011, error=True)
    errors += 1
    await bench.pulse(frame_done_i=1, frame_commit_i=1)
    assert await bench.read("STATUS") == 0

    # Accepted again, then an immediate commit
    await bench.write("HALO_CTRL", 0b110)
    await bench.commit_now()
    assert value_of(dut.halo_cfg_o) == 0b110, "halo_cfg_o at commit_now_o"
    assert await bench.read("APB_ERRORS") == errors
    await bench.finish(commit_now=1, errors=errors)


@cocotb.test()
async def halo_counters(dut):
    """Every halo increment at its largest, a clear in the same cycle, then saturation."""
    bench = Bench(dut, 6_000)
    await bench.start()
    rng = bench.rng
    largest_rx = pack_fields(HALO_RX_LAYOUT, flagged=1, discarded=7)
    largest = pack_fields(HALO_LAYOUT, sent=7, late=7, stored_plus=127, stored_minus=127, lost_plus=15, lost_minus=15)
    for _ in range(5):
        await bench.pulse(halo_rx_cnt_i=largest_rx << HALO_RX_WIDTH | largest_rx, halo_cnt_i=largest)
    expected = {"FLAGGED": 5, "STORED": 5 * 127, "DISCARDED": 5 * (7 + 15)}
    for side in HALO_SIDES:
        for kind, value in expected.items():
            assert await bench.read(f"HALO_{side}_{kind}") == value, f"HALO_{side}_{kind}"
    assert await bench.read("HALO_SENT") == 35
    assert await bench.read("HALO_LATE") == 35

    # The sides apart: minus discards only, plus losses only
    await bench.write("CTRL", 1)
    await bench.pulse(
        halo_rx_cnt_i=pack_fields(HALO_RX_LAYOUT, discarded=3), halo_cnt_i=pack_fields(HALO_LAYOUT, lost_plus=9)
    )
    assert await bench.read("HALO_MINUS_DISCARDED") == 3
    assert await bench.read("HALO_PLUS_DISCARDED") == 9
    assert await bench.read("HALO_MINUS_FLAGGED") == 0

    # Saturation
    await saturate(
        bench,
        HALO_COUNTERS,
        dut.u_regs.u_counters.gen_halo,
        lambda name: rng.randrange(1, 200),
        300,
        lambda: rng.choice(HALO_COUNTERS),
    )
    await bench.finish(saturated_increments=300, clears=1)


@cocotb.test()
async def jet_settings(dut):
    """JET_SEED, JET_CONE and JET_HT: reset values, strobes, refusal while busy and the commit."""
    bench = Bench(dut, 4_000)
    await bench.start()
    errors = 0

    # Reset values of the register map, on the bus and on jet_cfg_o
    assert await bench.read("JET_SEED") == 20
    assert await bench.read("JET_CONE") == 8404
    assert await bench.read("JET_HT") == 550 << 16 | 120
    assert value_of(dut.jet_cfg_o) == (20 << 43) | (8404 << 27) | (120 << 11) | 550, "jet_cfg_o after reset"

    # Bits not listed read zero
    await bench.write("JET_SEED", 0xFFFF_FFFF)
    assert await bench.read("JET_SEED") == 0x0000_3FFF
    await bench.write("JET_CONE", 0xFFFF_FFFF)
    assert await bench.read("JET_CONE") == 0x0000_FFFF
    await bench.write("JET_HT", 0xFFFF_FFFF)
    assert await bench.read("JET_HT") == 0x07FF_FFFF

    # Byte strobes, one byte at a time
    await bench.write("JET_HT", 0x0000_0000)
    await bench.write("JET_HT", 0x1234_5678, strobe=0x1)
    assert await bench.read("JET_HT") == 0x0000_0078
    await bench.write("JET_HT", 0x1234_5678, strobe=0x4)
    assert await bench.read("JET_HT") == 0x0034_0078
    await bench.write("JET_HT", 0xFFFF_FFFF, strobe=0x8)
    assert await bench.read("JET_HT") == 0x0734_0078
    await bench.write("JET_SEED", 0xABCD_9876, strobe=0x2)
    assert await bench.read("JET_SEED") == 0x0000_18FF
    await bench.write("JET_CONE", 0x0000_0000, strobe=0x0)
    assert await bench.read("JET_CONE") == 0x0000_FFFF

    # New settings, then a commit with an event in flight
    await bench.write("JET_SEED", 40)
    await bench.write("JET_CONE", 2101)
    await bench.write("JET_HT", 688 << 16 | 200)
    committed = (40 << 43) | (2101 << 27) | (200 << 11) | 688
    await bench.pulse(evt_start_i=1)
    await bench.write("COMMIT", 1)

    # Refused while busy, counted, and the shadow keeps the committed content
    for name in ("JET_SEED", "JET_CONE", "JET_HT"):
        await bench.write(name, 0x0000_0001, error=True)
        errors += 1
    assert await bench.read("JET_SEED") == 40
    assert await bench.read("JET_CONE") == 2101
    assert await bench.read("JET_HT") == 688 << 16 | 200
    await bench.take_token(jet_cfg_o=committed)
    await bench.pulse(frame_done_i=1)
    await bench.write("JET_HT", 0x0000_0001, strobe=0x1, error=True)
    errors += 1
    await bench.pulse(frame_done_i=1, frame_commit_i=1)
    assert await bench.read("STATUS") == 0
    assert value_of(dut.jet_cfg_o) == committed, "jet_cfg_o after the token's frame"

    # Accepted again, then an immediate commit
    await bench.write("JET_CONE", 525)
    await bench.commit_now()
    assert value_of(dut.jet_cfg_o) == (40 << 43) | (525 << 27) | (200 << 11) | 688, "jet_cfg_o at commit_now_o"
    assert await bench.read("APB_ERRORS") == errors
    await bench.finish(commit_now=1, errors=errors)


@cocotb.test()
async def jet_counters(dut):
    """Each jet counter's increment, a clear in the cycle of a decision, then saturation."""
    bench = Bench(dut, 8_000)
    await bench.start()
    rng = bench.rng

    # Three written frames and two dropped ones, at their largest counts
    for _ in range(3):
        await bench.pulse(jet_cnt_i=pack_jet(frame_written=1, jets=16, unclustered=46, lost_seeds=30))
    for _ in range(2):
        await bench.pulse(jet_cnt_i=pack_jet(frame_dropped=1, jets=5, unclustered=127, lost_seeds=127))
    assert await bench.read("JET_FRAMES") == 3
    assert await bench.read("JET_FRAMES_DROPPED") == 2
    assert await bench.read("JET_JETS") == 3 * 16 + 2 * 5
    assert await bench.read("JET_UNCLUSTERED") == 3 * 46 + 2 * 127
    assert await bench.read("JET_LOST_SEEDS") == 3 * 30 + 2 * 127

    # No other counter moves with the jet lane
    for reg in COUNTER_REGS:
        if reg.name not in JET_COUNTERS:
            assert await bench.read(reg.offset) == 0, reg.name

    # A clear in the cycle of a decision keeps that decision's increments
    await ctrl_clear_with(bench, 0, 0, pack_jet(frame_dropped=1, jets=7, unclustered=11, lost_seeds=2))
    assert await bench.read("JET_FRAMES") == 0
    assert await bench.read("JET_FRAMES_DROPPED") == 1
    assert await bench.read("JET_JETS") == 7
    assert await bench.read("JET_UNCLUSTERED") == 11
    assert await bench.read("JET_LOST_SEEDS") == 2

    # Every lane decides in the clear cycle
    await ctrl_clear_with(
        bench,
        pack_event(frame_written=1, emitted=12),
        pack_event(frame_dropped=1, suppressed=3),
        pack_jet(frame_written=1, jets=4, unclustered=1),
    )
    assert await bench.read("FRAMES") == 1
    assert await bench.read("CAND_EMITTED") == 12
    assert await bench.read("PUP_FRAMES_DROPPED") == 1
    assert await bench.read("JET_FRAMES") == 1
    assert await bench.read("JET_FRAMES_DROPPED") == 0
    assert await bench.read("JET_JETS") == 4
    assert await bench.read("JET_UNCLUSTERED") == 1
    assert await bench.read("JET_LOST_SEEDS") == 0

    # Saturation
    await saturate(
        bench,
        JET_COUNTERS,
        dut.u_regs.u_counters.gen_jet,
        lambda name: rng.randrange(1, 100),
        300,
        lambda: rng.choice(JET_COUNTERS),
    )

    # A clear from saturation keeps only its own cycle's increment
    await ctrl_clear_with(bench, 0, 0, pack_jet(frame_written=1, lost_seeds=9))
    assert await bench.read("JET_FRAMES") == 1
    assert await bench.read("JET_LOST_SEEDS") == 9
    assert await bench.read("JET_JETS") == 0
    await bench.finish(saturated_increments=100, clears=3, clear_meets_jet=3)


def tau_cfg(seed_threshold, signal_dr2, iso_dr2, rel_iso):
    """tau_cfg_o as the fields of tau_cfg_t place them."""
    return seed_threshold << 40 | signal_dr2 << 24 | iso_dr2 << 8 | rel_iso


@cocotb.test()
async def tau_settings(dut):
    """TAU_SEED, TAU_CONE and TAU_ISO: reset values, strobes, refusal while busy and the commit."""
    bench = Bench(dut, 4_000)
    await bench.start()
    clk = dut.clk_i
    errors = 0

    # Reset values of the register map, on the bus and on tau_cfg_o
    assert await bench.read("TAU_SEED") == 20
    assert await bench.read("TAU_CONE") == 8404 << 16 | 525
    assert await bench.read("TAU_ISO") == 64
    assert value_of(dut.tau_cfg_o) == tau_cfg(20, 525, 8404, 64), "tau_cfg_o after reset"

    # Bits not listed read zero
    await bench.write("TAU_SEED", 0xFFFF_FFFF)
    assert await bench.read("TAU_SEED") == 0x0000_3FFF
    await bench.write("TAU_CONE", 0xFFFF_FFFF)
    assert await bench.read("TAU_CONE") == 0xFFFF_FFFF
    await bench.write("TAU_ISO", 0xFFFF_FFFF)
    assert await bench.read("TAU_ISO") == 0x0000_00FF

    # Byte strobes, one byte at a time
    await bench.write("TAU_CONE", 0x0000_0000)
    await bench.write("TAU_CONE", 0x1234_5678, strobe=0x1)
    assert await bench.read("TAU_CONE") == 0x0000_0078
    await bench.write("TAU_CONE", 0x1234_5678, strobe=0x4)
    assert await bench.read("TAU_CONE") == 0x0034_0078
    await bench.write("TAU_CONE", 0xFFFF_FFFF, strobe=0x8)
    assert await bench.read("TAU_CONE") == 0xFF34_0078
    await bench.write("TAU_CONE", 0xABCD_EF01, strobe=0x2)
    assert await bench.read("TAU_CONE") == 0xFF34_EF78
    await bench.write("TAU_SEED", 0xABCD_9876, strobe=0x2)
    assert await bench.read("TAU_SEED") == 0x0000_18FF
    await bench.write("TAU_ISO", 0x0000_0000, strobe=0xE)
    assert await bench.read("TAU_ISO") == 0x0000_00FF
    await bench.write("TAU_ISO", 0xFFFF_FF12, strobe=0x1)
    assert await bench.read("TAU_ISO") == 0x0000_0012

    # New settings, then a commit with an event in flight
    await bench.write("TAU_SEED", 35)
    await bench.write("TAU_CONE", 6000 << 16 | 300)
    await bench.write("TAU_ISO", 32)
    committed = tau_cfg(35, 300, 6000, 32)
    await bench.pulse(evt_start_i=1)
    await bench.write("COMMIT", 1)

    # Refused while busy, counted, and the shadow keeps the committed content
    for name in ("TAU_SEED", "TAU_CONE", "TAU_ISO"):
        await bench.write(name, 0x0000_0001, error=True)
        errors += 1
    assert await bench.read("TAU_SEED") == 35
    assert await bench.read("TAU_CONE") == 6000 << 16 | 300
    assert await bench.read("TAU_ISO") == 32
    await bench.take_token(tau_cfg_o=committed)
    await bench.pulse(frame_done_i=1)
    await bench.write("TAU_CONE", 0x0000_0001, strobe=0x1, error=True)
    errors += 1
    assert value_of(dut.tau_cfg_o) == committed, "tau_cfg_o after an earlier frame"

    # A write in the first cycle COMMIT_BUSY reads 0, with its setup phase in
    # the cycle of the token's frame decision, is accepted but opens no commit
    await RisingEdge(clk)
    dut.frame_done_i.value = 1
    dut.frame_commit_i.value = 1
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    dut.pwrite_i.value = 1
    dut.paddr_i.value = REG["TAU_ISO"].offset
    dut.pwdata_i.value = 100
    dut.pstrb_i.value = 0xF
    await RisingEdge(clk)
    dut.frame_done_i.value = 0
    dut.frame_commit_i.value = 0
    dut.penable_i.value = 1
    await FallingEdge(clk)
    await ReadOnly()
    assert value_of(dut.pslverr_o) == 0, "TAU_ISO write in the first cycle with COMMIT_BUSY at 0"
    assert value_of(dut.tau_cfg_o) == committed, "tau_cfg_o in the access phase"
    await RisingEdge(clk)
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    dut.pwrite_i.value = 0
    await bench.idle(8)
    assert value_of(dut.tau_cfg_o) == tau_cfg(35, 300, 6000, 100), "tau_cfg_o after the accepted write"
    assert await bench.read("STATUS") == 0
    assert bench.scoreboard.stats["commit_now"] == 0, "a shadow write alone applied a commit"

    # The next commit hands the written content over
    await bench.write("TAU_SEED", 12)
    await bench.commit_now()
    assert value_of(dut.tau_cfg_o) == tau_cfg(12, 300, 6000, 100), "tau_cfg_o at commit_now_o"
    assert await bench.read("APB_ERRORS") == errors
    await bench.finish(commit_now=1, errors=errors)


@cocotb.test()
async def tau_counters(dut):
    """Each tau counter's increment, a clear in the cycle of a decision, then saturation."""
    bench = Bench(dut, 8_000)
    await bench.start()
    rng = bench.rng

    # Three written frames and two dropped ones, the dropped ones at the largest port values
    for _ in range(3):
        await bench.pulse(tau_cnt_i=pack_tau(frame_written=1, taus=8, isolated=5, lost_seeds=38))
    for _ in range(2):
        await bench.pulse(tau_cnt_i=pack_tau(frame_dropped=1, taus=15, isolated=15, lost_seeds=127))
    assert await bench.read("TAU_FRAMES") == 3
    assert await bench.read("TAU_FRAMES_DROPPED") == 2
    assert await bench.read("TAU_TAUS") == 3 * 8 + 2 * 15
    assert await bench.read("TAU_ISOLATED") == 3 * 5 + 2 * 15
    assert await bench.read("TAU_LOST_SEEDS") == 3 * 38 + 2 * 127

    # No other counter moves with the tau lane
    for reg in COUNTER_REGS:
        if reg.name not in TAU_COUNTERS:
            assert await bench.read(reg.offset) == 0, reg.name

    # A clear in the cycle of a decision keeps that decision's increments
    await ctrl_clear_with(bench, 0, 0, 0, pack_tau(frame_dropped=1, taus=6, isolated=2, lost_seeds=3))
    assert await bench.read("TAU_FRAMES") == 0
    assert await bench.read("TAU_FRAMES_DROPPED") == 1
    assert await bench.read("TAU_TAUS") == 6
    assert await bench.read("TAU_ISOLATED") == 2
    assert await bench.read("TAU_LOST_SEEDS") == 3

    # Every lane decides in the clear cycle
    await ctrl_clear_with(
        bench,
        pack_event(frame_written=1, emitted=12),
        pack_event(frame_dropped=1, suppressed=3),
        pack_jet(frame_written=1, jets=4, unclustered=1),
        pack_tau(frame_written=1, taus=1, isolated=1),
    )
    assert await bench.read("FRAMES") == 1
    assert await bench.read("CAND_EMITTED") == 12
    assert await bench.read("PUP_FRAMES_DROPPED") == 1
    assert await bench.read("JET_FRAMES") == 1
    assert await bench.read("JET_JETS") == 4
    assert await bench.read("TAU_FRAMES") == 1
    assert await bench.read("TAU_FRAMES_DROPPED") == 0
    assert await bench.read("TAU_TAUS") == 1
    assert await bench.read("TAU_ISOLATED") == 1
    assert await bench.read("TAU_LOST_SEEDS") == 0

    # Saturation
    await saturate(
        bench,
        TAU_COUNTERS,
        dut.u_regs.u_counters.gen_tau,
        lambda name: rng.randrange(1, 100),
        300,
        lambda: rng.choice(TAU_COUNTERS),
    )

    # A clear from saturation keeps only its own cycle's increment
    await ctrl_clear_with(bench, 0, 0, 0, pack_tau(frame_dropped=1, lost_seeds=9))
    assert await bench.read("TAU_FRAMES_DROPPED") == 1
    assert await bench.read("TAU_LOST_SEEDS") == 9
    assert await bench.read("TAU_TAUS") == 0
    assert await bench.read("TAU_FRAMES") == 0
    await bench.finish(saturated_increments=100, clears=3, clear_meets_tau=3)


@cocotb.test()
async def hist_registers(dut):
    bench = Bench(dut, 20_000)
    await bench.start()
    rng = bench.rng
    clk = dut.clk_i

    # Reset values
    assert await bench.read("HIST_CTRL") == 0
    assert await bench.read("HIST_WIDTHS") == 0x6A01
    assert await bench.read("HIST_STATUS") == 0x6A01_0000
    assert await bench.read("HIST_EVENTS") == 0

    # HIST_WIDTHS keeps bits 15:0 and takes the strobed bytes
    widths = 0x6A01
    for _ in range(300):
        data = rng.getrandbits(32)
        strobe = rng.randrange(16)
        await bench.write(REG["HIST_WIDTHS"].offset | rng.randrange(4), data, strobe)
        keep = byte_mask(strobe) & 0xFFFF
        widths = (widths & ~keep) | (data & keep)
        assert await bench.read("HIST_WIDTHS") == widths
        assert value_of(dut.hist_widths_o) == widths

    # Frozen widths, event count and the waiting swap come from gpf_hist
    for _ in range(200):
        pending = rng.getrandbits(1)
        frozen = rng.getrandbits(16)
        events = rng.choice([0, COUNTER_MAX, rng.getrandbits(32)])
        await RisingEdge(clk)
        dut.hist_pending_i.value = pending
        dut.hist_frozen_widths_i.value = frozen
        dut.hist_frozen_events_i.value = events
        assert await bench.read("HIST_STATUS") == frozen << 16 | pending
        assert await bench.read("HIST_EVENTS") == events
    await RisingEdge(clk)
    dut.hist_pending_i.value = 0
    dut.hist_frozen_widths_i.value = HIST_WIDTHS_RESET
    dut.hist_frozen_events_i.value = 0

    # SWAP pulses hist_swap_o in the cycle after its access, and HIST_CTRL reads 0
    ctrl = REG["HIST_CTRL"].offset
    status = REG["HIST_STATUS"].offset
    trace = await trace_accesses(bench, [(ctrl, True, 1, 0x1), (status, False, 0, 0), (ctrl, False, 0, 0)])
    write = access_cycles(trace, 0)
    assert [t["pready"] for t in write] == [1] and write[0]["pslverr"] == 0
    assert [t["swap"] for t in trace] == [0, 0, 1, 0, 0, 0, 0, 0, 0]
    # No APB access phase can fall in C + 1, so the PENDING term of the request flop is
    # checked at the read multiplexer during the setup phase of the status read.
    assert trace[2]["phase"] == "setup" and trace[2]["read_data"] & HIST_PENDING
    assert access_cycles(trace, 1)[0]["prdata"] == 0x6A01_0000
    assert access_cycles(trace, 2)[0]["prdata"] == 0

    # Writes that do not request a swap
    for data, strobe in [(0, 0xF), (1, 0xE), (0xFFFF_FFFE, 0xF), (1, 0x0)]:
        trace = await trace_accesses(bench, [(ctrl, True, data, strobe)])
        assert not any(t["swap"] for t in trace), f"swap from 0x{data:x} with strobe 0x{strobe:x}"

    # PENDING while gpf_hist holds the swap, from C + 2 to S
    for hold in [1, 2, 5]:
        await trace_accesses(bench, [(ctrl, True, 1, 0xF)], after=0)
        dut.hist_pending_i.value = 1
        assert await bench.read("HIST_STATUS") & HIST_PENDING
        await bench.idle(hold)
        dut.hist_pending_i.value = 0
        assert await bench.read("HIST_STATUS") == 0x6A01_0000

    # Random traffic against the scoreboard, requests while one waits included
    stop = {"now": False}

    async def gpf_hist_pending():
        while not stop["now"]:
            await RisingEdge(clk)
            if value_of(dut.hist_swap_o) or rng.random() < 0.1:
                dut.hist_pending_i.value = int(rng.random() < 0.7)

    task = cocotb.start_soon(gpf_hist_pending())
    for _ in range(400):
        choice = rng.random()
        if choice < 0.3:
            await bench.write(ctrl, rng.getrandbits(32), rng.randrange(16))
        elif choice < 0.5:
            await bench.write("HIST_WIDTHS", rng.getrandbits(32), rng.randrange(16))
        else:
            await bench.read(rng.choice(["HIST_CTRL", "HIST_WIDTHS", "HIST_STATUS", "HIST_EVENTS"]))
    stop["now"] = True
    await task
    dut.hist_pending_i.value = 0
    await bench.finish(swaps=20, reads=200)


@cocotb.test()
async def hist_window(dut):
    bench = Bench(dut, 30_000)
    await bench.start()
    rng = bench.rng
    await bench.fill_bins(rng)
    errors = 0

    # Two wait states, the request in the first access cycle and the data in the third
    for address in [0x400, 0x7FC, 0x5A7, rng.choice(WINDOW).offset]:
        trace = await trace_accesses(bench, [(address, False, 0, 0)])
        h, b = window_place(address)
        setup = trace[0]
        access = access_cycles(trace, 0)
        assert setup["pready"] == 1 and setup["hist_read"] == 0
        assert [t["pready"] for t in access] == [0, 0, 1], f"pready of a window read at 0x{address:03x}"
        assert [t["hist_read"] for t in access] == [1, 0, 0]
        assert (access[0]["hist"], access[0]["bin"]) == (h, b)
        assert access[2]["prdata"] == bench.bins[h][b] and access[2]["pslverr"] == 0
        assert all(t["pready"] and not t["hist_read"] for t in trace if t["phase"] == "idle")

    # Back to back with other accesses. A window write has no wait state.
    window_a, window_b, window_c = (rng.choice(WINDOW).offset for _ in range(3))
    accesses = [
        (window_a, False, 0, 0),
        (window_b, False, 0, 0),
        (REG["ID"].offset, False, 0, 0),
        (window_c, True, rng.getrandbits(32), 0xF),
        (REG["RES_K"].offset, True, 0x33, 0xF),
        (window_c, False, 0, 0),
    ]
    trace = await trace_accesses(bench, accesses)
    errors += 1
    for index, (address, write, _, _) in enumerate(accesses):
        access = access_cycles(trace, index)
        window_read = in_window(address) and not write
        assert [t["pready"] for t in access] == ([0, 0, 1] if window_read else [1]), f"access {index}"
        assert [t["hist_read"] for t in access] == ([1, 0, 0] if window_read else [0]), f"access {index}"
        assert access[-1]["pslverr"] == int(in_window(address) and write), f"access {index}"
        if window_read:
            h, b = window_place(address)
            assert access[-1]["prdata"] == bench.bins[h][b], f"access {index}"
    assert access_cycles(trace, 2)[0]["prdata"] == 0x47504643

    # Every word through the APB master, twice with different bank content
    for _ in range(2):
        order = list(WINDOW)
        rng.shuffle(order)
        for reg in order:
            h, b = reg.array[1]
            assert await bench.read(reg.offset | rng.randrange(4)) == bench.bins[h][b], reg.name
        await bench.fill_bins(rng)

    # Refused writes
    for reg in rng.sample(WINDOW, 64):
        await bench.write(reg.offset, rng.getrandbits(32), rng.randrange(16), error=True)
        errors += 1

    # Queued traffic, window reads among the other registers
    for _ in range(300):
        choice = rng.random()
        if choice < 0.5:
            bench.apb.read_nowait(rng.choice(WINDOW).offset)
        elif choice < 0.7:
            bench.apb.read_nowait(rng.choice(REGISTERS).offset)
        elif choice < 0.8:
            bench.apb.write_nowait(rng.choice(WINDOW).offset, rng.getrandbits(32), error_expected=True)
            errors += 1
        else:
            reg = rng.choice(SHADOW_REGS)
            bench.apb.write_nowait(reg.offset, rng.getrandbits(32), strb=rng.randrange(16))
    await bench.apb.wait()
    bench.apb.clear()

    assert await bench.read("APB_ERRORS") == errors
    await bench.finish(window_reads=2 * len(WINDOW) + 100, hist_reads=2 * len(WINDOW) + 100)


@cocotb.test()
async def reads_with_changing_wdata(dut):
    """Reads whose pwdata_i changes in every cycle, waited ones included, answer as any other read."""
    bench = Bench(dut, 20_000)
    await bench.start()
    rng = bench.rng
    noise = random.Random(0x3D1)
    data = REG["SPY_DATA"].offset
    await bench.fill_bins(rng)
    await bench.write("SPY_ADDR", spy_address(1, 20))

    def check_wdata(trace, accesses):
        for index, (_, write, _, _) in enumerate(accesses):
            cycles = [t["pwdata"] for t in trace if t["index"] == index]
            changed = [a != b for a, b in zip(cycles, cycles[1:])]
            assert changed == [not write] * len(changed), f"pwdata_i of access {index}"

    # ID, a window word and SPY_DATA, then a write that holds its data and its read-back
    window = rng.choice(WINDOW)
    shadow = rng.choice(SHADOW_REGS)
    value = rng.getrandbits(32)
    accesses = [
        (REG["ID"].offset, False, 0, 0),
        (window.offset, False, 0, 0),
        (data, False, 0, 0),
        (shadow.offset, True, value, 0xF),
        (shadow.offset, False, 0, 0),
    ]
    trace = await trace_accesses(bench, accesses, noise=noise)
    check_wdata(trace, accesses)
    h, b = window.array[1]
    answers = [access_cycles(trace, i) for i in range(len(accesses))]
    assert [len(a) for a in answers] == [1, 3, SPY_READ_WAITS + 1, 1, 1]
    assert not any(a[-1]["pslverr"] for a in answers)
    assert answers[0][-1]["prdata"] == REG["ID"].reset
    assert answers[1][-1]["prdata"] == bench.bins[h][b]
    assert answers[2][-1]["prdata"] == bench.spy_returned[-1][0]
    assert answers[4][-1]["prdata"] == value & shadow.mask

    # Random reads of every kind among writes, checked by the scoreboard
    counts = Counter()
    for _ in range(25):
        accesses = []
        for _ in range(8):
            choice = rng.random()
            if choice < 0.3:
                accesses.append((rng.choice(WINDOW).offset, False, 0, 0))
                counts["window_reads"] += 1
            elif choice < 0.5:
                accesses.append((data, False, 0, 0))
                counts["spy_data_reads"] += 1
            elif choice < 0.8:
                accesses.append((rng.choice(REGISTERS).offset, False, 0, 0))
            else:
                reg = rng.choice(SHADOW_REGS)
                accesses.append((reg.offset, True, rng.getrandbits(32), rng.randrange(16)))
        check_wdata(await trace_accesses(bench, accesses, after=1, noise=noise), accesses)
    await bench.finish(window_reads=counts["window_reads"] + 1, spy_data_reads=counts["spy_data_reads"] + 1)


@cocotb.test()
async def hist_while_busy(dut):
    """Neither HIST_CTRL nor HIST_WIDTHS is a configuration register, and CNT_CLEAR leaves them alone."""
    bench = Bench(dut, 4_000)
    await bench.start()
    rng = bench.rng
    await bench.fill_bins(rng)

    await bench.pulse(evt_start_i=1)
    await bench.write("COMMIT", 1)
    assert await bench.read("STATUS") == STATUS_BUSY | STATUS_PENDING
    await bench.write("REGION_CENTER", 0x0000_0001, error=True)

    await bench.write("HIST_WIDTHS", 0xFFFF_1234)
    assert await bench.read("HIST_WIDTHS") == 0x1234
    await bench.write("HIST_WIDTHS", 0xFFFF_FFAB, strobe=0x1)
    assert await bench.read("HIST_WIDTHS") == 0x12AB
    trace = await trace_accesses(bench, [(REG["HIST_CTRL"].offset, True, 1, 0xF)])
    assert access_cycles(trace, 0)[0]["pslverr"] == 0
    assert [t["swap"] for t in trace] == [0, 0, 1, 0, 0]
    reg = rng.choice(WINDOW)
    h, b = reg.array[1]
    assert await bench.read(reg.offset) == bench.bins[h][b]
    assert await bench.read("STATUS") == STATUS_BUSY | STATUS_PENDING

    await bench.write("CTRL", 1)
    assert await bench.read("HIST_WIDTHS") == 0x12AB
    assert await bench.read("APB_ERRORS") == 0
    await bench.write("HIST_STATUS", 0, error=True)
    await bench.write("HIST_EVENTS", 0, error=True)
    assert await bench.read("APB_ERRORS") == 2
    await bench.finish(swaps=1)


@cocotb.test()
async def first_cycle_after_reset(dut):
    bench = Bench(dut, 2_000)
    await bench.start()
    clk = dut.clk_i

    async def access_at_release(address, write, data):
        # Setup phase in the cycle reset is released, access phase in the next
        await RisingEdge(clk)
        await Timer(500, "ps")
        dut.rst_ni.value = 0
        await bench.idle(3)
        dut.rst_ni.value = 1
        dut.psel_i.value = 1
        dut.penable_i.value = 0
        dut.pwrite_i.value = int(write)
        dut.paddr_i.value = address
        dut.pwdata_i.value = data
        dut.pstrb_i.value = 0xF
        await RisingEdge(clk)
        dut.penable_i.value = 1
        await FallingEdge(clk)
        await ReadOnly()
        assert value_of(dut.pready_o) == 1, "pready_o in the first access phase after reset"
        assert value_of(dut.pslverr_o) == 0
        rdata = value_of(dut.prdata_o)
        await RisingEdge(clk)
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        dut.pwrite_i.value = 0
        return rdata

    await access_at_release(REG["REGION_HALO"].offset, True, 0x0155_0066)
    assert await bench.read("REGION_HALO") == 0x0155_0066
    assert await access_at_release(REG["ID"].offset, False, 0) == 0x47504643

    # An access queued during reset completes in the first cycle pready_o is high
    await RisingEdge(clk)
    await Timer(500, "ps")
    dut.rst_ni.value = 0
    bench.apb.write_nowait(REG["RES_K"].offset, 0x77)
    await bench.idle(3)
    dut.rst_ni.value = 1
    await bench.apb.wait()
    assert await bench.read("RES_K") == 0x77
    await bench.finish(waited_accesses=1, reset_cycles=9)


@cocotb.test()
async def reset_during_traffic(dut):
    bench = Bench(dut, 40_000)
    await bench.start()
    rng = bench.rng
    stop = {"now": False}
    task = cocotb.start_soon(drive_increments(bench, 0.3, stop))
    await bench.fill_bins(random.Random(0xB1A))

    for _ in range(8):
        for _ in range(rng.randrange(50, 150)):
            choice = rng.random()
            if choice < 0.1:
                bench.apb.read_nowait(rng.choice(WINDOW).offset)
            elif choice < 0.45:
                reg = rng.choice(SHADOW_REGS)
                bench.apb.write_nowait(reg.offset, rng.getrandbits(32), strb=rng.randrange(16))
            elif choice < 0.85:
                bench.apb.read_nowait(rng.choice(REGISTERS).offset)
            elif choice < 0.9:
                bench.apb.write_nowait(REG["CTRL"].offset, 1)
            elif choice < 0.95:
                reg = rng.choice([r for r in REGISTERS if r.access == "RO"])
                bench.apb.write_nowait(reg.offset, rng.getrandbits(32), error_expected=True)
            else:
                bench.apb.read_nowait(rng.choice(UNMAPPED), error_expected=True)
        await bench.idle(rng.randrange(20, 200))
        await bench.reset(rng.randrange(1, 4))
        await bench.apb.wait()
        bench.apb.clear()

    stop["now"] = True
    await task
    for reg in REGISTERS:
        await bench.read(reg.offset)
    await bench.finish(reset_cycles=12, waited_accesses=1, accesses=600, window_reads=40, late_hist_reads=1)


@cocotb.test()
async def counter_saturation(dut):
    """Standalone gpf_counter with a narrow width, where saturation is reachable."""
    width = len(dut.count_o)
    increment_width = len(dut.inc_i)
    limit = (1 << width) - 1
    rng = random.Random(0x5A7)
    stats = Counter()

    dut.clear_i.value = 0
    dut.inc_i.value = 0
    await arm_reset(dut)
    start_clock(dut.clk_i)
    cocotb.start_soon(watchdog(dut.clk_i, 5_000))
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    expected = 0
    for cycle in range(4_000):
        phase = cycle // 500 % 4
        if phase == 0:
            increment = rng.choice([0, 1])
        elif phase == 1:
            increment = rng.randrange(1 << increment_width)
        else:
            increment = rng.choice([0, (1 << increment_width) - 1, rng.randrange(1 << increment_width)])
        clear = int(rng.random() < (0.002 if phase < 3 else 0.05))
        await RisingEdge(dut.clk_i)
        dut.inc_i.value = increment
        dut.clear_i.value = clear
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        actual = value_of(dut.count_o)
        assert actual == expected, f"cycle {cycle}: count 0x{actual:x}, expected 0x{expected:x}"
        if clear:
            stats["clear_saturated" if expected == limit else "clear"] += 1
            expected = increment
        else:
            stats["saturated_increment" if expected == limit and increment else "increment"] += 1
            expected = min(limit, expected + increment)
    dut._log.info("counter stats: %s", dict(stats))
    assert stats["saturated_increment"] >= 100
    assert stats["clear_saturated"] >= 1

# CAPTURE AND PLAYBACK
SPY_SETTINGS = ["CAPTURE_CTRL", "CAPTURE_BX", "CAPTURE_MASK", "PLAYBACK_CTRL", "PLAYBACK_BX", "SPY_ADDR", "SPY_FLAGS"]


def spy_address(buffer, word, half=0):
    return buffer << 8 | word << 1 | half


def pulses(trace, kind):
    return [i for i, t in enumerate(trace) if t["spy_access"][kind]]


@cocotb.test()
async def spy_registers(dut):
    """Capture and playback settings: strobes, kept bits, timing on spy_ctrl_o, ARM and ABORT, and no
    guard by COMMIT_BUSY."""
    bench = Bench(dut, 30_000)
    await bench.start()
    rng = bench.rng
    kept = {name: REG[name].mask for name in SPY_SETTINGS}
    kept["CAPTURE_CTRL"] = field_mask(REG["CAPTURE_CTRL"], "mode")  # ARM and ABORT read 0
    values = {name: REG[name].reset & kept[name] for name in SPY_SETTINGS}
    errors = 0

    async def write_random(name):
        nonlocal errors
        data, strobe = rng.getrandbits(32), rng.randrange(16)
        if name == "CAPTURE_CTRL":
            data &= ~1  # arms are checked below
        keep = byte_mask(strobe)
        merged = (values[name] & ~keep) | (data & keep)
        refused = name == "SPY_ADDR" and merged >> 8 & 7 >= 6
        await bench.write(REG[name].offset | rng.randrange(4), data, strobe, error=refused)
        errors += int(refused)
        if not refused:
            values[name] = merged & kept[name]
        assert await bench.read(name) == values[name], name

    for name in SPY_SETTINGS:
        data = WORD_MASK & ~(0x700 if name == "SPY_ADDR" else 0) & ~(1 if name == "CAPTURE_CTRL" else 0)
        await bench.write(name, data)
        values[name] = data & kept[name]
        assert await bench.read(name) == values[name], name
    for _ in range(300):
        await write_random(rng.choice(SPY_SETTINGS))

    # Accepted while COMMIT_BUSY reads 1, unlike the shadow registers
    await bench.pulse(evt_start_i=1)
    await bench.write("COMMIT", 1)
    assert await bench.read("STATUS") & STATUS_BUSY
    for _ in range(100):
        await write_random(rng.choice(SPY_SETTINGS))
    await bench.write("REGION_HALO", 0, error=True)
    errors += 1

    # A write in access cycle C shows on spy_ctrl_o from C + 1, and ARM and ABORT pulse there
    await bench.write("CAPTURE_BX", 0x123)
    ctrl, bx = REG["CAPTURE_CTRL"].offset, REG["CAPTURE_BX"].offset
    trace = await trace_accesses(bench, [(bx, True, 0xA5A, 0xF), (ctrl, True, 0x31, 0x1), (ctrl, True, 0x02, 0x1)])
    assert [t["spy_ctrl"]["bx"] for t in trace] == [0x123, 0x123] + [0xA5A] * 7
    assert [t["spy_ctrl"]["mode"] for t in trace[3:5]] == [values["CAPTURE_CTRL"] >> 4, 3]
    assert [t["spy_ctrl"]["arm"] for t in trace] == [0, 0, 0, 0, 1, 0, 0, 0, 0]
    assert [t["spy_ctrl"]["stop"] for t in trace] == [0, 0, 0, 0, 0, 0, 1, 0, 0]
    assert not any(t["pslverr"] for t in trace)

    # ARM while BUSY reads 1 is refused and changes nothing. With ABORT it is an abort.
    await RisingEdge(dut.clk_i)
    bench.set_spy_status(busy=1)
    accesses = [(ctrl, True, 0x21, 0xF), (ctrl, True, 0x23, 0xF), (ctrl, True, 0x12, 0x1), (ctrl, True, 0x01, 0x2)]
    trace = await trace_accesses(bench, accesses)
    errors += 1
    assert [access_cycles(trace, i)[0]["pslverr"] for i in range(4)] == [1, 0, 0, 0]
    assert not any(t["spy_ctrl"]["arm"] for t in trace)
    assert [t["spy_ctrl"]["stop"] for t in trace] == [0, 0, 0, 0, 1, 0, 1, 0, 0, 0, 0]
    assert [t["spy_ctrl"]["mode"] for t in trace] == [0, 0, 0, 0, 2, 2, 1, 1, 1, 1, 1]
    assert await bench.read("CAPTURE_CTRL") == 0x10

    # Once BUSY reads 0 the arm is taken
    await RisingEdge(dut.clk_i)
    bench.set_spy_status(busy=0)
    trace = await trace_accesses(bench, [(ctrl, True, 0x01, 0x1)])
    assert [t["spy_ctrl"]["arm"] for t in trace] == [0, 0, 1, 0, 0]
    assert await bench.read("APB_ERRORS") == errors
    await bench.finish(spy_arms=2, spy_stops=3, errors=errors)


@cocotb.test()
async def spy_status_reads(dut):
    """CAPTURE_STATUS and PLAYBACK_STATUS show gpf_spy's status in the access cycle, and ON is ENABLE
    or a cadence in flight."""
    bench = Bench(dut, 15_000)
    await bench.start()
    rng = bench.rng
    enable = 0
    for _ in range(300):
        if rng.random() < 0.3:
            enable = rng.getrandbits(1)
            await bench.write("PLAYBACK_CTRL", enable)
        await RisingEdge(dut.clk_i)
        f = {name: rng.getrandbits(width) for name, width in SPY_STATUS_LAYOUT}
        bench.set_spy_status(**f)
        capture = f["armed"] | f["marked"] << 1 | f["done"] << 2 | f["busy"] << 3 | f["aborted"] << 4
        capture |= f["late"] << 5 | f["bank"] << 6 | f["mode"] << 8 | f["landed"] << 12 | f["dropped"] << 16
        capture |= f["bx"] << 20
        on = f["play_on"] | enable
        playback = on | f["play_source"] << 1 | f["play_bank"] << 2 | f["play_bx"] << 16
        assert await bench.read("CAPTURE_STATUS") == capture
        assert await bench.read("PLAYBACK_STATUS") == playback
    await bench.finish(reads=600)


@cocotb.test()
async def spy_data_access(dut):
    """SPY_DATA reads wait five cycles, writes none, and each access steps the address by one half."""
    bench = Bench(dut, 40_000)
    await bench.start()
    rng = bench.rng
    data = REG["SPY_DATA"].offset

    # Low half of a link word: the read pulse in a1, the answer and the flags in a5
    await bench.write("SPY_ADDR", spy_address(2, 37))
    await bench.write("SPY_FLAGS", 0x5)
    trace = await trace_accesses(bench, [(data, False, 0, 0)])
    access = access_cycles(trace, 0)
    assert [t["pready"] for t in access] == [0, 0, 0, 0, 0, 1]
    assert [t["spy_valid"] for t in access] == [0, 0, 0, 0, 0, 1]
    assert pulses(trace, "read") == [2] and not pulses(trace, "write")
    pulse = trace[2]["spy_access"]
    assert (pulse["buffer"], pulse["word"], pulse["half"], pulse["flags"]) == (2, 37, 0, 0x5)
    word, flags = bench.spy_returned[-1]
    assert access[5]["prdata"] == word and access[5]["pslverr"] == 0
    assert await bench.read("SPY_FLAGS") == flags
    assert await bench.read("SPY_ADDR") == spy_address(2, 37, 1)

    # The high half and the frame buffers leave SPY_FLAGS alone
    await bench.write("SPY_FLAGS", flags ^ 7)
    assert await bench.read("SPY_DATA") == bench.spy_returned[-1][0]
    assert await bench.read("SPY_FLAGS") == flags ^ 7
    assert await bench.read("SPY_ADDR") == spy_address(2, 38)
    await bench.write("SPY_ADDR", spy_address(4, 10))
    assert await bench.read("SPY_DATA") == bench.spy_returned[-1][0]
    assert await bench.read("SPY_FLAGS") == flags ^ 7
    assert await bench.read("SPY_ADDR") == spy_address(4, 10, 1)

    # Writes have no wait state and pulse in the next cycle with the data and SPY_FLAGS
    await bench.write("SPY_ADDR", spy_address(1, 5))
    await bench.write("SPY_FLAGS", 0x3)
    trace = await trace_accesses(bench, [(data, True, 0xDEAD_BEEF, 0xF), (data, True, 0x0123_4567, 0x3)])
    assert [len(access_cycles(trace, i)) for i in range(2)] == [1, 1]
    assert pulses(trace, "write") == [2, 4] and not pulses(trace, "read")
    for index, half, value in [(2, 0, 0xDEAD_BEEF), (4, 1, 0x0123_4567)]:
        pulse = trace[index]["spy_access"]
        assert (pulse["buffer"], pulse["word"], pulse["half"]) == (1, 5, half)
        assert (pulse["data"], pulse["flags"]) == (value, 0x3)
    assert await bench.read("SPY_ADDR") == spy_address(1, 6)

    # Word 127 steps to word 0 of the same buffer
    await bench.write("SPY_ADDR", spy_address(3, 127, 1))
    await bench.write("SPY_DATA", 0)
    assert await bench.read("SPY_ADDR") == spy_address(3, 0)
    await bench.write("SPY_ADDR", spy_address(5, 127, 1))
    await bench.read("SPY_DATA")
    assert await bench.read("SPY_ADDR") == spy_address(5, 0)

    # Runs of reads and writes, queued back to back
    for _ in range(12):
        buffer = rng.randrange(SPY_BUFFERS)
        step = rng.randrange(SPY_STEPS)
        await bench.write("SPY_ADDR", buffer << 8 | step)
        count = rng.randrange(1, 60)
        for _ in range(count):
            if buffer < SPY_LINK_BUFFERS and rng.random() < 0.5:
                bench.apb.write_nowait(data, rng.getrandbits(32))
            else:
                bench.apb.read_nowait(data)
        await bench.apb.wait()
        bench.apb.clear()
        assert await bench.read("SPY_ADDR") == buffer << 8 | (step + count) % SPY_STEPS
    await bench.finish(spy_data_reads=100, spy_data_writes=50, spy_pulses=250)


@cocotb.test()
async def spy_refusals(dut):
    """Every refusal of the buffer access and of SPY_ADDR: no wait state, pslverr_o, APB_ERRORS, no effect."""
    bench = Bench(dut, 20_000)
    await bench.start()
    data = REG["SPY_DATA"].offset
    errors = 0

    async def refused(accesses):
        nonlocal errors
        before = await bench.read("SPY_ADDR")
        trace = await trace_accesses(bench, accesses)
        for index in range(len(accesses)):
            access = access_cycles(trace, index)
            assert [(t["pready"], t["pslverr"], t["prdata"]) for t in access] == [(1, 1, 0)], f"access {index}"
        assert not pulses(trace, "read") and not pulses(trace, "write")
        assert not any(t["spy_valid"] for t in trace)
        assert await bench.read("SPY_ADDR") == before
        errors += len(accesses)

    # Playback owns the read port of the link buffers, the trace the write port
    await bench.write("SPY_ADDR", spy_address(0, 9))
    await RisingEdge(dut.clk_i)
    bench.set_spy_status(play_on=1)
    await refused([(data, False, 0, 0), (data, True, 1, 0xF), (data, True, 2, 0x0)])
    await RisingEdge(dut.clk_i)
    bench.set_spy_status(play_on=0, armed=1)
    await refused([(data, True, 3, 0xF)])
    await bench.read("SPY_DATA")
    assert await bench.read("SPY_ADDR") == spy_address(0, 9, 1)

    # Frame buffers are read-only, and playback does not own them
    await RisingEdge(dut.clk_i)
    bench.set_spy_status(play_on=1, armed=0)
    await bench.write("SPY_ADDR", spy_address(4, 20))
    await refused([(data, True, 4, 0xF)])
    await bench.read("SPY_DATA")
    await RisingEdge(dut.clk_i)
    bench.set_spy_status(play_on=0)
    await bench.write("SPY_ADDR", spy_address(5, 127, 1))
    await refused([(data, True, 5, 0xF)])

    # Buffer numbers 6 and 7, unless byte 1 is not written
    spy_addr = REG["SPY_ADDR"].offset
    await refused([(spy_addr, True, 0x600, 0xF), (spy_addr, True, 0x7FF, 0x2)])
    await bench.write("SPY_ADDR", 0x7FE, strobe=0x1)
    assert await bench.read("SPY_ADDR") == spy_address(5, 127)
    await bench.write("SPY_ADDR", 0x2FF, strobe=0x2)
    assert await bench.read("SPY_ADDR") == spy_address(2, 127)

    # With ON and ARMED low, link words take writes again
    await bench.write("SPY_DATA", 6)
    assert await bench.read("SPY_ADDR") == spy_address(2, 127, 1)

    # ON follows an ENABLE write from the next cycle, which is the setup cycle of a read right behind it
    playback_ctrl = REG["PLAYBACK_CTRL"].offset
    await bench.write("SPY_ADDR", spy_address(1, 40))
    trace = await trace_accesses(bench, [(playback_ctrl, True, 0x1, 0xF), (data, False, 0, 0), (data, True, 7, 0xF)])
    assert [(t["index"], t["phase"]) for t in trace[:3]] == [(0, "setup"), (0, "access"), (1, "setup")]
    for index in (1, 2):
        access = access_cycles(trace, index)
        assert [(t["pready"], t["pslverr"], t["prdata"]) for t in access] == [(1, 1, 0)], f"access {index} with ENABLE"
    assert not pulses(trace, "read") and not pulses(trace, "write")
    errors += 2
    assert await bench.read("PLAYBACK_STATUS") & 1 == 1
    assert await bench.read("SPY_ADDR") == spy_address(1, 40)

    # A disable with no cadence in flight frees the read port for a read set up in the next cycle
    trace = await trace_accesses(bench, [(playback_ctrl, True, 0x0, 0xF), (data, False, 0, 0)])
    assert [(t["index"], t["phase"]) for t in trace[:3]] == [(0, "setup"), (0, "access"), (1, "setup")]
    access = access_cycles(trace, 1)
    assert [(t["pready"], t["pslverr"]) for t in access] == [(0, 0)] * 5 + [(1, 0)]
    assert len(pulses(trace, "read")) == 1 and access[-1]["prdata"] == bench.spy_returned[-1][0]
    assert await bench.read("PLAYBACK_STATUS") & 1 == 0
    assert await bench.read("SPY_ADDR") == spy_address(1, 40, 1)

    assert await bench.read("APB_ERRORS") == errors
    await bench.finish(spy_refused_reads=2, spy_refused_writes=6, errors=errors)


@cocotb.test()
async def spy_read_after_reset(dut):
    """A SPY_DATA read whose access phase is under way when rst_ni rises has six wait states."""
    bench = Bench(dut, 4_000)
    await bench.start()
    clk = dut.clk_i

    for _ in range(2):
        await RisingEdge(clk)
        await Timer(500, "ps")
        dut.rst_ni.value = 0
        dut.psel_i.value = 1
        dut.penable_i.value = 1
        dut.pwrite_i.value = 0
        dut.paddr_i.value = REG["SPY_DATA"].offset
        await bench.idle(3)
        dut.rst_ni.value = 1
        record = []
        for _ in range(10):
            await FallingEdge(clk)
            await ReadOnly()
            access = unpack_fields(value_of(dut.spy_access_o), SPY_ACCESS_LAYOUT)
            record.append((value_of(dut.pready_o), access["read"], value_of(dut.prdata_o), value_of(dut.pslverr_o)))
            if value_of(dut.pready_o):
                break
        await RisingEdge(clk)
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        assert [r[0] for r in record] == [0, 0, 0, 0, 0, 0, 1], "pready_o after reset"
        assert [r[1] for r in record] == [0, 0, 1, 0, 0, 0, 0], "read pulse after reset"
        assert record[-1][2:] == (bench.spy_returned[-1][0], 0)
        assert await bench.read("SPY_ADDR") == spy_address(0, 0, 1)
    await bench.finish(late_spy_reads=2)


@cocotb.test()
async def spy_counters(dut):
    """CAPTURES, PLAY_CADENCES and PLAY_DISCARDED: increments, a clear in their cycle, saturation."""
    bench = Bench(dut, 8_000)
    await bench.start()
    rng = bench.rng

    counts = Counter()
    for _ in range(200):
        fields = {name: rng.getrandbits(width) for name, width in SPY_CNT_LAYOUT}
        await bench.pulse(spy_cnt_i=pack_fields(SPY_CNT_LAYOUT, **fields))
        counts["CAPTURES"] += fields["captured"]
        counts["PLAY_CADENCES"] += fields["played"]
        for n in range(NUM_LINKS):
            counts[f"PLAY_DISCARDED[{n}]"] += fields["discarded"] >> n & 1
    for name in SPY_COUNTERS:
        assert await bench.read(name) == counts[name], name
    for reg in COUNTER_REGS:
        if reg.name not in SPY_COUNTERS:
            assert await bench.read(reg.offset) == 0, reg.name

    # A clear in the cycle of an increment keeps that increment
    await ctrl_clear_with(bench, 0, 0, spy=pack_fields(SPY_CNT_LAYOUT, captured=1, discarded=0b1010))
    expected = {"CAPTURES": 1, "PLAY_CADENCES": 0, "PLAY_DISCARDED[0]": 0}
    expected.update({"PLAY_DISCARDED[1]": 1, "PLAY_DISCARDED[2]": 0, "PLAY_DISCARDED[3]": 1})
    for name, value in expected.items():
        assert await bench.read(name) == value, name

    await saturate(
        bench,
        SPY_COUNTERS,
        dut.u_regs.u_counters.gen_spy,
        lambda name: rng.randrange(1, 40),
        300,
        lambda: rng.choice(SPY_COUNTERS),
    )
    await bench.finish(saturated_increments=100, clears=1, clear_meets_spy=1)


@cocotb.test()
async def spy_traffic(dut):
    """Random capture and playback accesses against a changing gpf_spy status, with resets, checked by the
    scoreboard in every cycle."""
    bench = Bench(dut, 80_000)
    await bench.start()
    rng = bench.rng
    stop = {"now": False}
    task = cocotb.start_soon(drive_increments(bench, 0.2, stop))
    spy_regs = [REG[name] for name in SPY_SETTINGS + ["CAPTURE_STATUS", "PLAYBACK_STATUS", "SPY_DATA"]]

    for _ in range(8):
        accesses = []
        for _ in range(rng.randrange(60, 120)):
            choice = rng.random()
            if choice < 0.25:
                accesses.append((REG["SPY_DATA"].offset, False, 0, 0))
            elif choice < 0.4:
                accesses.append((REG["SPY_DATA"].offset, True, rng.getrandbits(32), rng.randrange(16)))
            elif choice < 0.5:
                buffer = rng.choice([0, 1, 2, 3, 4, 5, 6, 7, 0, 1])
                accesses.append((REG["SPY_ADDR"].offset, True, buffer << 8 | rng.getrandbits(8), 0xF))
            elif choice < 0.6:
                accesses.append((REG["CAPTURE_CTRL"].offset, True, rng.getrandbits(6), rng.randrange(16)))
            elif choice < 0.75:
                reg = rng.choice(spy_regs)
                accesses.append((reg.offset, True, rng.getrandbits(32), rng.randrange(16)))
            else:
                accesses.append((rng.choice(spy_regs).offset, False, 0, 0))
        for start in range(0, len(accesses), 8):
            await RisingEdge(dut.clk_i)
            bench.set_spy_status(
                play_on=int(rng.random() < 0.3), armed=int(rng.random() < 0.3), busy=int(rng.random() < 0.4)
            )
            await trace_accesses(bench, accesses[start : start + 8], after=0)

        # Reads queued across a reset, some of them under way when it is released
        await RisingEdge(dut.clk_i)
        bench.set_spy_status(play_on=0, armed=0, busy=0)
        for _ in range(rng.randrange(4, 12)):
            bench.apb.read_nowait(rng.choice([REG["SPY_DATA"], REG["SPY_ADDR"], REG["CAPTURE_CTRL"]]).offset)
        await bench.idle(rng.randrange(0, 20))
        await bench.reset(rng.randrange(1, 4))
        await bench.apb.wait()
        bench.apb.clear()

    stop["now"] = True
    await task
    await bench.finish(
        spy_data_reads=100,
        spy_data_writes=20,
        spy_refused_reads=10,
        spy_refused_writes=20,
        spy_arms=5,
        spy_stops=5,
        late_spy_reads=1,
    )


# RUNNERS
REGS_TESTS = [
    "reset_values",
    "shadow_write_read",
    "access_errors",
    "commit_with_events",
    "commit_immediate",
    "commit_deferred",
    "counters",
    "pup_settings_commit",
    "halo_settings_commit",
    "halo_counters",
    "jet_settings",
    "jet_counters",
    "tau_settings",
    "tau_counters",
    "clear_meets_both_lanes",
    "event_counters_saturate",
    "hist_registers",
    "hist_window",
    "reads_with_changing_wdata",
    "hist_while_busy",
    "first_cycle_after_reset",
    "reset_during_traffic",
    "spy_registers",
    "spy_status_reads",
    "spy_data_access",
    "spy_refusals",
    "spy_read_after_reset",
    "spy_counters",
    "spy_traffic",
]
UNIT = Path(__file__).resolve().parent
RTL = ["rtl/gpf_pkg.sv", "rtl/gpf_counter.sv", "rtl/gpf_regs_counters.sv", "rtl/gpf_regs_spy.sv", "rtl/gpf_regs.sv"]


def test_regs():
    run_cocotb(
        name="regs/gpf_regs",
        toplevel="tb_regs",
        test_module="test_regs",
        filelist=None,
        sources=[*RTL, UNIT / "tb_regs.sv"],
        testcase=REGS_TESTS,
    )


def test_regs_counter_saturation():
    run_cocotb(
        name="regs/gpf_counter_w8",
        toplevel="tb_counter",
        test_module="test_regs",
        filelist=None,
        sources=["rtl/gpf_counter.sv", UNIT / "tb_counter.sv"],
        parameters={"Width": 8, "IncW": 7},
        testcase="counter_saturation",
    )


def header_checks():
    """Pairs of a C expression from the software header and the value the map gives it."""
    checks = []
    for reg in REGISTERS:
        if reg in COUNTER_REGS:
            continue
        if reg.array:
            table, index = reg.array
            checks.append((f"GPF_REG_{table}({index})", reg.offset))
            reset = f"GPF_{table}_RESET({index})" if table.endswith("RES") else f"GPF_{table}_RESET"
            checks.append((reset, reg.reset))
            prefix = f"GPF_{table}"
        else:
            checks.append((f"GPF_REG_{reg.name}", reg.offset))
            checks.append((f"GPF_{reg.name}_RESET", reg.reset))
            prefix = f"GPF_{reg.name}"
        for f in reg.fields:
            checks.append((f"{prefix}_{f.name.upper()}_SHIFT", f.lsb))
            checks.append((f"{prefix}_{f.name.upper()}_MASK", f.mask))
    for n in range(NUM_LINKS):
        for name in LINK_COUNTERS:
            checks.append((f"GPF_REG_LINK({n}, GPF_LINK_{name})", REG[f"LINK{n}_{name}"].offset))
    for name in EVENT_COUNTERS + HALO_COUNTERS + JET_COUNTERS + TAU_COUNTERS + SPY_COUNTERS[:2]:
        checks.append((f"GPF_REG_{name}", REG[name].offset))
    for n in range(NUM_LINKS):
        checks.append((f"GPF_REG_PLAY_DISCARDED({n})", REG[f"PLAY_DISCARDED[{n}]"].offset))
    modes = ["IMMEDIATE", "NEXT", "CROSSING", "ERROR"]
    checks += [(f"GPF_CAPTURE_MODE_{name}", mode) for mode, name in enumerate(modes)]
    checks += [(f"GPF_SPY_BUFFER_LINK({n})", n) for n in range(NUM_LINKS)]
    checks += [("GPF_SPY_BUFFER_FRAME_A", 4), ("GPF_SPY_BUFFER_FRAME_B", 5), ("GPF_SPY_WORDS", 128)]
    lanes = ["MAIN", "PUP", "JET", "TAU"]
    checks += [(f"GPF_SPY_LANE_{name}", lane) for lane, name in enumerate(lanes)]
    checks.append(("GPF_COUNTER_MAX", COUNTER_MAX))
    for reg in WINDOW:
        h, b = reg.array[1]
        checks.append((f"GPF_REG_HIST_WINDOW({h}, {b})", reg.offset))
    for h in range(NUM_HIST):
        checks.append((f"GPF_HIST_WIDTH_SHIFT({h})", 2 * h))
        checks.append((f"GPF_HIST_WIDTH_MASK({h})", 3 << 2 * h))
    names = ["TRACKS", "HADRONIC", "EM", "MUONS", "BUILT", "MAIN_KEPT", "PUP_KEPT", "PV_CHARGED"]
    checks += [(f"GPF_HIST_{name}", h) for h, name in enumerate(names)]
    checks.append(("GPF_HIST_COUNT", NUM_HIST))
    checks.append(("GPF_HIST_BINS", HIST_BINS))
    return checks


def test_regs_header():
    header = Path(__file__).resolve().parents[3] / "sw" / "gpf_regs.h"
    work = BUILD_ROOT / "regs" / "header"
    work.mkdir(parents=True, exist_ok=True)
    checks = header_checks()
    lines = [f'  printf("%lu\\n", (unsigned long)({expr}));' for expr, _ in checks]
    source = work / "check_header.c"
    source.write_text(
        f'#include <stdio.h>\n#include "{header}"\n#include "{header}"\n\n'
        "int main(void) {\n" + "\n".join(lines) + "\n  return 0;\n}\n"
    )
    binary = work / "check_header"
    subprocess.run(
        ["gcc", "-std=c99", "-Wall", "-Wextra", "-pedantic", "-Werror", "-o", str(binary), str(source)],
        check=True,
    )
    output = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout.split()
    assert len(output) == len(checks)
    wrong = [f"{expr} = {int(got)}, map gives {want}" for (expr, want), got in zip(checks, output) if int(got) != want]
    assert not wrong, "\n".join(wrong)
