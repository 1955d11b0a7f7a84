from .stimulus import LINKS

REG = {
    "ID": 0x000,
    "VERSION": 0x004,
    "CTRL": 0x008,
    "COMMIT": 0x00C,
    "STATUS": 0x010,
    "EXPECTED_BX": 0x014,
    "REGION_CENTER": 0x040,
    "REGION_CORE": 0x044,
    "REGION_HALO": 0x048,
    "SUPPRESS": 0x04C,
    "THR_HADRON": 0x050,
    "THR_ELECTRON": 0x054,
    "THR_MUON": 0x058,
    "THR_NEUTRAL": 0x05C,
    "THR_PHOTON": 0x060,
    "BAND_EDGE01": 0x064,
    "BAND_EDGE2": 0x068,
    "DZ_CUT01": 0x06C,
    "DZ_CUT23": 0x070,
    "HAD_DR2": 0x074,
    "EM_DR2": 0x078,
    "MU_DR2": 0x07C,
    "ELE_TAG": 0x080,
    "RES_K": 0x084,
    "PUPPI_R2": 0x088,
    "HALO_CTRL": 0x08C,
    "PUP_SUPPRESS": 0x0B0,
    "PUP_THR_HADRON": 0x0B4,
    "PUP_THR_ELECTRON": 0x0B8,
    "PUP_THR_MUON": 0x0BC,
    "PUP_THR_NEUTRAL": 0x0C0,
    "PUP_THR_PHOTON": 0x0C4,
    "JET_SEED": 0x0C8,
    "JET_CONE": 0x0CC,
    "JET_HT": 0x0D0,
    "TAU_SEED": 0x0D4,
    "TAU_CONE": 0x0D8,
    "TAU_ISO": 0x0DC,
    "HIST_CTRL": 0x018,
    "HIST_WIDTHS": 0x01C,
    "HIST_STATUS": 0x020,
    "HIST_EVENTS": 0x024,
}
REG.update({f"PUPPI_MEDIAN{band}": 0x090 + 4 * band for band in range(4)})
REG.update({f"PUPPI_RMS{band}": 0x0A0 + 4 * band for band in range(4)})
REG.update({f"HAD_RES{entry}": 0x100 + 4 * entry for entry in range(16)})
REG.update({f"EM_RES{entry}": 0x140 + 4 * entry for entry in range(16)})

VERSION = 0x00010600

# Reset value and writable bits of the jet settings
JET_SETTINGS = {
    "JET_SEED": (20, 0x0000_3FFF),
    "JET_CONE": (8404, 0x0000_FFFF),
    "JET_HT": (120 | 550 << 16, 0x07FF_FFFF),
}

# Reset value and writable bits of the tau settings
TAU_SETTINGS = {
    "TAU_SEED": (20, 0x0000_3FFF),
    "TAU_CONE": (525 | 8404 << 16, 0xFFFF_FFFF),
    "TAU_ISO": (64, 0x0000_00FF),
}

HIST_WINDOW = 0x400
HISTOGRAMS = 8
HIST_BINS = 32
HIST_RESET_WIDTHS = 0x6A01  # 1, 0, 0, 0, 2, 2, 2, 1 for h = 0 to 7
HIST_PENDING = 1 << 0
HIST_SWAP = 1 << 0

STATUS_LOCKED = 1 << 0
STATUS_COMMIT_BUSY = 1 << 1
STATUS_COMMIT_PENDING = 1 << 2

LINK_COUNTERS = ("BX_MISMATCH", "TRUNCATED", "OVERLONG", "MISSING", "FRAMING", "DISCARDED", "ACCEPTED", "OUTSIDE",
                 "OVERFLOW")
EVENT_COUNTERS = ("EVENTS", "FRAMES", "FRAMES_DROPPED", "LOCK_LOST", "VERTEX_MISSING", "APB_ERRORS", "CAND_BUILT",
                  "CAND_SUPPRESSED", "CAND_TRUNCATED", "CAND_EMITTED", "PUP_FRAMES", "PUP_FRAMES_DROPPED",
                  "PUP_CAND_EMITTED", "PUP_CAND_TRUNCATED", "PUP_CAND_SUPPRESSED")
HALO_COUNTERS = ("HALO_MINUS_FLAGGED", "HALO_MINUS_STORED", "HALO_MINUS_DISCARDED", "HALO_PLUS_FLAGGED",
                 "HALO_PLUS_STORED", "HALO_PLUS_DISCARDED", "HALO_SENT", "HALO_LATE")
JET_COUNTERS = ("JET_FRAMES", "JET_FRAMES_DROPPED", "JET_JETS", "JET_UNCLUSTERED", "JET_LOST_SEEDS")
TAU_COUNTERS = ("TAU_FRAMES", "TAU_FRAMES_DROPPED", "TAU_TAUS", "TAU_ISOLATED", "TAU_LOST_SEEDS")

COUNTERS = {}
for link, prefix in enumerate(LINKS):
    for index, name in enumerate(LINK_COUNTERS):
        COUNTERS[f"{prefix.upper()}_{name}"] = 0x200 + 0x40 * link + 4 * index
for index, name in enumerate(EVENT_COUNTERS):
    COUNTERS[name] = 0x300 + 4 * index
for index, name in enumerate(HALO_COUNTERS):
    COUNTERS[name] = 0x340 + 4 * index
for index, name in enumerate(JET_COUNTERS):
    COUNTERS[name] = 0x360 + 4 * index
for index, name in enumerate(TAU_COUNTERS):
    COUNTERS[name] = 0x374 + 4 * index


def region_center(eta, phi):
    return (eta & 0xFFF) | (phi & 0x7FF) << 16


def region_core(eta_half, phi_half):
    return (eta_half & 0x1FF) | (phi_half & 0x1FF) << 16


def region_halo(eta, phi):
    return (eta & 0x1FF) | (phi & 0x1FF) << 16


def pup_suppress(weight_threshold):
    return (weight_threshold & 0x1FF) << 16


def halo_ctrl(send=False, minus=False, plus=False):
    return int(send) | int(minus) << 1 | int(plus) << 2


def jet_seed(threshold):
    return threshold & 0x3FFF


def jet_cone(dr2):
    return dr2 & 0xFFFF


def jet_ht(threshold, eta):
    return (threshold & 0xFFFF) | (eta & 0x7FF) << 16


def tau_seed(threshold):
    return threshold & 0x3FFF


def tau_cone(signal_dr2, iso_dr2):
    return (signal_dr2 & 0xFFFF) | (iso_dr2 & 0xFFFF) << 16


def tau_iso(rel_iso):
    return rel_iso & 0xFF


def hist_window(histogram, bin_index):
    return HIST_WINDOW + 128 * histogram + 4 * bin_index


def hist_widths(widths):
    """HIST_WIDTHS word from the eight bin widths, h = 0 first."""
    word = 0
    for histogram, width in enumerate(widths):
        word |= (width & 0x3) << (2 * histogram)
    return word


def is_hist_address(address):
    register = address & 0xFFC
    return 0x018 <= register <= 0x024 or HIST_WINDOW <= register < HIST_WINDOW + 128 * HISTOGRAMS

# LINK CAPTURE AND PLAYBACK
REG.update({
    "CAPTURE_CTRL": 0x800,
    "CAPTURE_BX": 0x804,
    "CAPTURE_MASK": 0x808,
    "CAPTURE_STATUS": 0x80C,
    "PLAYBACK_CTRL": 0x810,
    "PLAYBACK_BX": 0x814,
    "PLAYBACK_STATUS": 0x818,
    "SPY_ADDR": 0x820,
    "SPY_DATA": 0x824,
    "SPY_FLAGS": 0x828,
})

CAPTURE_ARM = 1 << 0
CAPTURE_ABORT = 1 << 1
CAPTURE_MODE_LOW = 4
MODE_IMMEDIATE, MODE_NEXT, MODE_CROSSING, MODE_ERROR = range(4)
CAPTURE_MASK_ALL = 0xFFFFF
FLAG_BITS = {"bx_mismatch": 0, "truncated": 1, "overlong": 2, "missing": 3, "framing": 4}

STATUS_ARMED = 1 << 0
STATUS_MARKED = 1 << 1
STATUS_DONE = 1 << 2
STATUS_BUSY = 1 << 3
STATUS_ABORTED = 1 << 4
STATUS_LATE = 1 << 5
STATUS_BANK = 1 << 6

PLAYBACK_ENABLE = 1 << 0
PLAYBACK_BANK = 1 << 1
PLAYBACK_REWRITE = 1 << 2
PLAYBACK_ON = 1 << 0
PLAYBACK_SOURCE = 1 << 1
PLAYBACK_STATUS_BANK = 1 << 2

FLAG_TAKEN = 1 << 0
FLAG_TUSER = 1 << 1
FLAG_TLAST = 1 << 2

BUFFER_WORDS = 128
BANK_WORDS = 48
BANK_STRIDE = 64
FRAME_A, FRAME_B = 4, 5
SPY_BUFFERS = 6

# Words of each frame buffer, with the lane whose frame lands there (main, PUPPI, jet, tau)
FRAME_SPANS = {
    FRAME_A: ((0, 48, 0), (64, 20, 2)),
    FRAME_B: ((0, 48, 1), (64, 10, 3)),
}

SPY_COUNTERS = ("CAPTURES", "PLAY_CADENCES") + tuple(f"PLAY_DISCARDED{link}" for link in range(len(LINKS)))
for index, name in enumerate(SPY_COUNTERS):
    COUNTERS[name] = 0x388 + 4 * index


def capture_ctrl(mode, arm=True, abort=False):
    return int(arm) | int(abort) << 1 | (mode & 0x3) << CAPTURE_MODE_LOW


def capture_fields(status):
    """CAPTURE_STATUS split into its fields."""
    return {
        "armed": status & 1,
        "marked": status >> 1 & 1,
        "done": status >> 2 & 1,
        "busy": status >> 3 & 1,
        "aborted": status >> 4 & 1,
        "late": status >> 5 & 1,
        "bank": status >> 6 & 1,
        "mode": status >> 8 & 0x3,
        "landed": status >> 12 & 0xF,
        "dropped": status >> 16 & 0xF,
        "bx": status >> 20 & 0xFFF,
    }


def flag_bit(link, flag):
    return 1 << (5 * link + FLAG_BITS[flag])


def playback_ctrl(enable=True, bank=0, rewrite=False):
    return int(enable) | (bank & 1) << 1 | int(rewrite) << 2


def spy_addr(buffer, word=0, half=0):
    return (half & 1) | (word & 0x7F) << 1 | (buffer & 0x7) << 8
