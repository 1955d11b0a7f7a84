from dataclasses import dataclass

# CONSTANTS
BX_PER_ORBIT = 3564
BX_PER_EVENT = 6
EVENT_CYCLES = 48
HEADER_WINDOW = 8       # phases 0 to 7
LATE_LIMIT = 47         # last phase at which a late header still flags the event
CLOSE_PHASE = 60
DECISION_PHASE = 253
HEADER_PHASE = 256
QUIET_CYCLES = 8
EARLY_CYCLES = 7
LOSS_RUN = 4

FRAME_WORDS = 48
SLOTS = 46
OUTPUT_BUFFER_WORDS = 96
HEADER_TAG = 0xA5
TRAILER_TAG = 0x5A
PUP_HEADER_TAG = 0xC3
PUP_TRAILER_TAG = 0x3C

JET_FRAME_WORDS = 20
JET_SLOTS = 16
JET_BUFFER_WORDS = 40
JET_DECISION_PHASE = 361
JET_HEADER_PHASE = 364
JET_HEADER_TAG = 0x96
JET_TRAILER_TAG = 0x69

TAU_FRAME_WORDS = 10
TAU_SLOTS = 8
TAU_BUFFER_WORDS = 20
TAU_DECISION_PHASE = 378
TAU_HEADER_PHASE = 381
TAU_HEADER_TAG = 0xE1
TAU_TRAILER_TAG = 0x1E

LINKS = ("TRK", "HAD", "EM", "MU")
SIDES = ("minus", "plus")
TRK, HAD, EM, MU = range(4)
CAPACITY = (32, 24, 16, 4)
FLAG_NAMES = ("bx_mismatch", "truncated", "overlong", "missing", "framing")

PT_OUT_MAX = 16383
ETA_OUT_MIN, ETA_OUT_MAX = -2048, 2047
Z0_OUT_MIN, Z0_OUT_MAX = -512, 511
PHI_HALF_TURN = 720
PHI_TURN = 1440

ID_NEUTRAL, ID_PHOTON, ID_HMINUS, ID_HPLUS = 0, 1, 2, 3
ID_EMINUS, ID_EPLUS, ID_MUMINUS, ID_MUPLUS = 4, 5, 6, 7
THRESHOLD_CLASS = {0: "thr_neutral", 1: "thr_photon", 2: "thr_hadron", 3: "thr_hadron",
                   4: "thr_electron", 5: "thr_electron", 6: "thr_muon", 7: "thr_muon"}
PUP_THRESHOLD_CLASS = {pid: f"pup_{name}" for pid, name in THRESHOLD_CLASS.items()}


def bx_advance(bx):
    advanced = bx + BX_PER_EVENT
    return advanced - BX_PER_ORBIT if advanced >= BX_PER_ORBIT else advanced


# BIT FIELDS
def get_field(word, low, width):
    return (word >> low) & ((1 << width) - 1)


def get_signed(word, low, width):
    value = get_field(word, low, width)
    return value - (1 << width) if value >> (width - 1) else value


def put_field(value, low, width, name="field"):
    if not 0 <= value < (1 << width):
        raise ValueError(f"{name}={value} does not fit in {width} unsigned bits")
    return value << low


def put_signed(value, low, width, name="field"):
    if not -(1 << (width - 1)) <= value < (1 << (width - 1)):
        raise ValueError(f"{name}={value} does not fit in {width} signed bits")
    return (value & ((1 << width) - 1)) << low


# LINK WORDS
@dataclass(frozen=True)
class LinkHeader:
    bx: int
    count: int


@dataclass(frozen=True)
class Track:
    pt: int
    eta: int
    phi: int
    z0: int = 0
    d0: int = 0
    quality: int = 0
    charge: int = 1


@dataclass(frozen=True)
class Cluster:
    pt: int
    eta: int
    phi: int
    quality: int = 0


@dataclass(frozen=True)
class Muon:
    pt: int
    eta: int
    phi: int
    charge: int = 1
    quality: int = 0


@dataclass(frozen=True)
class Vertex:
    z0: int


def pack_link_header(header):
    return put_field(header.bx, 0, 12, "bx") | put_field(header.count, 16, 8, "count")


def unpack_link_header(word):
    return LinkHeader(bx=get_field(word, 0, 12), count=get_field(word, 16, 8))


def _pack_position(obj):
    return (put_field(obj.pt, 0, 16, "pt") | put_signed(obj.eta, 16, 12, "eta")
            | put_signed(obj.phi, 28, 11, "phi"))


def pack_track(track):
    return (_pack_position(track) | put_signed(track.z0, 39, 12, "z0")
            | put_signed(track.d0, 51, 8, "d0") | put_field(track.quality, 59, 4, "quality")
            | put_field(track.charge, 63, 1, "charge"))


def unpack_track(word):
    return Track(pt=get_field(word, 0, 16), eta=get_signed(word, 16, 12), phi=get_signed(word, 28, 11),
                 z0=get_signed(word, 39, 12), d0=get_signed(word, 51, 8),
                 quality=get_field(word, 59, 4), charge=get_field(word, 63, 1))


def pack_cluster(cluster):
    return _pack_position(cluster) | put_field(cluster.quality, 39, 4, "quality")


def unpack_cluster(word):
    return Cluster(pt=get_field(word, 0, 16), eta=get_signed(word, 16, 12), phi=get_signed(word, 28, 11),
                   quality=get_field(word, 39, 4))


def pack_muon(muon):
    return (_pack_position(muon) | put_field(muon.charge, 39, 1, "charge")
            | put_field(muon.quality, 40, 4, "quality"))


def unpack_muon(word):
    return Muon(pt=get_field(word, 0, 16), eta=get_signed(word, 16, 12), phi=get_signed(word, 28, 11),
                charge=get_field(word, 39, 1), quality=get_field(word, 40, 4))


def pack_vertex(vertex):
    return put_signed(vertex.z0, 0, 12, "z0")


def unpack_vertex(word):
    return Vertex(z0=get_signed(word, 0, 12))


PACKERS = {Track: pack_track, Cluster: pack_cluster, Muon: pack_muon, Vertex: pack_vertex}
UNPACKERS = (unpack_track, unpack_cluster, unpack_cluster, unpack_muon)


def pack_object(obj):
    return PACKERS[type(obj)](obj)


# OUTPUT CANDIDATE WORD
@dataclass(frozen=True)
class OutputCandidate:
    pt: int
    eta: int
    phi: int
    pid: int
    z0: int = 0           # charged, 0.25 mm
    d0: int = 0           # charged
    quality: int = 0
    pv: int = 0           # charged
    weight: int = 0       # neutral, 1/256


def is_charged(pid):
    return pid >= ID_HMINUS


def pack_candidate(candidate):
    word = (put_field(candidate.pt, 0, 14, "pt") | put_signed(candidate.eta, 14, 12, "eta")
            | put_signed(candidate.phi, 26, 11, "phi") | put_field(candidate.pid, 37, 3, "id"))
    if is_charged(candidate.pid):
        word |= (put_signed(candidate.z0, 40, 10, "z0") | put_signed(candidate.d0, 50, 8, "d0")
                 | put_field(candidate.quality, 58, 4, "quality") | put_field(candidate.pv, 62, 1, "pv"))
    else:
        word |= put_field(candidate.weight, 40, 8, "weight") | put_field(candidate.quality, 48, 4, "quality")
    return word


def unpack_candidate(word):
    pid = get_field(word, 37, 3)
    common = dict(pt=get_field(word, 0, 14), eta=get_signed(word, 14, 12), phi=get_signed(word, 26, 11), pid=pid)
    if is_charged(pid):
        return OutputCandidate(**common, z0=get_signed(word, 40, 10), d0=get_signed(word, 50, 8),
                               quality=get_field(word, 58, 4), pv=get_field(word, 62, 1))
    return OutputCandidate(**common, weight=get_field(word, 40, 8), quality=get_field(word, 48, 4))


# FRAME HEADER AND TRAILER
@dataclass(frozen=True)
class FrameHeader:
    bx: int
    built: int
    emitted: int
    flags: tuple          # per link, a tuple of five bits in FLAG_NAMES order
    vtx_missing: int
    dropped: int
    halo_minus: int = 0
    halo_plus: int = 0


@dataclass(frozen=True)
class FrameTrailer:
    suppressed: int
    truncated: int
    crc: int


def pack_frame_header(header, tag=HEADER_TAG):
    word = (put_field(header.bx, 0, 12, "bx") | put_field(header.built, 16, 7, "built")
            | put_field(header.emitted, 24, 7, "emitted") | put_field(header.vtx_missing, 52, 1, "vtx_missing")
            | put_field(header.dropped, 53, 1, "dropped") | put_field(header.halo_minus, 54, 1, "halo_minus")
            | put_field(header.halo_plus, 55, 1, "halo_plus") | put_field(tag, 56, 8, "tag"))
    for link, bits in enumerate(header.flags):
        for position, bit in enumerate(bits):
            word |= put_field(bit, 32 + 5 * link + position, 1, FLAG_NAMES[position])
    return word


def unpack_frame_header(word):
    flags = tuple(tuple(get_field(word, 32 + 5 * link + position, 1) for position in range(5))
                  for link in range(4))
    return FrameHeader(bx=get_field(word, 0, 12), built=get_field(word, 16, 7), emitted=get_field(word, 24, 7),
                       flags=flags, vtx_missing=get_field(word, 52, 1), dropped=get_field(word, 53, 1),
                       halo_minus=get_field(word, 54, 1), halo_plus=get_field(word, 55, 1))


def frame_header_tag_ok(word, tag=HEADER_TAG):
    return get_field(word, 56, 8) == tag and get_field(word, 12, 4) == 0 and get_field(word, 23, 1) == 0 \
        and get_field(word, 31, 1) == 0


def pack_frame_trailer(trailer, tag=TRAILER_TAG):
    return (put_field(trailer.suppressed, 0, 8, "suppressed") | put_field(trailer.truncated, 8, 8, "truncated")
            | put_field(tag, 24, 8, "tag") | put_field(trailer.crc, 32, 32, "crc"))


def unpack_frame_trailer(word):
    return FrameTrailer(suppressed=get_field(word, 0, 8), truncated=get_field(word, 8, 8), crc=get_field(word, 32, 32))
