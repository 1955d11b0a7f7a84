from dataclasses import dataclass, field

import numpy as np

MINIMUM_MHT = 40          # 10 GeV in 0.25 GeV
MHT_RELATIVE = 0.01
MHT_ABSOLUTE = 2
PHI_TOLERANCE = 2


@dataclass
class AccuracyReport:
    hits: int = 0
    misses: int = 0
    skipped: int = 0          # frames whose float MHT is at or below the minimum
    ht_misses: int = 0        # frames of any MHT whose HT differs from the float sum
    miss_lines: list = field(default_factory=list)

    @property
    def fraction(self):
        counted = self.hits + self.misses
        return self.hits / counted if counted else None

    def text(self):
        fraction = "none counted" if self.fraction is None else f"{100 * self.fraction:.2f}%"
        lines = [f"MHT within tolerance: {self.hits} hits, {self.misses} misses ({fraction}), "
                 f"{self.skipped} frames at or below the minimum MHT, {self.ht_misses} HT mismatches"]
        return "\n".join(lines + self.miss_lines)


def frame_jets(words):
    """pt and phi of the HT jets of a 20-word jet frame as int64 arrays."""
    jets = np.array([int(word) for word in words[1:17]], dtype=np.uint64)
    jets = jets[(jets >> np.uint64(46)) & np.uint64(1) == 1]
    pt = (jets & np.uint64(0xFFFF)).astype(np.int64)
    phi = ((jets >> np.uint64(28)) & np.uint64(0x7FF)).astype(np.int64)
    return pt, np.where(phi >= 1024, phi - 2048, phi)


def float_sums(words):
    """HT, MHT and MHT phi in float64, phi in pi/720."""
    pt, phi = frame_jets(words)
    angle = phi * np.pi / 720
    mhx = -np.sum(pt * np.cos(angle))
    mhy = -np.sum(pt * np.sin(angle))
    return float(np.sum(pt.astype(np.float64))), float(np.hypot(mhx, mhy)), float(np.arctan2(mhy, mhx) * 720 / np.pi)


def mht_accuracy(frames, minimum_mht=MINIMUM_MHT):
    report = AccuracyReport()
    for number, words in enumerate(frames):
        ht, mht, phi = float_sums(words)
        sums = int(words[17])
        frame_ht = sums & 0xFFFFF
        frame_mht = (sums >> 20) & 0xFFFFF
        frame_phi = (sums >> 40) & 0x7FF
        frame_phi = frame_phi - 2048 if frame_phi >= 1024 else frame_phi
        bx = int(words[0]) & 0xFFF

        if frame_ht != ht:
            report.ht_misses += 1
            report.miss_lines.append(f"frame {number} (bx {bx}): HT {frame_ht}, float {ht:.0f}")
        if mht <= minimum_mht:
            report.skipped += 1
            continue

        phi_error = (frame_phi - phi + 720) % 1440 - 720
        mht_ok = abs(frame_mht - mht) <= max(MHT_RELATIVE * mht, MHT_ABSOLUTE)
        if mht_ok and abs(phi_error) <= PHI_TOLERANCE:
            report.hits += 1
            continue
        report.misses += 1
        report.miss_lines.append(f"frame {number} (bx {bx}): MHT {frame_mht} at phi {frame_phi}, "
                                 f"float {mht:.2f} at {phi:.2f}")
    return report
