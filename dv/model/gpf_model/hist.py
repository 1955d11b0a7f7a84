import bisect
from dataclasses import dataclass, field

from .formats import LINKS, is_charged

HISTOGRAMS = 8
BINS = 32
TOP_BIN = BINS - 1
VALUE_MAX = 255
COUNT_MAX = 0xFFFFFFFF
WIDTH_MASK = 0x3
RESET_WIDTHS = (1, 0, 0, 0, 2, 2, 2, 1)
NAMES = ("tracks", "hadronic clusters", "EM clusters", "muons", "candidates built", "main lane survivors",
         "PUPPI lane survivors", "charged candidates from the PV")

UPDATE_FIRST = 222        # the record of the event at phase 0 P is in flight in P + 222 to P + 230
UPDATE_LAST = 230

# APB
HIST_CTRL = 0x018
HIST_WIDTHS = 0x01C
HIST_STATUS = 0x020
HIST_EVENTS = 0x024
WINDOW_BASE = 0x400
WINDOW_STRIDE = 128       # bytes per histogram
WINDOW_WAIT_STATES = 2
STATUS_WIDTHS_LOW = 16
ADDRESS_MASK = 0xFFC


# VALUES AND BINS
def class_count(log):
    """Objects the class store took or lost past its capacity, from its StoreLog."""
    return len(log.stored) + len(log.full) + len(log.lost)


def event_values(event):
    """The eight 8-bit values of one model Event, in histogram order."""
    values = [class_count(event.stores[name]) for name in LINKS]
    values += [event.built, event.built - event.suppressed, event.built - event.pup_suppressed,
               sum(1 for candidate in event.candidates if is_charged(candidate.pid) and candidate.pv)]
    return tuple(min(value, VALUE_MAX) for value in values)


def bin_of(value, width):
    return min(value >> width, TOP_BIN)


def pack_widths(widths):
    word = 0
    for histogram, width in enumerate(widths):
        word |= (width & WIDTH_MASK) << (2 * histogram)
    return word


def unpack_widths(word):
    return tuple((word >> (2 * histogram)) & WIDTH_MASK for histogram in range(HISTOGRAMS))


def window_address(histogram, bin_index):
    return WINDOW_BASE + WINDOW_STRIDE * histogram + 4 * bin_index


def window_position(address):
    """(histogram, bin) of a HIST_WINDOW address, bits 1:0 ignored, or None outside the window."""
    offset = (address & ADDRESS_MASK) - WINDOW_BASE
    if not 0 <= offset < WINDOW_STRIDE * HISTOGRAMS:
        return None
    return offset // WINDOW_STRIDE, (offset % WINDOW_STRIDE) // 4


def is_window(address):
    return window_position(address) is not None


def wait_states(write, address, under_way=False):
    """Wait states of one access, two for a window read and none for anything else.

    An access phase under way when rst_ni rises adds one, because pready_o is
    still low at the first edge after the release and the access is made from
    the first cycle after reset.
    """
    waits = WINDOW_WAIT_STATES if not write and is_window(address) else 0
    return waits + 1 if under_way else waits


# BANKS
@dataclass
class Bank:
    """One bank: its bin widths, 8 x 32 saturating bins and its saturating event count."""

    number: int
    widths: tuple = RESET_WIDTHS
    bins: list = field(default_factory=lambda: [[0] * BINS for _ in range(HISTOGRAMS)])
    events: int = 0
    phase0s: list = field(default_factory=list)     # events it counted, by phase 0

    def add(self, values, phase0=None):
        for histogram, value in enumerate(values):
            row = self.bins[histogram]
            position = bin_of(value, self.widths[histogram])
            row[position] = min(row[position] + 1, COUNT_MAX)
        self.events = min(self.events + 1, COUNT_MAX)
        if phase0 is not None:
            self.phase0s.append(phase0)

    def word(self, histogram, bin_index):
        return self.bins[histogram][bin_index]

    def describe(self):
        return f"bank {self.number} ({self.events} events, widths {list(self.widths)})"


@dataclass(frozen=True)
class Swap:
    request: int              # access cycle C of the SWAP write that made it
    cycle: int                # S, the cycle in which the roles exchange
    absorbed: tuple = ()      # access cycles of later requests it absorbed
    widths: tuple = RESET_WIDTHS  # given to the bank made live in S


class Histograms:
    """Both banks over one segment, from the event records, the SWAP requests and the HIST_WIDTHS writes.

    records holds (phase 0, values) of every started event, requests the
    access cycles of accepted SWAP writes (write 1 to bit 0 with pstrb bit 0
    set) and width_writes (access cycle, register value after the write) of
    accepted HIST_WIDTHS writes. A read is named by the first cycle of its
    access phase.
    """

    def __init__(self, records=(), requests=(), width_writes=()):
        self.records = sorted(records)
        self.requests = sorted(requests)
        self.width_writes = sorted(width_writes)
        self.swaps = self._schedule()
        self.frozen_banks, self.live_bank = self._fill()
        self.swap_cycles = [swap.cycle for swap in self.swaps]

    # SCHEDULE
    def update_in_flight(self, cycle):
        """Phase 0 of the event whose record is in flight in this cycle, or None."""
        for phase0, _values in self.records:
            if phase0 + UPDATE_FIRST <= cycle <= phase0 + UPDATE_LAST:
                return phase0
        return None

    def widths_register(self, cycle):
        """HIST_WIDTHS as held in a cycle, so a write in that access cycle is not yet seen."""
        value = pack_widths(RESET_WIDTHS)
        for write_cycle, written in self.width_writes:
            if write_cycle < cycle:
                value = written
        return value

    def _schedule(self):
        swaps = []
        for request in self.requests:
            if swaps and request + 1 <= swaps[-1].cycle:
                last = swaps[-1]
                swaps[-1] = Swap(last.request, last.cycle, last.absorbed + (request,), last.widths)
                continue
            cycle = request + 1
            flying = self.update_in_flight(cycle)
            if flying is not None:
                cycle = flying + UPDATE_LAST + 1
            swaps.append(Swap(request, cycle, (), unpack_widths(self.widths_register(cycle))))
        return swaps

    def _fill(self):
        # A swap never falls inside an update, so ordering the records by their first in-flight cycle is exact
        live, frozen = Bank(0), Bank(1)
        frozen_banks = [frozen]
        steps = [(phase0 + UPDATE_FIRST, 0, phase0, values) for phase0, values in self.records]
        steps += [(swap.cycle, 1, index, None) for index, swap in enumerate(self.swaps)]
        for _cycle, kind, key, values in sorted(steps, key=lambda step: step[:3]):
            if kind == 0:
                live.add(values, key)
                continue
            swap = self.swaps[key]
            live, frozen = Bank(frozen.number, swap.widths), live
            frozen_banks.append(frozen)
        return frozen_banks, live

    # READS
    def bank_at(self, cycle):
        """The bank that is frozen in this cycle, which a read whose access phase starts here sees."""
        return self.frozen_banks[bisect.bisect_left(self.swap_cycles, cycle)]

    def swap_before(self, cycle):
        """The latest swap made before this cycle, or None."""
        index = bisect.bisect_left(self.swap_cycles, cycle)
        return self.swaps[index - 1] if index else None

    def pending(self, cycle):
        return int(any(swap.request + 1 <= cycle <= swap.cycle for swap in self.swaps))

    def status(self, cycle):
        return self.pending(cycle) | pack_widths(self.bank_at(cycle).widths) << STATUS_WIDTHS_LOW

    def events(self, cycle):
        return self.bank_at(cycle).events

    def window(self, cycle, histogram, bin_index):
        return self.bank_at(cycle).word(histogram, bin_index)

    def read(self, address, cycle):
        """Value of a read of a histogram register or window word at this cycle, None for other addresses."""
        position = window_position(address)
        if position is not None:
            return self.window(cycle, *position)
        register = address & ADDRESS_MASK
        if register == HIST_CTRL:
            return 0
        if register == HIST_WIDTHS:
            return self.widths_register(cycle)
        if register == HIST_STATUS:
            return self.status(cycle)
        if register == HIST_EVENTS:
            return self.events(cycle)
        return None

    def landing(self, phase0):
        """Index into swaps of the swap that froze the record of this event, or None while it stays live."""
        for index, swap in enumerate(self.swaps):
            if phase0 + UPDATE_FIRST <= swap.cycle:
                return index
        return None
