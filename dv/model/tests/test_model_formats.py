import numpy as np
import pytest

from gpf_model import formats
from gpf_model.formats import (Cluster, FrameHeader, FrameTrailer, LinkHeader, Muon, OutputCandidate, Track, Vertex)

RNG_SEED = 20511


def signed(rng, bits):
    return int(rng.integers(-(1 << (bits - 1)), 1 << (bits - 1)))


def unsigned(rng, bits):
    return int(rng.integers(0, 1 << bits))


# ROUND TRIPS
def test_link_words_round_trip():
    rng = np.random.default_rng(RNG_SEED)
    for _ in range(2000):
        header = LinkHeader(bx=int(rng.integers(0, 3564)), count=unsigned(rng, 8))
        assert formats.unpack_link_header(formats.pack_link_header(header)) == header
        track = Track(unsigned(rng, 16), signed(rng, 12), signed(rng, 11), signed(rng, 12), signed(rng, 8),
                      unsigned(rng, 4), unsigned(rng, 1))
        assert formats.unpack_track(formats.pack_track(track)) == track
        cluster = Cluster(unsigned(rng, 16), signed(rng, 12), signed(rng, 11), unsigned(rng, 4))
        assert formats.unpack_cluster(formats.pack_cluster(cluster)) == cluster
        muon = Muon(unsigned(rng, 16), signed(rng, 12), signed(rng, 11), unsigned(rng, 1), unsigned(rng, 4))
        assert formats.unpack_muon(formats.pack_muon(muon)) == muon
        vertex = Vertex(signed(rng, 12))
        assert formats.unpack_vertex(formats.pack_vertex(vertex)) == vertex


def test_output_words_round_trip():
    rng = np.random.default_rng(RNG_SEED + 1)
    for _ in range(2000):
        pid = int(rng.integers(0, 8))
        common = dict(pt=unsigned(rng, 14), eta=signed(rng, 12), phi=int(rng.integers(-720, 720)), pid=pid,
                      quality=unsigned(rng, 4))
        if pid >= 2:
            candidate = OutputCandidate(**common, z0=signed(rng, 10), d0=signed(rng, 8), pv=unsigned(rng, 1))
        else:
            candidate = OutputCandidate(**common, weight=unsigned(rng, 8))
        assert formats.unpack_candidate(formats.pack_candidate(candidate)) == candidate

        flags = tuple(tuple(unsigned(rng, 1) for _ in range(5)) for _ in range(4))
        header = FrameHeader(bx=int(rng.integers(0, 3564)), built=unsigned(rng, 7), emitted=unsigned(rng, 7),
                             flags=flags, vtx_missing=unsigned(rng, 1), dropped=unsigned(rng, 1),
                             halo_minus=unsigned(rng, 1), halo_plus=unsigned(rng, 1))
        word = formats.pack_frame_header(header)
        assert formats.unpack_frame_header(word) == header
        assert formats.frame_header_tag_ok(word)
        trailer = FrameTrailer(unsigned(rng, 8), unsigned(rng, 8), unsigned(rng, 32))
        assert formats.unpack_frame_trailer(formats.pack_frame_trailer(trailer)) == trailer


# BIT POSITIONS
def test_track_bit_positions():
    assert formats.pack_track(Track(pt=0xFFFF, eta=0, phi=0, charge=0)) == 0xFFFF
    assert formats.pack_track(Track(pt=0, eta=-1, phi=0, charge=0)) == 0xFFF << 16
    assert formats.pack_track(Track(pt=0, eta=0, phi=-1, charge=0)) == 0x7FF << 28
    assert formats.pack_track(Track(pt=0, eta=0, phi=0, z0=-1, charge=0)) == 0xFFF << 39
    assert formats.pack_track(Track(pt=0, eta=0, phi=0, d0=-1, charge=0)) == 0xFF << 51
    assert formats.pack_track(Track(pt=0, eta=0, phi=0, quality=15, charge=0)) == 0xF << 59
    assert formats.pack_track(Track(pt=0, eta=0, phi=0, charge=1)) == 1 << 63


def test_cluster_muon_vertex_positions():
    assert formats.pack_cluster(Cluster(pt=0, eta=0, phi=0, quality=15)) == 0xF << 39
    assert formats.pack_muon(Muon(pt=0, eta=0, phi=0, charge=1, quality=0)) == 1 << 39
    assert formats.pack_muon(Muon(pt=0, eta=0, phi=0, charge=0, quality=15)) == 0xF << 40
    assert formats.pack_vertex(Vertex(-1)) == 0xFFF
    assert formats.unpack_cluster(0xFFFFF8 << 40).quality == 0
    assert formats.unpack_vertex(0xFFFF_FFFF_FFFF_F000 | 0x7FF).z0 == 0x7FF


def test_link_header_ignored_bits():
    word = 0xFFFF_FFFF_FF00_F000 | (17 << 16) | 1234
    assert formats.unpack_link_header(word) == LinkHeader(bx=1234, count=17)


def test_frame_header_positions():
    no_flags = ((0,) * 5,) * 4
    base = FrameHeader(bx=0, built=0, emitted=0, flags=no_flags, vtx_missing=0, dropped=0)
    assert formats.pack_frame_header(base) == 0xA5 << 56
    link2_missing = tuple((0, 0, 0, 1, 0) if link == 2 else (0,) * 5 for link in range(4))
    word = formats.pack_frame_header(FrameHeader(0, 0, 0, link2_missing, 0, 0))
    assert word == (0xA5 << 56) | (1 << 45)
    link3_framing = tuple((0, 0, 0, 0, 1) if link == 3 else (0,) * 5 for link in range(4))
    assert formats.pack_frame_header(FrameHeader(0, 0, 0, link3_framing, 0, 0)) == (0xA5 << 56) | (1 << 51)
    word = formats.pack_frame_header(FrameHeader(3563, 127, 46, no_flags, 1, 1))
    assert word == (0xA5 << 56) | (1 << 53) | (1 << 52) | (46 << 24) | (127 << 16) | 3563
    assert formats.pack_frame_header(FrameHeader(0, 0, 0, no_flags, 0, 0, 1, 0)) == (0xA5 << 56) | (1 << 54)
    assert formats.pack_frame_header(FrameHeader(0, 0, 0, no_flags, 0, 0, 0, 1)) == (0xA5 << 56) | (1 << 55)


def test_candidate_positions():
    word = formats.pack_candidate(OutputCandidate(pt=1, eta=-1, phi=-720, pid=3, z0=-512, d0=-1, quality=15, pv=1))
    assert word & 0x3FFF == 1
    assert (word >> 14) & 0xFFF == 0xFFF
    assert (word >> 26) & 0x7FF == (-720) & 0x7FF
    assert (word >> 37) & 0x7 == 3
    assert (word >> 40) & 0x3FF == 0x200
    assert (word >> 50) & 0xFF == 0xFF
    assert (word >> 58) & 0xF == 0xF
    assert (word >> 62) & 0x3 == 0x1
    neutral = formats.pack_candidate(OutputCandidate(pt=2, eta=0, phi=0, pid=1, quality=9, weight=255))
    assert neutral == 2 | (1 << 37) | (255 << 40) | (9 << 48)


def test_out_of_range_fields_are_refused():
    with pytest.raises(ValueError):
        formats.pack_track(Track(pt=0x10000, eta=0, phi=0))
    with pytest.raises(ValueError):
        formats.pack_track(Track(pt=0, eta=2048, phi=0))
    with pytest.raises(ValueError):
        formats.pack_candidate(OutputCandidate(pt=16384, eta=0, phi=0, pid=2))


def test_bx_advance():
    assert formats.bx_advance(0) == 6
    assert formats.bx_advance(3557) == 3563
    assert formats.bx_advance(3558) == 0
    assert formats.bx_advance(3563) == 5
