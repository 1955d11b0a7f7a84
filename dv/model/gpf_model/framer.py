import bisect
import struct
import zlib

from .formats import (FLAG_NAMES, FRAME_WORDS, HEADER_TAG, SLOTS, TRAILER_TAG, FrameHeader, FrameTrailer,
                      pack_frame_header, pack_frame_trailer)


def frame_crc(words):
    """CRC over words 0 to 46 and the low half of the trailer, all little-endian."""
    data = b"".join(struct.pack("<Q", word) for word in words[:FRAME_WORDS - 1])
    return zlib.crc32(data + struct.pack("<I", words[FRAME_WORDS - 1] & 0xFFFFFFFF))


def build_frame(bx, built, emitted_words, suppressed, truncated, link_flags, vtx_missing, dropped,
                header_tag=HEADER_TAG, trailer_tag=TRAILER_TAG, halo_flags=None):
    flags = tuple(tuple(int(link_flags[link][name]) for name in FLAG_NAMES) for link in range(4))
    halo_flags = halo_flags or {}
    header = pack_frame_header(FrameHeader(bx=bx, built=built, emitted=len(emitted_words), flags=flags,
                                           vtx_missing=int(vtx_missing), dropped=int(dropped),
                                           halo_minus=int(halo_flags.get("minus", False)),
                                           halo_plus=int(halo_flags.get("plus", False))), header_tag)
    slots = list(emitted_words) + [0] * (SLOTS - len(emitted_words))
    words = [header] + slots + [pack_frame_trailer(FrameTrailer(suppressed, truncated, 0), trailer_tag)]
    words[-1] |= frame_crc(words) << 32
    return words


class OutputBuffer:
    """Frame decisions against the words still waiting in a buffer of two frames."""

    def __init__(self, transfer_cycles=None, frame_words=FRAME_WORDS):
        self.frame_words = frame_words
        self.limit = frame_words
        self.transfer_cycles = None if transfer_cycles is None else sorted(transfer_cycles)
        self.written_words = 0
        self.nominal_cycles = []          # lane always ready, the cycle of every written word
        self.drop_pending = False

    def transferred_before(self, cycle):
        cycles = self.nominal_cycles if self.transfer_cycles is None else self.transfer_cycles
        return bisect.bisect_left(cycles, cycle)

    def waiting(self, cycle):
        waiting = self.written_words - self.transferred_before(cycle)
        if waiting < 0:
            raise ValueError(f"more words transferred before cycle {cycle} than frames written")
        return waiting

    def decide(self, decision_cycle, header_cycle):
        """Return (written, dropped flag for the frame) for the frame decided at decision_cycle."""
        if self.waiting(decision_cycle) > self.limit:
            self.drop_pending = True
            return False, False
        dropped_flag, self.drop_pending = self.drop_pending, False
        self.written_words += self.frame_words
        start = max(header_cycle, self.nominal_cycles[-1] + 1 if self.nominal_cycles else header_cycle)
        self.nominal_cycles.extend(range(start, start + self.frame_words))
        return True, dropped_flag
