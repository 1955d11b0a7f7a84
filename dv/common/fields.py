class Layout:
    def __init__(self, fields):
        self.fields = [(name, width, signed) for name, width, signed in fields]
        self.width = sum(width for _, width, _ in self.fields)

    def pack(self, values):
        word = 0
        for name, width, _ in self.fields:
            word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        values = {}
        shift = self.width
        for name, width, signed in self.fields:
            shift -= width
            value = (word >> shift) & ((1 << width) - 1)
            if signed and value >> (width - 1):
                value -= 1 << width
            values[name] = value
        return values


def pack_array(values, width):
    return sum((value & ((1 << width) - 1)) << (width * i) for i, value in enumerate(values))


def pack_lanes(lanes, layout):
    return sum(layout.pack(lane) << (layout.width * i) for i, lane in enumerate(lanes))


def unpack_lanes(word, layout, count):
    mask = (1 << layout.width) - 1
    return [layout.unpack((word >> (layout.width * i)) & mask) for i in range(count)]


SLOT = Layout([("active", 1, False), ("first", 1, False), ("last", 1, False), ("slot", 6, False)])
TRACK = Layout(
    [
        ("charge", 1, False),
        ("quality", 4, False),
        ("d0", 8, True),
        ("z0", 12, True),
        ("core", 1, False),
        ("phi", 10, True),
        ("eta", 10, True),
        ("pt", 16, False),
    ]
)
LANE = Layout(
    [
        ("valid", 1, False),
        ("pt", 16, False),
        ("eta", 10, True),
        ("phi", 10, True),
        ("id", 3, False),
        ("index", 7, False),
        ("z0", 12, True),
        ("d0", 8, True),
        ("quality", 4, False),
        ("pv", 1, False),
        ("weight", 9, False),
    ]
)
DESC = Layout(
    [
        ("bx", 12, False),
        ("flags", 20, False),
        ("vtx_missing", 1, False),
        ("commit", 1, False),
        ("capture", 1, False),
        ("set", 2, False),
        ("built", 7, False),
        ("suppressed", 7, False),
        ("objects", 32, False),  # link n in bits 8n to 8n + 7
    ]
)
# Event record of the PUPPI framer's slot tap, as the jet and tau units take it
TAP_EVT = Layout([("bx", 12, False), ("flags", 20, False), ("vtx_missing", 1, False), ("halo", 2, False),
                  ("commit", 1, False), ("capture", 1, False), ("written", 1, False), ("emitted", 7, False)])
ITEM = Layout([("valid", 1, False), ("key", 24, False), ("word", 64, False)])
CFG = Layout(
    [
        ("center_eta", 12, True),
        ("center_phi", 11, True),
        ("core_eta_half", 9, False),
        ("core_phi_half", 9, False),
        ("halo_eta", 9, False),
        ("halo_phi", 9, False),
        ("chs_enable", 1, False),
        ("weight_threshold", 9, False),
        ("pt_threshold", 5 * 14, False),
        ("band_edge", 3 * 11, False),
        ("dz_cut", 4 * 10, False),
        ("had_dr2_max", 16, False),
        ("em_dr2_max", 16, False),
        ("mu_dr2_max", 16, False),
        ("ele_quality_min", 4, False),
        ("ele_ep_tolerance", 8, False),
        ("res_k", 8, False),
        ("had_res", 16 * 16, False),
        ("em_res", 16 * 16, False),
        ("rmin_sq", 16, False),
        ("r0_sq", 16, False),
        ("median", 4 * 16, False),
        ("rms", 4 * 16, False),
    ]
)
PUP_CFG = Layout([("weight_threshold", 9, False), ("pt_threshold", 5 * 14, False)])
CLUSTER = Layout(
    [
        ("quality", 4, False),
        ("core", 1, False),
        ("phi", 10, True),
        ("eta", 10, True),
        ("pt", 16, False),
    ]
)
MUON = Layout(
    [
        ("quality", 4, False),
        ("charge", 1, False),
        ("core", 1, False),
        ("phi", 10, True),
        ("eta", 10, True),
        ("pt", 16, False),
    ]
)
HAD_LINK = Layout([("linked", 1, False), ("cluster", 5, False)])
EM_LINK = Layout([("linked", 1, False), ("track", 5, False), ("ele_ok", 1, False)])
MU_LINK = Layout([("linked", 1, False), ("track", 5, False)])


def cfg_default():
    """Field values of cfg_default() in gpf_pkg, arrays packed, ready for CFG.pack."""
    return {
        "center_eta": 0,
        "center_phi": 0,
        "core_eta_half": 172,
        "core_phi_half": 80,
        "halo_eta": 72,
        "halo_phi": 72,
        "chs_enable": 1,
        "weight_threshold": 26,
        "pt_threshold": pack_array([4] * 5, 14),
        "band_edge": pack_array([344, 573, 688], 11),
        "dz_cut": pack_array([8, 12, 16, 24], 10),
        "had_dr2_max": 2101,
        "em_dr2_max": 525,
        "mu_dr2_max": 132,
        "ele_quality_min": 8,
        "ele_ep_tolerance": 8,
        "res_k": 0x20,
        "had_res": pack_array([16 + 8 * i for i in range(16)], 16),
        "em_res": pack_array([8 + 4 * i for i in range(16)], 16),
        "rmin_sq": 5,
        "r0_sq": 4727,
        "median": pack_array([1024] * 4, 16),
        "rms": pack_array([512] * 4, 16),
    }
