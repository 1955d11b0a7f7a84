from types import SimpleNamespace

import pytest

from gpf_model import HaloBeat, Model, Trace
from gpf_model.candidates import Candidate
from gpf_model.formats import ID_HPLUS, ID_NEUTRAL, MU, TRK, Cluster, Muon, Track, Vertex, pack_muon, pack_track
from gpf_model.generator import EventObjects, Generator, stream
from gpf_model.halo import StoreLog
from gpf_model.hist import (COUNT_MAX, RESET_WIDTHS, Bank, Histograms, bin_of, event_values, pack_widths,
                            unpack_widths)
from gpf_model.regs import RESET_CONFIG, config_writes

FIRST = 30
P = FIRST + 48              # phase 0 of the first processed event, crossing number 6
HIST_CTRL, HIST_WIDTHS, HIST_STATUS, HIST_EVENTS = 0x018, 0x01C, 0x020, 0x024
CTRL, COMMIT, STATUS, APB_ERRORS, EVENTS = 0x008, 0x00C, 0x010, 0x314, 0x300
RESET_STATUS = 0x6A01 << 16


def window(histogram, bin_index):
    return 0x400 + 128 * histogram + 4 * bin_index


def read(cycle, address):
    return (cycle, False, address, 0, 0)


def write(cycle, address, data, strobes=0xF):
    return (cycle, True, address, data, strobes)


def run(events, apb=(), end=None, halo_in=None, **settings):
    """Model run of a lock event (crossing 0 at FIRST) followed by events from P on."""
    contents = [EventObjects(bx=0)] + [EventObjects(bx=6 * (index + 1), **content) for index, content in
                                       enumerate(events)]
    beats = stream(contents, FIRST)
    writes = config_writes(dict(RESET_CONFIG, **settings), 1) if settings else []
    end = end if end is not None else FIRST + 48 * (len(contents) + 4) + 400
    return Model().run(Trace(ready_cycle=0, beats=beats, apb=writes + list(apb), end_cycle=end,
                             halo_in=halo_in or {}))


def responses_of(result, apb):
    """The model's (prdata, pslverr) for each access of apb, which sit at the end of the trace's list."""
    return result.apb_responses[-len(apb):]


def event_at(result, phase0):
    return next(item for item in result.events if item.phase0 == phase0)


# BINS AND BANKS
@pytest.mark.parametrize("value, width, expected", [
    (0, 0, 0), (30, 0, 30), (31, 0, 31), (255, 0, 31),
    (61, 1, 30), (62, 1, 31), (128, 1, 31),
    (72, 2, 18), (123, 2, 30), (124, 2, 31), (255, 2, 31),
    (247, 3, 30), (248, 3, 31), (7, 3, 0), (8, 3, 1),
])
def test_bin_rule(value, width, expected):
    assert bin_of(value, width) == expected


def test_reset_widths_and_register_layout():
    assert RESET_WIDTHS == (1, 0, 0, 0, 2, 2, 2, 1)
    assert pack_widths(RESET_WIDTHS) == 0x6A01
    assert unpack_widths(0xE4E4) == (0, 1, 2, 3, 0, 1, 2, 3)
    assert unpack_widths(0xFFFF_6A01) == RESET_WIDTHS


@pytest.mark.parametrize("width", range(4))
def test_every_bin_edge_and_the_top_bin(width):
    # Bin b starts at b << w, and the top bin takes everything from 31 << w up to 255
    step = 1 << width
    for bin_index in range(1, 32):
        assert bin_of(bin_index * step - 1, width) == bin_index - 1
        assert bin_of(bin_index * step, width) == bin_index
    assert {bin_of(value, width) for value in range(31 * step, 256)} == {31}


@pytest.mark.parametrize("width, top", [(0, 225), (1, 194), (2, 132), (3, 8)])
def test_every_value_once_at_each_width(width, top):
    # 256 events, one per value: 2^w values per bin below the top, 256 - 31 * 2^w in the top bin
    bank = Bank(0, widths=(width,) * 8)
    for value in range(256):
        bank.add((value,) * 8)
    for row in bank.bins:
        assert row[:31] == [1 << width] * 31 and row[31] == top and sum(row) == bank.events == 256


def test_values_saturate_at_255():
    # Far more objects and candidates than an event can hold, to reach the 8-bit limit of every value
    logs = {"TRK": StoreLog(stored=[None] * 250, full=[None] * 4, lost=[None]),
            "HAD": StoreLog(stored=[None] * 300),
            "EM": StoreLog(stored=[None] * 200, lost=[None] * 54),
            "MU": StoreLog(stored=[None] * 4, full=[None] * 252)}
    pv = Candidate(pid=ID_HPLUS, index=0, pt=40, local_eta=0, local_phi=0, pv=True)
    off = Candidate(pid=ID_HPLUS, index=1, pt=40, local_eta=0, local_phi=0)
    neutral = Candidate(pid=ID_NEUTRAL, index=32, pt=40, local_eta=0, local_phi=0)
    event = SimpleNamespace(stores=logs, built=271, suppressed=16, pup_suppressed=17,
                            candidates=[pv] * 256 + [off] * 10 + [neutral] * 5)
    values = event_values(event)
    assert values == (255, 255, 254, 255, 255, 255, 254, 255)
    bank = Bank(0, widths=(3, 2, 1, 0, 0, 1, 2, 3))
    bank.add(values)
    assert [row[31] for row in bank.bins] == [1] * 8


def test_bins_and_event_count_saturate():
    bank = Bank(0, widths=(0,) * 8)
    bank.bins[3][5] = COUNT_MAX
    bank.bins[4][5] = COUNT_MAX - 1
    bank.events = COUNT_MAX
    bank.add((5,) * 8)
    assert bank.bins[3][5] == COUNT_MAX and bank.bins[4][5] == COUNT_MAX and bank.events == COUNT_MAX
    bank.add((5,) * 8)
    assert bank.bins[4][5] == COUNT_MAX and bank.bins[0][5] == 2


def test_reset_widths_keep_largest_values_below_top_bin():
    # Largest values without the exchange: 32, 24, 16, 4 objects, 72 built three times, 32 from the PV
    for value, width in zip((32, 24, 16, 4, 72, 72, 72, 32), (1, 0, 0, 0, 2, 2, 2, 1)):
        assert bin_of(value, width) < 31


# QUANTITIES
def quantities_event():
    # Reset geometry: core |eta| < 172, |phi| < 80, region |eta| < 244, |phi| < 152, dz_cut 8 in band 0
    tracks = [Track(pt=40, eta=0, phi=0, z0=0),        # core, PV, output pt 20, survives both lanes
              Track(pt=40, eta=10, phi=30, z0=20),     # core, not PV, suppressed in both lanes
              Track(pt=4, eta=20, phi=60, z0=0),       # core, PV, output pt 2 below 4, suppressed in both
              Track(pt=40, eta=200, phi=0, z0=3),      # eta halo, stored but no candidate
              Track(pt=40, eta=400, phi=0)]            # outside the region
    hadronic = [Cluster(pt=8, eta=-100, phi=-50), Cluster(pt=8, eta=200, phi=100), Cluster(pt=8, eta=-300, phi=0)]
    em = [Cluster(pt=8, eta=-100, phi=50)]
    muons = [Muon(pt=20, eta=-150, phi=0), Muon(pt=20, eta=0, phi=300)]
    return dict(tracks=tracks, hadronic=hadronic, em=em, muons=muons, vertex=Vertex(0))


def test_event_values_from_objects_and_candidates():
    # 4 tracks, 2 hadronic, 1 EM and 1 muon inside the region. The far, soft clusters link to no track and
    # stay below their resolution cut (8 * 16 <= 32 * 16 and 32 * 8), so only the 3 core tracks are built.
    result = run([quantities_event()])
    assert event_at(result, P).hist_values == (4, 2, 1, 1, 3, 1, 1, 2)


def test_lock_loss_events_are_recorded_and_read():
    # Events start at P and on the misses at P + 48, P + 96 and P + 144, and the fourth miss at P + 192 loses the
    # lock. Every started event gives a record. The SWAP in P + 365 meets the update of P + 144 in P + 366, so
    # it is made in P + 375 and freezes all 4 events.
    swap = P + 144 + 221
    apb = [write(swap, HIST_CTRL, 1), read(swap + 2, HIST_STATUS), read(swap + 10, HIST_STATUS),
           read(swap + 12, HIST_STATUS), read(swap + 14, HIST_EVENTS)]
    apb += [read(swap + 16 + 4 * index, window(histogram, bin_index))
            for index, (histogram, bin_index) in enumerate([(0, 0), (0, 2), (4, 0), (7, 1), (7, 0), (1, 2)])]
    result = run([quantities_event()], apb=apb)
    assert [phase0 for phase0, _values in result.records] == [P, P + 48, P + 96, P + 144]
    assert [(item.request, item.cycle) for item in result.histograms.swaps] == [(swap, P + 375)]
    assert responses_of(result, apb) == [
        (0, 0), (RESET_STATUS | 1, 0), (RESET_STATUS | 1, 0), (RESET_STATUS, 0), (4, 0),
        (3, 0), (1, 0),         # tracks: 3 empty events in bin 0, 4 >> 1 = 2
        (4, 0),                 # built: 3 >> 2 = 0
        (1, 0), (3, 0),         # PV charged: 2 >> 1 = 1
        (1, 0)]                 # hadronic: 2 >> 0 = 2


# EXCHANGE OBJECTS
def minus_group(lanes):
    """The minus group rises at phase 2 of every event for 40 cycles. lanes holds (phase, link, word) of P."""
    cycles = {}
    for index in range(5):
        for offset in range(40):
            cycles[P + 48 * index + 2 + offset] = [True, 6 * (index + 1), [None] * 4]
    for phase, link, word in lanes:
        cycles.setdefault(P + phase, [False, 0, [None] * 4])[2][link] = word
    return [HaloBeat(cycle, active, beat_bx, tuple(words))
            for cycle, (active, beat_bx, words) in sorted(cycles.items())]


def test_exchange_objects_count_when_stored_or_lost_past_capacity():
    # Tracks: the link brings one core track, one in the plus halo (plus side off, stored) and one in the
    # minus halo (minus side on, so discarded into OUTSIDE). The minus group brings one halo track (stored),
    # one in the core and one outside the region (both rejected) and one before its rise (not open).
    # Tracks: 2 link + 1 exchange = 3.
    tracks = [Track(pt=40, eta=0, phi=0), Track(pt=40, eta=0, phi=100), Track(pt=40, eta=0, phi=-100)]
    lanes = [(5, TRK, pack_track(Track(pt=40, eta=0, phi=-100))), (6, TRK, pack_track(Track(pt=40, eta=0, phi=0))),
             (7, TRK, pack_track(Track(pt=40, eta=0, phi=-200))), (1, TRK, pack_track(Track(pt=40, eta=0, phi=-90)))]

    # Muons: 4 link muons fill the store. The exchange muons of phases 2 and 3 are stored from the top and
    # pushed out by the third and fourth link muon, and the one of phase 20 finds no slot. 4 + 2 + 1 = 7.
    muons = [Muon(pt=20, eta=0, phi=10 * index) for index in range(4)]
    halo_muon = pack_muon(Muon(pt=20, eta=0, phi=-100))
    lanes += [(2, MU, halo_muon), (3, MU, halo_muon), (20, MU, halo_muon)]
    result = run([dict(tracks=tracks, muons=muons)], halo_in={"minus": minus_group(lanes)}, rx_minus_enable=1)
    event = event_at(result, P)
    assert event.hist_values[TRK] == 3
    assert event.hist_values[MU] == 7
    assert result.counters["TRK_ACCEPTED"] == 2 and result.counters["MU_ACCEPTED"] == 4


# SWAP TIMING
def hist(requests, widths=(), phase0s=(1000,), value=5):
    return Histograms([(phase0, (value,) * 8) for phase0 in phase0s], requests, widths)


@pytest.mark.parametrize("request_cycle, swap_cycle, lands", [
    (1100, 1101, False),          # nothing in flight
    (1220, 1221, False),          # C + 1 = P + 221 is before the update, P + 221 <= C fails
    (1221, 1231, True),           # update in flight in C + 1 = P + 222, swap in P + 231
    (1225, 1231, True),
    (1229, 1231, True),           # C + 1 = P + 230, the last update cycle
    (1230, 1231, True),           # C + 1 = P + 231 is free
    (1300, 1301, True),
])
def test_swap_cycle_and_landing(request_cycle, swap_cycle, lands):
    model = hist([request_cycle])
    assert [swap.cycle for swap in model.swaps] == [swap_cycle]
    assert model.events(swap_cycle) == 0
    assert model.events(swap_cycle + 1) == int(lands)
    assert (model.landing(1000) == 0) == lands


def test_pending_window():
    model = hist([1221])
    assert [model.pending(cycle) for cycle in (1221, 1222, 1231, 1232)] == [0, 1, 1, 0]
    assert model.status(1231) == 1 | RESET_STATUS and model.status(1232) == RESET_STATUS


def test_requests_while_waiting_are_absorbed():
    # C = P + 221 waits for S = P + 231. Requests up to C' = S - 1 are absorbed, the one in S is new and is made
    # in S + 1, because nothing is in flight then.
    model = hist([1221, 1223, 1230])
    assert [(swap.request, swap.cycle, swap.absorbed) for swap in model.swaps] == [(1221, 1231, (1223, 1230))]
    model = hist([1221, 1231])
    assert [(swap.request, swap.cycle) for swap in model.swaps] == [(1221, 1231), (1231, 1232)]
    assert model.pending(1232) == 1 and model.pending(1233) == 0


def test_back_to_back_writes():
    # APB puts a setup phase between two writes, so the second comes two cycles after the first. With nothing in
    # flight the first swap is made in C + 1 and the second write is a new request. With an update in flight
    # the second is absorbed.
    assert [swap.cycle for swap in hist([1100, 1102]).swaps] == [1101, 1103]
    assert [swap.cycle for swap in hist([1221, 1223]).swaps] == [1231]


def test_clean_start_sequence():
    # Events at 1000, 1048 and 1096. SWAP in 1230 waits nothing (1231 is free), PENDING is 0 from 1232, the second
    # SWAP in 1240 freezes only what came between, which is no record, so the events of 1000 are gone.
    model = hist([1230, 1240], phase0s=(1000, 1048, 1096))
    assert [swap.cycle for swap in model.swaps] == [1231, 1241]
    assert model.events(1232) == 1 and model.events(1242) == 0
    assert model.live_bank.events == 2 and model.live_bank.phase0s == [1048, 1096]


def test_frozen_bank_is_stable_between_swaps():
    # Updates in 1022, 1070, 1318 and 1366. The swap in 1101 freezes the first two, the one in 1501 the others
    # while the bank of 1101 goes live again, empty.
    model = hist([1100, 1500], phase0s=(800, 848, 1096, 1144), value=2)
    first = [model.window(cycle, 0, 1) for cycle in range(1102, 1502)]
    assert first == [2] * len(first)
    assert model.events(1501) == 2 and model.events(1502) == 2 and model.window(1502, 0, 1) == 2
    assert model.bank_at(1502).phase0s == [1096, 1144] and model.live_bank.events == 0


def test_widths_taken_in_swap_cycle():
    # The write in access cycle S lands at the edge that ends S, so the swap takes the widths held before it
    new = pack_widths((0,) * 8)
    model = hist([1221, 1300], widths=[(1231, new)])
    assert model.swaps[0].widths == (1, 0, 0, 0, 2, 2, 2, 1)
    assert model.swaps[1].widths == (0,) * 8
    model = hist([1221], widths=[(1230, new)])
    assert model.swaps[0].widths == (0,) * 8
    assert model.widths_register(1231) == new and model.widths_register(1230) == 0x6A01


def test_window_and_register_reads_in_swap_cycle():
    model = hist([1221], phase0s=(1000,), value=9)
    for cycle, events in ((1231, 0), (1232, 1)):
        assert model.events(cycle) == events
        assert model.window(cycle, 0, 9 >> 1) == events
        assert model.read(window(5, 9 >> 2), cycle) == events
        assert model.read(HIST_EVENTS, cycle) == events


def test_new_bank_counts_with_swapped_widths():
    # Bank 1 goes live in 1101 with every width 0, so both events, value 6, land in bin 6 of every histogram.
    # The swap of 1401 freezes it, and reads see it from 1402.
    model = Histograms([(1000, (6,) * 8), (1048, (6,) * 8)], [1100, 1400], [(1050, 0)])
    bank = model.bank_at(1402)
    assert bank.number == 1 and bank.widths == (0,) * 8 and bank.events == 2
    assert all(bank.bins[histogram][6] == 2 for histogram in range(8))
    assert model.status(1402) == 0 and model.status(1401) == RESET_STATUS | 1


def test_clear_word_of_a_bank_made_live_again():
    # Values 3, 9 and 20 update in 1022, 1318 and 1622. The swaps in 1101, 1501 and 1701 freeze bank 0 with the
    # event of 800, bank 1 with that of 1096, and bank 0 again with only that of 1400. Bin 3 of histogram 1
    # (width 0) was counted in bank 0 before 1501 and reads zero after 1701.
    model = Histograms([(800, (3,) * 8), (1096, (9,) * 8), (1400, (20,) * 8)], [1100, 1500, 1700])
    assert [swap.cycle for swap in model.swaps] == [1101, 1501, 1701]
    assert model.window(1200, 1, 3) == 1 and model.window(1200, 1, 9) == 0
    assert model.window(1600, 1, 9) == 1 and model.window(1600, 1, 3) == 0
    assert model.bank_at(1702).number == 0 and model.events(1702) == 1
    assert model.window(1702, 1, 3) == 0 and model.window(1702, 1, 20) == 1
    assert all(model.window(1702, 1, bin_index) == 0 for bin_index in range(32) if bin_index != 20)


def test_update_of_a_cleared_word_starts_from_zero():
    # Bank 0 counts value 3 before the swap of 1101 and again after it goes live in 1501. The swap in 1501 cleared
    # it, so bin 3 reads 1 after 1701, not 2. Each event lands in the bank of the first swap made after its update.
    model = Histograms([(800, (3,) * 8), (1096, (9,) * 8), (1400, (3,) * 8)], [1100, 1500, 1700])
    assert model.bank_at(1702).number == 0
    assert [model.window(1702, histogram, 3) for histogram in range(8)] == [0, 1, 1, 1, 0, 0, 0, 0]
    assert [model.window(1702, histogram, 3 >> RESET_WIDTHS[histogram]) for histogram in range(8)] == [1] * 8
    assert model.events(1702) == 1
    assert [model.landing(phase0) for phase0 in (800, 1096, 1400)] == [0, 1, 2]


# THROUGH THE MODEL
def twelve_tracks():
    # Twelve core PV tracks of output pt 20 and nothing else: 12 built, all surviving both lanes
    return dict(tracks=[Track(pt=40, eta=-150 + 25 * index, phi=0, z0=0) for index in range(12)], vertex=Vertex(0))


def test_widths_zero_to_three_through_the_model():
    # HIST_WIDTHS 0xB96C gives widths 0, 3, 2, 1, 1, 2, 3, 2. The swap in 61 makes bank 1 live with them,
    # and the swap in P + 365 freezes it with the event at P and the three misses.
    widths = (0, 3, 2, 1, 1, 2, 3, 2)
    assert pack_widths(widths) == 0xB96C
    swap = P + 144 + 221
    probes = [(0, 12), (0, 0), (1, 0), (3, 0), (4, 6), (5, 3), (6, 1), (6, 0), (7, 3), (7, 6)]
    apb = [write(58, HIST_WIDTHS, 0xB96C), write(60, HIST_CTRL, 1), read(62, HIST_STATUS), write(swap, HIST_CTRL, 1),
           read(swap + 12, HIST_STATUS), read(swap + 14, HIST_EVENTS), read(swap + 16, HIST_WIDTHS)]
    apb += [read(swap + 18 + 4 * index, window(*probe)) for index, probe in enumerate(probes)]
    result = run([twelve_tracks()], apb=apb)
    assert event_at(result, P).hist_values == (12, 0, 0, 0, 12, 12, 12, 12)
    # HIST_WIDTHS still holds 0xB96C at the second swap, so the bank made live there takes it again
    assert [item.widths for item in result.histograms.swaps] == [widths, widths]
    assert responses_of(result, apb) == [
        (0, 0), (0, 0), (RESET_STATUS, 0), (0, 0), (0xB96C << 16, 0), (4, 0), (0xB96C, 0),
        (1, 0), (3, 0), (4, 0), (4, 0),     # 12 >> 0, three empty events, nothing in the class stores
        (1, 0), (1, 0), (1, 0), (3, 0),     # 12 >> 1, 12 >> 2, 12 >> 3
        (1, 0), (0, 0)]                     # 12 >> 2, and 12 >> 1 is not where width 2 puts it


@pytest.mark.parametrize("offset, swap_offset", [(220, 221), (221, 231), (229, 231), (230, 231)])
def test_swap_rule_boundaries_through_the_model(offset, swap_offset):
    # The update of the event at P is in flight in P + 222 to P + 230. It lands in the frozen bank exactly when
    # P + 221 <= C.
    request = P + offset
    apb = [write(request, HIST_CTRL, 1), read(P + swap_offset + 1, HIST_EVENTS), read(P + swap_offset + 3, HIST_STATUS)]
    result = run([quantities_event()], apb=apb)
    assert [(swap.request, swap.cycle) for swap in result.histograms.swaps] == [(request, P + swap_offset)]
    assert result.histograms.pending(P + swap_offset) == 1 and result.histograms.pending(P + swap_offset + 1) == 0
    assert responses_of(result, apb) == [(0, 0), (int(offset >= 221), 0), (RESET_STATUS, 0)]


def test_absorbed_requests_through_the_model():
    # SWAP in P + 221 waits for P + 231. The writes in P + 225 and P + 229 are absorbed, the one in P + 231 is a
    # new request, made in P + 232, which freezes the bank that was live for one cycle.
    apb = [write(P + 221, HIST_CTRL, 1), read(P + 223, HIST_STATUS), write(P + 225, HIST_CTRL, 1),
           read(P + 227, HIST_STATUS), write(P + 229, HIST_CTRL, 1), write(P + 231, HIST_CTRL, 1),
           read(P + 233, HIST_STATUS), read(P + 235, HIST_EVENTS)]
    result = run([quantities_event()], apb=apb)
    swaps = [(swap.request, swap.cycle, swap.absorbed) for swap in result.histograms.swaps]
    assert swaps == [(P + 221, P + 231, (P + 225, P + 229)), (P + 231, P + 232, ())]
    assert responses_of(result, apb) == [(0, 0), (RESET_STATUS | 1, 0), (0, 0), (RESET_STATUS | 1, 0), (0, 0),
                                         (0, 0), (RESET_STATUS, 0), (0, 0)]


def test_clean_start_through_the_model():
    # SWAP in P + 221 is made in P + 231 and PENDING reads 0 from P + 232. The second SWAP in P + 235 freezes
    # the bank that was live in between, which counted nothing, and empties the one that holds the event at P.
    # The third, in P + 384, freezes the three misses alone, so bin 2 of the tracks (4 >> 1) reads zero.
    polls = [P + 223 + 2 * index for index in range(6)]
    apb = [write(P + 221, HIST_CTRL, 1)] + [read(cycle, HIST_STATUS) for cycle in polls]
    apb += [write(P + 235, HIST_CTRL, 1), read(P + 237, HIST_EVENTS), write(P + 384, HIST_CTRL, 1),
            read(P + 386, HIST_EVENTS), read(P + 388, window(0, 2)), read(P + 392, window(0, 0)),
            read(P + 396, window(7, 1))]
    result = run([quantities_event()], apb=apb)
    assert [swap.cycle for swap in result.histograms.swaps] == [P + 231, P + 236, P + 385]
    assert responses_of(result, apb) == (
        [(0, 0)] + [(RESET_STATUS | 1, 0)] * 5 + [(RESET_STATUS, 0)]
        + [(0, 0), (0, 0), (0, 0), (3, 0), (0, 0), (3, 0), (0, 0)])


# APB
def test_apb_map_errors_and_wait_states():
    # Window writes and writes of HIST_STATUS and HIST_EVENTS are refused and counted. HIST_CTRL reads 0 and
    # HIST_WIDTHS keeps bits 15:0 by byte strobe. A SWAP without pstrb bit 0 requests nothing. Window reads take
    # two wait states, so the next access starts four cycles later, and nothing else waits.
    apb = [write(10, window(0, 0), 5), write(12, window(7, 31), 5), write(14, HIST_STATUS, 1),
           write(16, HIST_EVENTS, 1), read(18, HIST_CTRL), write(20, HIST_WIDTHS, 0xFFFF_FFFF, 0x2),
           read(22, HIST_WIDTHS), write(24, HIST_WIDTHS, 0x1234_5678, 0x1), read(26, HIST_WIDTHS),
           read(28, window(7, 31)), read(32, window(3, 0) + 1), read(36, window(5, 8) | 0x2), read(40, HIST_STATUS),
           read(42, HIST_EVENTS), read(44, APB_ERRORS), read(46, 0x028), write(48, HIST_CTRL, 1, 0x2),
           read(50, HIST_STATUS)]
    result = run([], apb=apb)
    assert result.apb_responses == [
        (0, 1), (0, 1), (0, 1), (0, 1), (0, 0), (0, 0), (0xFF01, 0), (0, 0), (0xFF78, 0),
        (0, 0), (0, 0), (0, 0), (RESET_STATUS, 0), (0, 0), (4, 0), (0, 1), (0, 0), (RESET_STATUS, 0)]
    assert result.apb_waits == [0] * 9 + [2, 2, 2] + [0] * 6
    assert result.histograms.swaps == []


def test_read_under_way_at_the_end_of_reset():
    # An access phase under way when rst_ni rises is logged in ready - 1. pready_o is still low there, and the
    # access is made from ready, so a window read has three wait states and returns the empty bank.
    ready = 10
    cases = [([read(ready - 1, window(2, 0))], [(0, 0)], [3]),
             ([read(ready - 1, HIST_STATUS)], [(RESET_STATUS, 0)], [1]),
             ([write(ready - 1, HIST_WIDTHS, 0), read(ready + 2, HIST_WIDTHS)], [(0, 0), (0, 0)], [1, 0]),
             ([write(ready - 1, window(0, 0), 1), read(ready + 2, APB_ERRORS)], [(0, 1), (1, 0)], [1, 0])]
    for apb, responses, waits in cases:
        beats = stream([EventObjects(bx=0), EventObjects(bx=6)], FIRST)
        result = Model().run(Trace(ready_cycle=ready, beats=beats, apb=apb, end_cycle=FIRST + 48 * 4 + 300))
        assert result.apb_responses == responses and result.apb_waits == waits, apb
    with pytest.raises(ValueError):
        Model().run(Trace(ready_cycle=ready, beats=[[], [], [], []], apb=[read(ready - 2, HIST_STATUS)], end_cycle=99))


def test_swap_and_widths_accepted_while_commit_busy():
    # A commit at P + 10 waits for the token of P + 48 and keeps COMMIT_BUSY high until P + 48 + 254
    apb = [write(P + 10, COMMIT, 1), read(P + 12, STATUS), write(P + 14, HIST_WIDTHS, 0), write(P + 16, HIST_CTRL, 1),
           write(P + 18, 0x050, 9), read(P + 20, HIST_STATUS), read(P + 22, HIST_WIDTHS)]
    result = run([{}, {}], apb=apb)
    assert responses_of(result, apb) == [(0, 0), (0b111, 0), (0, 0), (0, 0), (0, 1), (RESET_STATUS, 0), (0, 0)]
    assert [(swap.request, swap.cycle, swap.widths) for swap in result.histograms.swaps] == [(P + 16, P + 17,
                                                                                            (0,) * 8)]

    # The bank made live in P + 17 took widths 0. Once COMMIT_BUSY is low (and the lock lost after the misses), a
    # later swap freezes it with the events at P, P + 48 and P + 96, which shows both writes took effect.
    apb += [read(P + 320, STATUS), write(P + 340, HIST_CTRL, 1), read(P + 342, HIST_STATUS), read(P + 344, HIST_EVENTS)]
    result = run([{}, {}], apb=apb)
    assert responses_of(result, apb)[-4:] == [(0, 0), (0, 0), (0, 0), (3, 0)]


def test_cnt_clear_leaves_histograms():
    # Clears in an update cycle of P and in the swap cycle P + 231 of a request in P + 221
    apb = [write(P + 225, CTRL, 1), write(P + 221, HIST_CTRL, 1), write(P + 231, CTRL, 1), read(P + 232, HIST_EVENTS),
           read(P + 233, EVENTS)]
    apb.sort()
    result = run([quantities_event()], apb=apb)
    reads = dict(((access[0], access[2]), response) for access, response in zip(apb, responses_of(result, apb)))
    assert reads[(P + 232, HIST_EVENTS)] == (1, 0)
    # The misses at P + 48, P + 96 and P + 144 start before the clears, and the fourth miss loses the lock
    assert reads[(P + 233, EVENTS)] == (0, 0)


def test_swap_splits_no_event_in_the_stream():
    # Swaps requested in every cycle from P + 200 to P + 290 each freeze exactly the events with P + 221 <= C
    for request in range(P + 200, P + 291):
        apb = [write(request, HIST_CTRL, 1), read(request + 20, HIST_EVENTS)]
        result = run([quantities_event(), quantities_event()], apb=apb)
        expected = sum(1 for phase0 in (P, P + 48) if phase0 + 221 <= request)
        assert responses_of(result, apb)[1] == (expected, 0), request


def test_reset_state():
    # A new segment after reset starts with empty banks, bank 0 live with the reset widths and nothing waiting
    model = Histograms()
    assert model.status(0) == RESET_STATUS and model.events(0) == 0 and model.pending(0) == 0
    assert all(model.window(5, histogram, bin_index) == 0 for histogram in range(8) for bin_index in range(32))
    assert model.live_bank.number == 0 and model.live_bank.widths == (1, 0, 0, 0, 2, 2, 2, 1)
    result = run([], apb=[read(5, HIST_STATUS), read(7, window(0, 0)), read(11, HIST_WIDTHS)])
    assert result.apb_responses == [(RESET_STATUS, 0), (0, 0), (0x6A01, 0)]


def test_values_agree_with_counters():
    # Without the exchange, the class values add up to ACCEPTED and the candidate values to the CAND_ and PUP_
    # counters, over a mixed stream whose every event is decided before the end
    events = Generator("mixed").mixed(0, 12)
    end = FIRST + 48 * 16 + 400
    result = Model().run(Trace(ready_cycle=0, beats=stream(events, FIRST), end_cycle=end))
    assert len(result.records) == len(result.events) == result.counters["EVENTS"]
    totals = [sum(values[histogram] for _phase0, values in result.records) for histogram in range(8)]
    counters = result.counters
    assert totals[:4] == [counters[f"{name}_ACCEPTED"] for name in ("TRK", "HAD", "EM", "MU")]
    assert totals[4] == counters["CAND_BUILT"]
    assert totals[5] == counters["CAND_BUILT"] - counters["CAND_SUPPRESSED"]
    assert totals[6] == counters["CAND_BUILT"] - counters["PUP_CAND_SUPPRESSED"]
    assert sum(totals) > 0


@pytest.mark.parametrize("start, frozen_before", [(P + 229, True), (P + 230, True), (P + 231, True),
                                                   (P + 232, False)])
def test_window_read_waiting_across_the_swap_cycle(start, frozen_before):
    # SWAP in P + 221 is made in P + 231. A read that starts before S and is still in its wait states in S returns
    # the bank that was frozen in its first cycle.
    apb = [write(P + 221, HIST_CTRL, 1), read(start, window(0, 2))]
    result = run([quantities_event()], apb=apb)
    assert [swap.cycle for swap in result.histograms.swaps] == [P + 231]
    assert responses_of(result, apb) == [(0, 0), (0 if frozen_before else 1, 0)]
    assert result.apb_waits[-2:] == [0, 2]


def test_window_write_leaves_the_frozen_bank():
    # The swap of P + 375 freezes the event at P and its three misses. Writes to two counted words are refused and
    # the words read back unchanged.
    apb = [write(P + 365, HIST_CTRL, 1), write(P + 380, window(0, 2), 7), write(P + 382, window(0, 0), 0),
           read(P + 384, window(0, 2)), read(P + 388, window(0, 0)), read(P + 392, APB_ERRORS)]
    result = run([quantities_event()], apb=apb)
    assert responses_of(result, apb) == [(0, 0), (0, 1), (0, 1), (1, 0), (3, 0), (2, 0)]
    assert result.apb_waits[-6:] == [0, 0, 0, 2, 2, 0]


# RECORDS
def test_dropped_frames_still_give_records():
    # Main and PUPPI lanes never ready, so most frames are dropped. Every started event is still counted, and the
    # frozen bank holds the bins that the reset widths give to the recorded values.
    events = Generator("mixed").mixed(0, 12)
    probe = Model().run(Trace(ready_cycle=0, beats=stream(events, FIRST), end_cycle=FIRST + 48 * 16))
    request = max(phase0 for phase0, _values in probe.records) + 231
    apb = [write(request, HIST_CTRL, 1), read(request + 2, HIST_EVENTS)]
    apb += [read(request + 4 * (index + 1), window(histogram, bin_index))
            for index, (histogram, bin_index) in enumerate((h, b) for h in range(8) for b in range(32))]
    result = Model().run(Trace(ready_cycle=0, beats=stream(events, FIRST), apb=apb, end_cycle=request + 4 * 260,
                               out_transfers=[], pup_transfers=[]))
    counters = result.counters
    assert counters["FRAMES_DROPPED"] > 0 and counters["PUP_FRAMES_DROPPED"] > 0
    assert result.records == probe.records and len(result.records) == counters["EVENTS"]

    expected = [[0] * 32 for _ in range(8)]
    for _phase0, values in result.records:
        for histogram, value in enumerate(values):
            expected[histogram][min(value >> (1, 0, 0, 0, 2, 2, 2, 1)[histogram], 31)] += 1
    responses = responses_of(result, apb)
    assert responses[1] == (len(result.records), 0)
    words = [value for value, _error in responses[2:]]
    assert [words[32 * histogram:32 * (histogram + 1)] for histogram in range(8)] == expected
    assert all(sum(row) == len(result.records) for row in expected)


def test_survivors_counted_before_truncation():
    # 32 core PV tracks and 40 high clusters give more survivors than the 46 slots of a frame. The survivor values
    # are built minus suppressed, so the truncated candidates still count.
    places = iter([(eta, phi) for eta in range(-96, 97, 12) for phi in range(-66, 67, 12)])
    tracks = [Track(pt=40, eta=eta, phi=phi, z0=0) for _, (eta, phi) in zip(range(32), places)]
    hadronic = [Cluster(pt=200, eta=eta, phi=phi) for _, (eta, phi) in zip(range(24), places)]
    em = [Cluster(pt=100, eta=eta, phi=phi) for _, (eta, phi) in zip(range(16), places)]
    result = run([dict(tracks=tracks, hadronic=hadronic, em=em, vertex=Vertex(0))])
    event = event_at(result, P)
    assert event.truncated > 0 and event.pup_truncated > 0
    assert event.hist_values[:4] == (32, 24, 16, 0) and event.hist_values[7] == 32
    assert event.hist_values[4:7] == (event.built, event.built - event.suppressed, event.built - event.pup_suppressed)
    assert event.hist_values[5] == event.emitted + event.truncated
    assert event.hist_values[6] == event.pup_emitted + event.pup_truncated
