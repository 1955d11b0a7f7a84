from dataclasses import dataclass, field

from .cadence import run_cadence
from .candidates import charged_candidates, neutral_candidates, neutral_seeds, pv_flags, subtract
from .formats import (CAPACITY, CLOSE_PHASE, DECISION_PHASE, EM, HAD, HEADER_PHASE, JET_DECISION_PHASE,
                      JET_FRAME_WORDS, JET_HEADER_PHASE, LINKS, MU, PUP_HEADER_TAG, PUP_TRAILER_TAG, SIDES,
                      TAU_DECISION_PHASE, TAU_FRAME_WORDS, TAU_HEADER_PHASE, unpack_vertex)
from .framer import OutputBuffer, build_frame
from .halo import BANK_READ_PHASE, check_halo_in, receive_side, send, store_event
from .hist import Histograms, event_values, wait_states
from .jets import JetOutcome, build_jet_frame, run_jets
from .linking import link_objects
from .packer import pack, pack_puppi
from .receiver import run_link
from .regs import (BY_NAME, COUNTER_NAMES, FLAG_COUNTERS, CounterBank, Timeline, config_for, decode,
                   run_apb_writes, shadow_at)
from .sorter import sort_and_truncate
from .spy import BUFFER_WORDS, BUFFERS, settle, unknown_word, uses_spy
from .taus import TauOutcome, build_tau_frame, run_taus

# Internal delays the specification leaves open. A read inside one of these windows is not predicted.
COUNT_SLACK = 16          # per-link counters after the beat that counts
STATE_SLACK = 8           # LOCKED, EXPECTED_BX, LOCK_LOST, EVENTS and COMMIT_PENDING after their cycle
SPY_SLACK = 4             # CAPTURES and PLAY_CADENCES around DONE and the played phase 0


@dataclass
class Trace:
    """What the ports showed between two resets.

    beats holds one list per link of (cycle, data, last, user) transfers, apb
    the accesses as (cycle, write, address, data, strobes) with the first
    cycle of the access phase, which is ready_cycle - 1 for an access under
    way when rst_ni rose. out_transfers, pup_transfers, jet_transfers and
    tau_transfers are the cycles of the words accepted on the main, the
    PUPPI, the jet and the tau lane, or None for a lane that was always ready.
    halo_in maps "minus" and "plus" to the HaloBeat list of that input group in
    cycle order. buffers holds the six capture buffers as the segment found
    them, 128 spy.Word each (a previous Result.buffers), or None for
    contents never written since power-up.
    """

    ready_cycle: int
    beats: list
    end_cycle: int
    apb: list = field(default_factory=list)
    out_transfers: list | None = None
    pup_transfers: list | None = None
    halo_in: dict = field(default_factory=dict)
    jet_transfers: list | None = None
    tau_transfers: list | None = None
    buffers: list | None = None


@dataclass
class Event:
    """One started event whose frame decision falls in the trace.

    The plain fields describe the main lane. Lists per object follow the lists
    in objects, which are in slot order, so a position equals the slot until
    objects of the exchange fill a store from the top. The pup_ fields are the
    PUPPI stream of the same event: its counts, the emitted words in order,
    whether its PUPPI frame was dropped, and the 48 frame words (None when
    dropped). The jet_ fields are the jet lane of the event. Its jets are
    found for every event, and jet_words stays None when the jet frame was
    dropped or its decision lies after the end of the trace. The tau_ fields
    follow the same rules for the tau lane.
    """

    phase0: int
    bx: int
    config: dict
    flags: dict                     # link number -> flag name -> bool
    vtx_missing: bool
    built: int = 0
    suppressed: int = 0
    truncated: int = 0
    emitted: int = 0
    dropped: bool = False
    words: list | None = None
    objects: dict = field(default_factory=dict)      # link name -> stored objects
    vertex_z0: int = 0
    candidates: list = field(default_factory=list)   # built, before suppression
    emitted_words: list = field(default_factory=list)
    pv: list = field(default_factory=list)           # PV flag per stored track
    links: list = field(default_factory=list)        # TrackLink per stored track
    em_links: list = field(default_factory=list)     # stored track position or None per EM cluster
    mu_links: list = field(default_factory=list)     # stored track position or None per muon
    electrons: list = field(default_factory=list)    # electron tag per EM cluster
    track_sums: list = field(default_factory=list)   # per stored hadronic cluster
    remainders: dict = field(default_factory=dict)   # HAD and EM, per stored cluster
    neutrals: list = field(default_factory=list)     # one record per neutral built
    pup_suppressed: int = 0
    pup_truncated: int = 0
    pup_emitted: int = 0
    pup_dropped: bool = False
    pup_words: list | None = None
    pup_emitted_words: list = field(default_factory=list)
    halo_flags: dict = field(default_factory=lambda: {side: False for side in SIDES})
    halo_sides: dict = field(default_factory=dict)   # side -> SideEvent
    stores: dict = field(default_factory=dict)       # link name -> StoreLog
    extras: dict = field(default_factory=dict)       # link name -> cycles of extra object beats
    capacity_drops: dict = field(default_factory=dict)   # link name -> object beats beyond the capacity
    jet: JetOutcome | None = None
    jet_decided: bool = False
    jet_dropped: bool = False
    jet_words: list | None = None
    tau: TauOutcome | None = None
    tau_decided: bool = False
    tau_dropped: bool = False
    tau_words: list | None = None
    hist_values: tuple = ()                          # the eight histogram values of the event

    @property
    def header_cycle(self):
        return self.phase0 + HEADER_PHASE

    @property
    def decision_cycle(self):
        return self.phase0 + DECISION_PHASE

    @property
    def jet_header_cycle(self):
        return self.phase0 + JET_HEADER_PHASE

    @property
    def jet_decision_cycle(self):
        return self.phase0 + JET_DECISION_PHASE

    @property
    def jet_emitted(self):
        return len(self.jet.jets)

    @property
    def tau_header_cycle(self):
        return self.phase0 + TAU_HEADER_PHASE

    @property
    def tau_decision_cycle(self):
        return self.phase0 + TAU_DECISION_PHASE

    @property
    def tau_emitted(self):
        return len(self.tau.taus)


@dataclass
class Result:
    """frames, pup_frames, jet_frames and tau_frames hold the written frames of each lane in lane order.

    apb_responses holds (prdata, pslverr) per access, with prdata None where
    any bit of it is unknown, such as a buffer word never written, and
    apb_known holds (value, mask) for every read, the mask marking the bits
    the model knows. buffers is the six capture buffers at the end of the
    trace (0 to 3 link n, 4 frame buffer A, 5 frame buffer B), 128 spy.Word
    each. captures lists every accepted arm as a spy.Capture, marked the phase
    0 of every marked event, capture_status the (first cycle, value, mask)
    history of CAPTURE_STATUS, cadences the played spy.Cadence list, and
    receiver_beats the beats the receivers took per link, played words
    included.
    """

    events: list
    frames: list
    counters: dict
    apb_reads: list
    lock_log: list
    apb_responses: list = field(default_factory=list)
    unsettled: set = field(default_factory=set)      # counters whose end value depends on internal timing
    started: int = 0
    commit_busy: Timeline | None = None              # STATUS bits on their own, for reads near a lock
    commit_pending: Timeline | None = None
    pup_frames: list = field(default_factory=list)
    halo_out: list = field(default_factory=list)     # HaloBeat of every cycle the output group is not all zero
    jet_frames: list = field(default_factory=list)
    tau_frames: list = field(default_factory=list)
    histograms: Histograms | None = None
    apb_waits: list = field(default_factory=list)    # wait states per access
    records: list = field(default_factory=list)      # (phase 0, histogram values) of every started event
    apb_known: list = field(default_factory=list)
    buffers: list = field(default_factory=list)
    captures: list = field(default_factory=list)
    marked: list = field(default_factory=list)
    capture_status: list = field(default_factory=list)
    cadences: list = field(default_factory=list)
    receiver_beats: list = field(default_factory=list)


def beyond_capacity(link, link_event):
    objects = link_event.received - 1 if link == MU else link_event.received
    return max(0, min(link_event.count, objects) - CAPACITY[link])


def under_way(access, ready_cycle):
    """An access logged in the cycle before ready_cycle was under way when rst_ni rose."""
    return access[0] == ready_cycle - 1


def effective_accesses(trace):
    """The accesses with the cycle in which each is made, ready_cycle for one under way at the end of reset."""
    return [(trace.ready_cycle, *access[1:]) if under_way(access, trace.ready_cycle) else tuple(access)
            for access in trace.apb]


def locked_timeline(lock_log):
    locked = Timeline()
    for cycle, kind in lock_log:
        locked.set(cycle, cycle + STATE_SLACK, None)
        locked.set(cycle + STATE_SLACK + 1, None, 1 if kind == "lock" else 0)
    return locked


def check_trace(trace):
    if len(trace.beats) != len(LINKS):
        raise ValueError("a trace has exactly four beat lists")
    for link, beats in enumerate(trace.beats):
        cycles = [beat[0] for beat in beats]
        if any(later <= earlier for earlier, later in zip(cycles, cycles[1:])):
            raise ValueError(f"{LINKS[link]} beat cycles are not strictly increasing")
        if cycles and (cycles[0] < trace.ready_cycle or cycles[-1] > trace.end_cycle):
            raise ValueError(f"{LINKS[link]} beats lie outside ready_cycle..end_cycle")
    apb_cycles = [access[0] for access in trace.apb]
    if any(later <= earlier for earlier, later in zip(apb_cycles, apb_cycles[1:])):
        raise ValueError("APB accesses must be in distinct, increasing cycles")
    if apb_cycles and apb_cycles[0] < trace.ready_cycle - 1:
        raise ValueError("an APB access lies before the edge that releases pready_o")
    check_halo_in(trace.halo_in)


class Model:

    def run(self, trace):
        """Predict what the ports show for one trace.

        With capture or playback accesses in the trace, spy.SpyUnpredictable is
        raised where the specification leaves the outcome open: ENABLE written
        while STATUS.LOCKED is not settled, a played word that is not wholly
        known, or a trace write in the three cycles before its word is played.
        """
        check_trace(trace)
        beats = [list(link_beats) for link_beats in trace.beats]
        end = trace.end_cycle
        counters = CounterBank()

        # CADENCE AND FRAMING
        def front(receiver_beats):
            cadence = run_cadence(receiver_beats, trace.ready_cycle, end)
            links = [run_link(link, receiver_beats[link], cadence.starts, end) for link in range(len(LINKS))]
            return cadence, links, locked_timeline(cadence.lock_log)

        accesses = effective_accesses(trace)
        spy = None
        if uses_spy(accesses):
            under_way_flags = [under_way(access, trace.ready_cycle) for access in trace.apb]
            beats, cadence, links, spy = settle(trace, accesses, under_way_flags, front)
        else:
            cadence, links, _locked = front(beats)
        starts = cadence.starts
        phase0s = [start.phase0 for start in starts]
        for cycle, kind in cadence.lock_log:
            if kind == "loss":
                counters.add("LOCK_LOST", cycle, cycle, cycle + STATE_SLACK)

        # CONFIGURATION
        apb = run_apb_writes(accesses, phase0s, counters)
        if spy is not None:
            self.count_spy(spy, counters)

        # PER-LINK COUNTS
        for link, link_result in enumerate(links):
            prefix = LINKS[link]
            for cycle in link_result.discarded:
                counters.add(f"{prefix}_DISCARDED", cycle, cycle, cycle + COUNT_SLACK)
            for link_event in link_result.events:
                limit = link_event.phase0 + CLOSE_PHASE + COUNT_SLACK
                for name, cycle in link_event.flag_cycles.items():
                    counters.add(f"{prefix}_{FLAG_COUNTERS[name]}", cycle, cycle, max(limit, cycle + COUNT_SLACK))
                for cycle in link_event.extras:
                    counters.add(f"{prefix}_OVERFLOW", cycle, cycle, cycle + COUNT_SLACK)

        # HALO EXCHANGE
        configs = [config_for(phase0, apb.commits) for phase0 in phase0s]
        sending = send(starts, configs, links, end)
        for cycle, sent_cycle in sending.sent:
            counters.add("HALO_SENT", sent_cycle, cycle, cycle + COUNT_SLACK)
        for cycle in sending.late:
            counters.add("HALO_LATE", cycle, cycle, cycle + COUNT_SLACK)
        sides = {}
        for side in SIDES:
            side_events, gaps = receive_side(side, trace.halo_in.get(side, []), starts, configs, trace.ready_cycle,
                                             end)
            sides[side] = side_events
            for cycle in gaps:
                counters.add(f"HALO_{side.upper()}_DISCARDED", cycle, cycle, cycle + COUNT_SLACK)

        # EVENTS
        buffer = OutputBuffer(trace.out_transfers)
        pup_buffer = OutputBuffer(trace.pup_transfers)
        jet_buffer = OutputBuffer(trace.jet_transfers, JET_FRAME_WORDS)
        tau_buffer = OutputBuffer(trace.tau_transfers, TAU_FRAME_WORDS)
        events, frames, pup_frames, jet_frames, tau_frames = [], [], [], [], []
        records = []
        marked = set() if spy is None else {capture.marked for capture in spy.captures if capture.marked is not None}
        formed = {}
        for index, start in enumerate(starts):
            config = configs[index]
            link_events = [link_result.events[index] for link_result in links]
            side_events = [sides[side][index] for side in SIDES]
            event = self.build_event(start, config, link_events, counters, side_events)
            counters.add("EVENTS", start.phase0, start.phase0, start.phase0 + STATE_SLACK)
            records.append((start.phase0, event.hist_values))
            decision = event.decision_cycle
            if decision > end:
                continue
            lanes = formed.setdefault(start.phase0, [None] * 4) if start.phase0 in marked else None
            pending = buffer.drop_pending, pup_buffer.drop_pending, jet_buffer.drop_pending, tau_buffer.drop_pending
            written, dropped_flag = buffer.decide(decision, event.header_cycle)
            event.dropped = not written
            if written:
                event.words = build_frame(event.bx, event.built, event.emitted_words, event.suppressed,
                                          event.truncated, event.flags, event.vtx_missing, dropped_flag,
                                          halo_flags=event.halo_flags)
                frames.append(event.words)
            written, dropped_flag = pup_buffer.decide(decision, event.header_cycle)
            event.pup_dropped = not written
            if written:
                event.pup_words = build_frame(event.bx, event.built, event.pup_emitted_words, event.pup_suppressed,
                                              event.pup_truncated, event.flags, event.vtx_missing, dropped_flag,
                                              PUP_HEADER_TAG, PUP_TRAILER_TAG, halo_flags=event.halo_flags)
                pup_frames.append(event.pup_words)
            self.count_event(event, counters)
            if lanes is not None:
                lanes[0] = (self.main_words(event, pending[0]), event.dropped)
                lanes[1] = (self.pup_words(event, pending[1]), event.pup_dropped)

            # The jet and tau decisions come 108 and 125 cycles after the others, so they can fall after the end of
            # the trace
            if event.jet_decision_cycle <= end:
                event.jet_decided = True
                written, dropped_flag = jet_buffer.decide(event.jet_decision_cycle, event.jet_header_cycle)
                event.jet_dropped = not written
                if written:
                    event.jet_words = build_jet_frame(event.bx, event.jet, event.pup_emitted, event.flags,
                                                      event.vtx_missing, dropped_flag, event.halo_flags)
                    jet_frames.append(event.jet_words)
                self.count_jets(event, counters)
                if lanes is not None:
                    words = event.jet_words or build_jet_frame(event.bx, event.jet, event.pup_emitted, event.flags,
                                                               event.vtx_missing, pending[2], event.halo_flags)
                    lanes[2] = (words, event.jet_dropped)

            if event.tau_decision_cycle <= end:
                event.tau_decided = True
                written, dropped_flag = tau_buffer.decide(event.tau_decision_cycle, event.tau_header_cycle)
                event.tau_dropped = not written
                if written:
                    event.tau_words = build_tau_frame(event.bx, event.tau, event.pup_emitted, event.flags,
                                                      event.vtx_missing, dropped_flag, event.halo_flags)
                    tau_frames.append(event.tau_words)
                self.count_taus(event, counters)
                if lanes is not None:
                    words = event.tau_words or build_tau_frame(event.bx, event.tau, event.pup_emitted, event.flags,
                                                               event.vtx_missing, pending[3], event.halo_flags)
                    lanes[3] = (words, event.tau_dropped)
            events.append(event)

        # APB READS
        histograms = Histograms(records, apb.swap_requests, apb.hist_widths)
        responses = self.answer_reads(accesses, apb, counters, cadence, histograms)
        reads = [response for access, response in zip(trace.apb, responses) if not access[1]]
        waits = [wait_states(access[1], access[2], under_way(access, trace.ready_cycle)) for access in trace.apb]
        known = [None if access[1] or response is None or response[0] is None else (response[0], 0xFFFFFFFF)
                 for access, response in zip(trace.apb, responses)]
        buffers = trace.buffers or [[unknown_word(buffer, index) for index in range(BUFFER_WORDS)]
                                    for buffer in range(BUFFERS)]
        if spy is not None:
            spy.finish(formed)
            for index, access in enumerate(trace.apb):
                if spy.waits[index] is not None:
                    responses[index], known[index], waits[index] = spy.responses[index], spy.known[index], \
                        spy.waits[index]
            reads = [response for access, response in zip(trace.apb, responses) if not access[1]]
            buffers = spy.buffers

        settled = {name: counters.nominal(name, end + 1) for name in COUNTER_NAMES}
        unsettled = {name for name in COUNTER_NAMES if counters.read(name, end + 1) is None}
        return Result(events=events, frames=frames, counters=settled, apb_reads=reads, lock_log=cadence.lock_log,
                      apb_responses=responses, unsettled=unsettled, started=len(starts),
                      commit_busy=apb.tracker.busy, commit_pending=apb.tracker.pending, pup_frames=pup_frames,
                      halo_out=sending.beats, jet_frames=jet_frames, tau_frames=tau_frames,
                      histograms=histograms, apb_waits=waits, records=records, apb_known=known,
                      buffers=[list(words) for words in buffers], receiver_beats=beats,
                      captures=[] if spy is None else spy.captures, marked=sorted(marked),
                      capture_status=[] if spy is None else spy.status_history(),
                      cadences=[] if spy is None else spy.cadences)

    def main_words(self, event, pending):
        if event.words is not None:
            return event.words
        return build_frame(event.bx, event.built, event.emitted_words, event.suppressed, event.truncated,
                           event.flags, event.vtx_missing, pending, halo_flags=event.halo_flags)

    def pup_words(self, event, pending):
        if event.pup_words is not None:
            return event.pup_words
        return build_frame(event.bx, event.built, event.pup_emitted_words, event.pup_suppressed, event.pup_truncated,
                           event.flags, event.vtx_missing, pending, PUP_HEADER_TAG, PUP_TRAILER_TAG,
                           halo_flags=event.halo_flags)

    def count_spy(self, spy, counters):
        for cycle in spy.errors:
            counters.add("APB_ERRORS", cycle)
        for capture in spy.captures:
            if capture.done is not None:
                counters.add("CAPTURES", capture.done, capture.done - SPY_SLACK, capture.done + SPY_SLACK)
        for cadence in spy.cadences:
            counters.add("PLAY_CADENCES", cadence.phase0, cadence.phase0 - SPY_SLACK, cadence.phase0 + SPY_SLACK)
        for link, cycles in enumerate(spy.discarded):
            for cycle in cycles:
                counters.add(f"PLAY_DISCARDED{link}", cycle, cycle, cycle + COUNT_SLACK)

    def build_event(self, start, config, link_events, counters, side_events=()):
        # STORES
        logs, outside = store_event(link_events, side_events, config)
        stored = {name: log.stored for name, log in logs.items()}
        for link, name in enumerate(LINKS):
            for item in stored[name]:
                if not item.exchanged:
                    counters.add(f"{name}_ACCEPTED", item.cycle, item.cycle, item.cycle + COUNT_SLACK)
            for cycle in outside[link]:
                counters.add(f"{name}_OUTSIDE", cycle, cycle, cycle + COUNT_SLACK)
        self.count_exchange(start, side_events, logs, counters)

        vertex = link_events[MU].vertex
        vertex_z0 = unpack_vertex(vertex[1]).z0 if vertex else 0
        event = Event(phase0=start.phase0, bx=start.bx, config=config,
                      flags={link: link_events[link].flags for link in range(len(LINKS))},
                      vtx_missing=vertex is None, objects=stored, vertex_z0=vertex_z0,
                      halo_flags={side: False for side in SIDES})
        for side_event in side_events:
            event.halo_flags[side_event.side] = side_event.flagged
            event.halo_sides[side_event.side] = side_event
        event.stores = logs
        event.extras = {LINKS[link]: list(link_event.extras) for link, link_event in enumerate(link_events)}
        event.capacity_drops = {LINKS[link]: beyond_capacity(link, link_event)
                                for link, link_event in enumerate(link_events)}

        tracks, hadronic, em, muons = (stored[name] for name in LINKS)
        pv = pv_flags(tracks, vertex_z0, config)
        linking = link_objects(tracks, hadronic, em, muons, config)
        subtraction = subtract(tracks, hadronic, em, linking)
        seeds = neutral_seeds(hadronic, em, linking, subtraction, config)
        neutrals, records = neutral_candidates(seeds, tracks, pv, config)
        candidates = charged_candidates(tracks, linking.tracks, pv, config) + neutrals

        event.pv = pv
        event.links = linking.tracks
        event.em_links = linking.em_track
        event.mu_links = linking.mu_track
        event.electrons = linking.electron
        event.track_sums = subtraction.track_sums
        event.remainders = {LINKS[HAD]: subtraction.had_remainders, LINKS[EM]: subtraction.em_remainders}
        event.neutrals = records

        survivors, suppressed = pack(candidates, config)
        emitted_words, truncated = sort_and_truncate(survivors)
        event.candidates = candidates
        event.built = len(candidates)
        event.suppressed = suppressed
        event.truncated = truncated
        event.emitted = len(emitted_words)
        event.emitted_words = emitted_words

        survivors, suppressed = pack_puppi(candidates, config)
        emitted_words, truncated = sort_and_truncate(survivors)
        event.pup_suppressed = suppressed
        event.pup_truncated = truncated
        event.pup_emitted = len(emitted_words)
        event.pup_emitted_words = emitted_words
        event.jet = run_jets(emitted_words, len(emitted_words), config)
        event.tau = run_taus(emitted_words, len(emitted_words), config)
        event.hist_values = event_values(event)
        return event

    def count_exchange(self, start, side_events, logs, counters):
        limit = start.phase0 + CLOSE_PHASE + COUNT_SLACK
        for side_event in side_events:
            prefix = f"HALO_{side_event.side.upper()}"
            if side_event.flagged:
                cycle = side_event.flag_cycle
                counters.add(f"{prefix}_FLAGGED", cycle, cycle, max(limit, cycle + COUNT_SLACK))
            for cycle in side_event.idle:
                counters.add(f"{prefix}_DISCARDED", cycle, cycle, cycle + COUNT_SLACK)
        for log in logs.values():
            discarded = [(cycle, side) for cycle, side, _reason in log.rejected] + list(log.full)
            discarded += [(cycle, side) for cycle, side, _slot in log.lost]
            for cycle, side in discarded:
                counters.add(f"HALO_{side.upper()}_DISCARDED", cycle, cycle, cycle + COUNT_SLACK)
        read = start.phase0 + BANK_READ_PHASE
        for side in SIDES:
            held = sum(1 for log in logs.values() for item in log.stored if item.source == side)
            if held:
                counters.add(f"HALO_{side.upper()}_STORED", read, amount=held)

    def count_event(self, event, counters):
        decision = event.decision_cycle
        counters.add("FRAMES_DROPPED" if event.dropped else "FRAMES", decision)
        counters.add("CAND_BUILT", decision, amount=event.built)
        counters.add("CAND_SUPPRESSED", decision, amount=event.suppressed)
        counters.add("CAND_TRUNCATED", decision, amount=event.truncated)
        counters.add("CAND_EMITTED", decision, amount=event.emitted)
        counters.add("PUP_FRAMES_DROPPED" if event.pup_dropped else "PUP_FRAMES", decision)
        counters.add("PUP_CAND_EMITTED", decision, amount=event.pup_emitted)
        counters.add("PUP_CAND_TRUNCATED", decision, amount=event.pup_truncated)
        counters.add("PUP_CAND_SUPPRESSED", decision, amount=event.pup_suppressed)
        if event.vtx_missing:
            counters.add("VERTEX_MISSING", decision, event.phase0 + 8, decision)

    def count_jets(self, event, counters):
        decision = event.jet_decision_cycle
        counters.add("JET_FRAMES_DROPPED" if event.jet_dropped else "JET_FRAMES", decision)
        counters.add("JET_JETS", decision, amount=len(event.jet.jets))
        counters.add("JET_UNCLUSTERED", decision, amount=len(event.jet.unclustered))
        counters.add("JET_LOST_SEEDS", decision, amount=len(event.jet.lost_seeds))

    def count_taus(self, event, counters):
        decision = event.tau_decision_cycle
        counters.add("TAU_FRAMES_DROPPED" if event.tau_dropped else "TAU_FRAMES", decision)
        counters.add("TAU_TAUS", decision, amount=len(event.tau.taus))
        counters.add("TAU_ISOLATED", decision, amount=event.tau.isolated_count)
        counters.add("TAU_LOST_SEEDS", decision, amount=len(event.tau.lost_seeds))

    def answer_reads(self, accesses, apb, counters, cadence, histograms=None):
        locked = locked_timeline(cadence.lock_log)
        responses = []
        for (cycle, write, address, _data, _strobes), decided in zip(accesses, apb.responses):
            if write:
                responses.append(decided)
                continue
            register = decode(address)
            if register is None:
                responses.append((0, 1))
                continue
            value = None if histograms is None else histograms.read(address, cycle)
            if value is None:
                value = self.read_value(register, cycle, apb, counters, locked, cadence)
            responses.append(None if value is None else (value, 0))
        return responses

    def read_value(self, register, cycle, apb, counters, locked, cadence):
        if register.access == "CNT":
            return counters.read(register.name, cycle)
        if register.access == "S":
            return shadow_at(apb.history, register.name, cycle)
        if register.name in ("CTRL", "COMMIT"):
            return 0
        if register.name == "STATUS":
            bits = (locked.at(cycle), apb.tracker.busy.at(cycle), apb.tracker.pending.at(cycle))
            if None in bits:
                return None
            return bits[0] | bits[1] << 1 | bits[2] << 2
        if register.name == "EXPECTED_BX":
            value = 0
            for start in cadence.starts:
                if start.phase0 <= cycle <= start.phase0 + STATE_SLACK:
                    return None
                if start.phase0 < cycle:
                    value = start.bx
            return value
        return BY_NAME[register.name].reset
