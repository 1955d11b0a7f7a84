Giulianova-PFC microarchitecture
================================

The instance is a fixed-schedule pipeline. Every unit handles a fixed number of
slots per event on a fixed timetable, so no unit stalls another and the latency
is the same for every event. Flow control from outside reaches only the input
links, which never stall after reset, and the two output lanes, each decoupled
by a two-frame buffer of its own.

.. code-block:: text

    tracks ---> link_rx --+                        +--> puppi_vertex ---------> puppi_cone x4 --+                               keys
    hadronic -> link_rx --+                        |    (3 PV sets)             (3 lane sets)     |                         +--> sorter ----------+
    em -------> link_rx --+--> regionizer --track--+--> had_linker --+                            v                         |    (2 banks)        +--> framer --> lane
    muon+vtx -> link_rx --+    (2 banks)    stream +--> em_linker ---+--> pf_arbiter ----------> puppi_weight -> packer ----+                     |    (2-frame
                   ^                        +      +--> mu_linker ---+    (sums, 2 lanes)                                   +--> cand_store ------+    buffer)
               cadence              cluster and muon sets ----------------^                                                      words (3 copies)
                                   regs (APB4, shadow copies, commit token, counters) --> every unit

    packer --+--> pup_sorter ---------+
    (PUPPI   |                        +--> pup_framer --> PUPPI lane
     mask)   +--> pup_cand_store -----+

This document fixes the contracts between units: the schedule, the streams and
the ports. What is seen at the block's ports is in the interface specification.

Event cycles
------------

Inside the block time is counted in event cycles. Event cycle 0 is the cycle in
which the cadence timer asserts ``evt_start``. It comes two cycles after the
phase-0 beat is on the input ports, because every link has an input register
(stage A) and a processing register (stage B). The beat of phase n is in stage B
in event cycle n.

.. list-table:: Schedule of one event
   :header-rows: 1

   * - Event cycle
     - Step
   * - -1
     - Cadence decides the event start from the stage-A headers and takes the
       commit token
   * - 0
     - ``evt_start``, event context valid
   * - 0 to 7
     - Header window (stage B)
   * - 8
     - ``window_end``: links without a header are missing
   * - 12
     - ``settle``: links without a header take the event's geometry
   * - 0 to 59
     - Object beats of the event in stage B, written to bank (event mod 2)
   * - 60
     - ``close`` of the event: still open means truncated
   * - 64
     - ``swap``: the bank becomes the read bank, the descriptor is formed
   * - 65 to 97
     - Read side of the bank stable (clusters, muons, vertex)
   * - 66 to 97
     - Track stream, slot s in cycle 66 + s
   * - 96
     - ``evt_start`` of event k+2 clears the bank's write side
   * - 67 to 90
     - Hadronic linker PE j loads cluster j as slot 0 passes it (67 + j)
   * - 94 to 125
     - Hadronic link of track slot s in cycle 94 + s
   * - 126
     - EM and muon links final, held for 48 cycles
   * - 128 to 143
     - Hadronic sums, two tracks a cycle
   * - 144 to 183
     - Arbiter window, slot s of both lanes in cycle 144 + s
   * - 156 to 195
     - Cone partial sums of neutral slot s in cycle 156 + s
   * - 176 to 215
     - PUPPI weight output, slot s in cycle 176 + s
   * - 180 to 219
     - Packer output, fill of both sorters and write of both word stores,
       slot s in cycle 180 + s
   * - 221
     - Sorter insertion banks final, copied to the drain banks
   * - 222 to 267
     - Drain of both sorters, 46 keys each, slot s in cycle 222 + s
   * - 250 to 295
     - Word store reads for frame slot s in cycle 250 + s
   * - 251
     - Both frames written or dropped (port cycle P + 253), each framer on its
       own buffer
   * - 252 to 297
     - Slot words into the CRC and the output buffers, slot s in cycle 252 + s
   * - 254
     - Frame headers on both lanes (port cycle P + 256)

Every copy of event state follows one rule. Event k+N may rewrite an entry only
after event k's last read of that same entry, so a copy is needed for every 48
cycles, rounded up, from an entry's first write to its last read. The arbiter
track copy (written from 66, read until 183), its cluster copies (written from
66, read until 183), the PUPPI lane sets (written from 66, read until 183) and
the candidate word store (written from 180, read until 295) need three copies
each, and so does the PUPPI word store. The linker PEs reload with every event's
slot 0, and the arbiter's track sum copy is read before the next event writes
it, so they need one.

Streams
-------

Every stream between units is registered at the sender. It carries a
``slot_t`` (``active``, ``first``, ``last``, ``slot``) that marks each slot of
an event in consecutive cycles, the payload with its own valid bit, and the
event descriptor ``evt_desc_t``. The descriptor is valid from the first slot
and held until the next first slot. A count that a unit adds (``built`` by the
arbiter, ``suppressed`` by the packer) is final on that unit's last slot. The
packer's suppressed count of the PUPPI stream is not in the descriptor. It
leaves on a port of its own with the same timing.

The commit token travels in ``evt_desc_t.commit``. A unit that reads a setting
keeps its own active copy and loads it from the shadow (``cfg_i``) in the cycle
the first slot of an event whose descriptor carries the token reaches the
stage that uses the setting. Loading it at the unit's input is enough only
when every slot of the previous event has used the setting by then, and a
deep pipeline therefore carries the token bit with slot 0 to the using stage.
``commit_now_i`` loads every active copy at once. Active copies reset to
``cfg_default()``. The PUPPI stream settings (``pup_cfg_t``) follow the same
rule in the packer, the only unit that reads them, and reset to
``pup_cfg_default()``. The shadow is frozen from the ``COMMIT`` write until the
token's frame decision, so a stage late in the pipeline still reads the
committed values.

Units and ports
---------------

All units take ``clk_i`` and ``rst_ni`` and use ``gpf_pkg``.

gpf_cadence
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``hdr_valid_i``
     - ``[NumLinks-1:0]``
     - Header beat in stage A of each link
   * - ``hdr_bx_i``
     - ``[NumLinks-1:0][BxW-1:0]``
     - Its crossing number
   * - ``commit_pending_i``
     - 1
     - A commit waits for an event
   * - ``commit_take_o``
     - 1
     - Pulse in event cycle -1 of the event that takes the token
   * - ``locked_o``
     - 1
     - Timer locked
   * - ``expected_bx_o``
     - ``[BxW-1:0]``
     - Expected crossing number of the latest started event
   * - ``evt_start_o``
     - 1
     - Event cycle 0
   * - ``evt_ctx_o``
     - ``evt_ctx_t``
     - Crossing number, parity, set and token of the event, valid at
       ``evt_start_o`` and held
   * - ``window_o``
     - 1
     - Event cycles 0 to 7 of the latest started event
   * - ``late_o``
     - 1
     - Event cycles 8 to 47 of the latest started event
   * - ``window_end_o``
     - 1
     - Event cycle 8
   * - ``settle_o``
     - 1
     - Event cycle 12
   * - ``close_o``, ``close_parity_o``
     - 1, 1
     - Event cycle 60 of the event with that parity
   * - ``swap_o``, ``swap_parity_o``
     - 1, 1
     - Event cycle 64 of the event with that parity
   * - ``lock_lost_o``
     - 1
     - Pulse when the lock is lost

The timer keeps counting phases while it hunts, so the strobes of events that
started before a loss of lock still come on time.

gpf_link_rx
~~~~~~~~~~~

Parameters ``Capacity`` (objects per event) and ``HasVertex`` (the muon link).

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``tdata_i``, ``tvalid_i``, ``tready_o``, ``tlast_i``, ``tuser_i``
     -
     - AXI4-Stream sink
   * - ``hdr_valid_o``, ``hdr_bx_o``
     - 1, ``[BxW-1:0]``
     - Stage-A header view for the cadence
   * - ``evt_start_i``, ``evt_ctx_i``, ``window_i``, ``late_i``,
       ``window_end_i``, ``close_i``, ``close_parity_i``
     -
     - Cadence strobes
   * - ``obj_valid_o``, ``obj_vertex_o``, ``obj_parity_o``, ``obj_data_o``
     - 1, 1, 1, ``[WordW-1:0]``
     - Kept object one cycle after its beat is in stage B, with its event parity
   * - ``hdr_accept_o``
     - 1
     - The link accepted its header for the latest event, aligned with the
       object outputs
   * - ``flags_o``
     - ``link_flags_t [1:0]``
     - Flags of the event with each parity, final one cycle after its close,
       cleared at the ``evt_start`` of the next event with that parity
   * - ``cnt_o``
     - ``rx_cnt_t``
     - Counter increments

gpf_regionizer
~~~~~~~~~~~~~~

The regionizer loads the event geometry, locates the link objects in four
``gpf_regionizer_locate`` units and counts them against the region. The stores
and the read side sit in ``gpf_region_store``, which takes the located objects
straight from the locate output flops. The stores are kept in a unit of their
own so that the regionizer stays small enough to be laid out whole.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``evt_start_i``, ``evt_ctx_i``, ``settle_i``
     -
     - Cadence strobes
   * - ``obj_valid_i``, ``obj_vertex_i``, ``obj_parity_i``, ``obj_data_i``,
       ``hdr_accept_i``
     - ``[NumLinks-1:0]``, data ``[NumLinks-1:0][WordW-1:0]``
     - Link receiver outputs
   * - ``cfg_i``, ``halo_cfg_i``, ``commit_now_i``
     - ``cfg_t``, ``halo_cfg_t``, 1
     - Geometry shadow, exchange enables and the immediate commit
   * - ``located_o``
     - ``located_t [NumLinks-1:0]``
     - Located objects, two cycles after the locate inputs
   * - ``halo_o``
     - ``halo_group_t``
     - Exchange output group
   * - ``cnt_o``
     - ``region_cnt_t [NumLinks-1:0]``
     - Objects inside and outside the region
   * - ``halo_cnt_o``
     - ``halo_send_cnt_t``
     - Sent and late counts of the send tap

Each link takes the event's geometry from the shadow when it accepts the header
of the token's event, or at ``settle`` if it has none by then. A late beat of
the previous event on that link is therefore still converted with the old
geometry.

The field ``located_t.in_region`` carries the locate unit's ``inside_o``. It
cannot be named ``inside``, which is a SystemVerilog keyword.

gpf_region_store
~~~~~~~~~~~~~~~~

The region store holds both event banks of every class and drives the track
stream and the read side.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``evt_start_i``, ``evt_ctx_i``, ``swap_i``, ``swap_parity_i``
     -
     - Cadence strobes
   * - ``located_i``
     - ``located_t [NumLinks-1:0]``
     - Located link objects from ``gpf_regionizer``
   * - ``link_flags_i``
     - ``link_flags_t [NumLinks-1:0][1:0]``
     - Link flags of each parity, for the descriptor
   * - ``xobj_i``
     - ``halo_obj_t [NumSides-1:0][NumLinks-1:0]``
     - Located exchange objects of the receive units
   * - ``trk_slot_o``, ``trk_valid_o``, ``trk_o``, ``desc_o``
     - ``slot_t``, 1, ``local_track_t``, ``evt_desc_t``
     - Track stream, slot s in event cycle 66 + s, valid when slot s holds a
       track
   * - ``had_o``, ``had_valid_o``, ``em_o``, ``em_valid_o``, ``mu_o``,
       ``mu_valid_o``, ``vtx_z0_o``, ``vtx_valid_o``
     -
     - Read side of the bank, stable in event cycles 65 to 97
   * - ``vertex_missing_o``
     - 1
     - Pulse in event cycle 65 for an event without a vertex word
   * - ``halo_cnt_o``
     - ``halo_store_cnt_t``
     - Stored and lost counts of the exchange objects

The descriptor carries ``bx``, ``flags``, ``vtx_missing``, ``commit``, ``set``
and the class counts ``objects`` of the streamed event, so the unit keeps its
own copy of the event context per parity.

The class counts are the first four histogram values. Each bank has one 8-bit
counter per class (``objects_q``), cleared by the ``evt_start`` of the event
that takes the bank. A counter adds the class's link write (a link object in
the region, as counted in ``ACCEPTED``) and every exchange object of either
side that reaches the store with the bank's parity, whether or not it gets a
slot. An exchange object that a later link object pushes out was therefore
counted when it arrived, and nothing is subtracted. A link object outside the
region or in an enabled side's phi halo arrives with ``in_region`` low, and
the receive units drop exchange objects outside the region, in the core or
outside an open cycle before ``xobj_i``, so none of these counts. The vertex
word is not an object. The counters of the read bank are copied into
``desc_q.objects`` with the other fields when slot 0 is fetched.

A receive side is open for 48 cycles at most and delivers one object per class
and cycle, so a count is at most the capacity plus 96 (128, 120, 112 and 100).
The counters therefore never saturate, and ``ObjectsNoWrap`` checks that the
ninth bit of the sum stays clear. ``ObjectsFinalWhileFrozen`` checks that a
bank's counts do not change from its select until it is cleared.

The two track banks share one ``gpf_ram_1r1w`` of 64 words, which maps to the
64x64 macro. Bank b holds slot s at address 32b + s, and the 62-bit local track
is padded to the 64-bit word. The track link writes at most one entry a cycle.
The stream reads slot s in event cycle 64 + s, the RAM returns it one cycle
later and the output register shows it in event cycle 66 + s. A bank takes its
last write in event cycle 62 and the next write only after event k+2 starts in
event cycle 96, so a read never meets a write of the same word.

The cluster, muon and vertex banks stay register arrays, because the linkers
read every entry of the read bank in parallel. In event cycle 63 the unit
registers one select bit per bank and slot, set for the stored entries of the
bank that is about to be read. Each read-side bit is then an AND-OR of the two
bank flops, empty slots read zero, and one output register stage
follows, so the read side shows the bank from event cycle 65. The age counters
give cycle 63 even when the next event never starts after a loss of lock, and
the read side then holds. Otherwise it holds until the select of the next event
or until event k+2 clears the bank in event cycle 96, whichever comes first,
and in the second case it reads empty from event cycle 98.

A select in front of one output register replaces a third loaded copy of the
banks. Both keep the outputs registered, and the select costs fewer cells.

gpf_regs
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - APB4 slave ports
     -
     - As at the top level
   * - ``cfg_o``
     - ``cfg_t``
     - Shadow of the main settings
   * - ``pup_cfg_o``
     - ``pup_cfg_t``
     - Shadow of the PUPPI stream settings (``PUP_SUPPRESS``, ``PUP_THR_*``)
   * - ``commit_pending_o``, ``commit_take_i``, ``commit_now_o``
     -
     - Commit token, handed over by the cadence
   * - ``evt_start_i``
     -
     - Event cycle 0 of every event
   * - ``frame_done_i``, ``frame_commit_i``
     -
     - The main framer wrote or dropped a frame, and whether its event carried
       the token
   * - ``locked_i``, ``expected_bx_i``
     -
     - ``STATUS.LOCKED`` and ``EXPECTED_BX``
   * - ``rx_cnt_i``, ``region_cnt_i``
     - ``rx_cnt_t``, ``region_cnt_t``, one per link
     - Link counter increments
   * - ``event_cnt_i``
     - ``event_cnt_t``
     - Event counter increments, with the frame counts of the main framer
   * - ``pup_event_cnt_i``
     - ``event_cnt_t``
     - Frame counts of the PUPPI framer
   * - ``halo_cfg_o``
     - ``halo_cfg_t``
     - Shadow of ``HALO_CTRL``
   * - ``halo_rx_cnt_i``, ``halo_cnt_i``
     - ``halo_rx_cnt_t [NumSides-1:0]``, ``halo_cnt_t``
     - Halo counter increments of the receive units, the regionizer and the
       region store
   * - ``jet_cfg_o``
     - ``jet_cfg_t``
     - Shadow of ``JET_SEED``, ``JET_CONE`` and ``JET_HT``
   * - ``jet_cnt_i``
     - ``jet_cnt_t``
     - Frame counts of the jet framer
   * - ``tau_cfg_o``
     - ``tau_cfg_t``
     - Shadow of ``TAU_SEED``, ``TAU_CONE`` and ``TAU_ISO``
   * - ``tau_cnt_i``
     - ``tau_cnt_t``
     - Frame counts of the tau framer
   * - ``hist_swap_o``
     -
     - Flop, high in the cycle after an accepted ``SWAP`` write
   * - ``hist_widths_o``
     - ``hist_widths_t``
     - ``HIST_WIDTHS``
   * - ``hist_read_o``, ``hist_read_hist_o``, ``hist_read_bin_o``
     - 1, 3, 5
     - Window read request, flops, with the histogram (``paddr_i[9:7]``) and
       bin (``paddr_i[6:2]``) held from the request
   * - ``hist_read_data_i``
     - 32
     - Bin of the frozen bank, from a flop of ``gpf_hist``, two cycles after
       ``hist_read_o``
   * - ``hist_pending_i``
     -
     - A swap waits in ``gpf_hist`` (cycles ``C + 2`` to ``S``)
   * - ``hist_frozen_widths_i``, ``hist_frozen_events_i``
     - ``hist_widths_t``, 32
     - Widths and event count of the frozen bank

The address decode works on pages (``paddr_i[11:8]``) and words
(``paddr_i[7:2]``). The shadow words of page 0 are contiguous from 0x040 to
0x0DC, so a word is a shadow word by its range alone. Same-shape words share
one branch: the ``THR_*`` and ``PUP_THR_*`` words index ``pt_threshold`` by
their offset from the first word of the group, in the order of
``pt_class_e``, and the PUPPI band and resolution tables index by the low
address bits. Each branch of the read multiplexer gives the register image,
the strobed bytes are merged into it once, and the write decode loads the
fields back from the merged word.

The block counts events in flight (``evt_start_i`` up, ``frame_done_i`` down).
``commit_now_o`` pulses when a commit is pending, no event is in flight and
``commit_take_i`` is low.

The PUPPI settings are a second shadow with the same write, refusal and freeze
rules, so ``pup_cfg_o`` holds the content at the ``COMMIT`` write for as long
as ``cfg_o`` does. The unit that applies the PUPPI selection loads its active
copy from it with the token, as for ``cfg_o``.

The PUPPI framer reports on ``pup_event_cnt_i``. Its ``frame_written``,
``frame_dropped``, ``emitted``, ``truncated`` and ``suppressed`` fields feed the
five ``PUP_`` counters (event page words 10 to 14), which clear with the
others, and the remaining fields are not read. Only the main framer's decision
counts the event out of flight and releases the frozen shadow. Both framers
decide in the same cycle, so a dropped PUPPI frame leaves ``COMMIT_BUSY`` as it
is.

The counters sit in ``gpf_regs_counters`` (``u_counters``), so that neither
module passes about 600 lines. It holds the link, event, halo, jet and tau counter
banks with their own decode, reports whether an address is a counter word
(``hit_o``) and returns its value. ``gpf_regs`` keeps the APB response, the
decode of the control and resolution pages, the shadows and the commit token.
It marks a counter word as mapped and read-only by ``hit_o``, feeds the
refused accesses back as the ``APB_ERRORS`` increment and passes the clear of
``CTRL.CNT_CLEAR`` to every bank. On the event page the event, halo, jet and
tau counters form one table of the page's 64 words, so a counter read is one
64-to-1 select. The jet and tau counters take their increments at their own
framer's decision, long after the event has left the events in flight.

The histogram registers are words 6 to 9 of page 0, and the window takes
pages 4 to 7 (``paddr_i[11:10]`` is 01). None of them is guarded, so
``COMMIT_BUSY`` never refuses them. Window writes and writes to
``HIST_STATUS`` and ``HIST_EVENTS`` are read-only errors with no wait state.
``HIST_STATUS.PENDING`` is ``hist_swap_o`` or ``hist_pending_i``, which covers
cycles ``C + 1`` to ``S``. Note that no access phase can fall in ``C + 1``, so
only ``hist_pending_i`` is ever seen by a read.

``pready_o`` stays a flop. A window read is caught in its setup phase
(``psel_i`` high, ``penable_i`` and ``pwrite_i`` low, window address), so the
edge that ends the setup phase clears the ready flop, sets ``hist_read_o`` and
loads the histogram and bin. In the first access cycle ``A`` the request is
with ``gpf_hist``, and ``hist_read_o`` keeps the ready flop low in ``A + 1``.
``window_wait_q``, high in ``A + 1``, stops the running access from being
caught as a new request. In ``A + 2`` ready is high and the read multiplexer
passes ``hist_read_data_i`` to ``prdata_o``. Every other access sees
``pready_o`` as before, low in reset and high from the first edge after it.

An access phase that is already running when reset is released has had no
setup phase out of reset. When it is a window read, the request is made in its
first cycle after reset, where ready is still low from reset, so this one read
waits three cycles instead of two.

gpf_hist
~~~~~~~~

The histogram unit keeps two banks of bins. Each bank is one ``gpf_ram_1r1w``
of ``NumHistograms * NumBins / 2`` words of two bins (128x64 at full size,
the 128x64 macro with ``GPF_MACRO_RAM``). Bin b of histogram h sits in word
``(NumBins / 2) * h + b / 2`` (16h + b/2), the even bin in the low half. One
bank is live and takes the updates, the other is frozen and serves the window
reads. We keep one valid bit per word and bank in flops (``valid_q``, 256
bits), so a bank is emptied in one edge and its RAM never has to be cleared.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Contract
   * - ``record_valid_i``, ``record_value_i``
     - 1, ``[NumHistograms-1:0][ValueW-1:0]``
     - The packer's record of one event, valid for one cycle R (event cycle
       220, port cycle ``P + 222``). At least ``NumHistograms + 1`` cycles
       apart
   * - ``swap_req_i``
     - 1
     - Cycle ``C + 1`` of a ``SWAP`` write in access cycle ``C``
   * - ``widths_i``
     - ``[NumHistograms-1:0][HistWidthW-1:0]``
     - ``HIST_WIDTHS`` as written, taken by the new live bank in the swap
       cycle
   * - ``read_req_i``, ``read_hist_i``, ``read_bin_i``
     - 1, ``[HistIndexW-1:0]``, ``[BinIndexW-1:0]``
     - Window read, high in the first access cycle A
   * - ``read_data_o``
     - ``[BinW-1:0]``
     - The bin of the read from cycle A + 2, held until the next read
   * - ``pending_o``
     - 1
     - A swap waits, in cycles ``C + 2`` to S
   * - ``frozen_widths_o``, ``frozen_events_o``
     - ``[NumHistograms-1:0][HistWidthW-1:0]``, ``[EventW-1:0]``
     - Widths and event count of the frozen bank, from S + 1

Every output comes from a flop. The event counts and widths are kept by role
rather than by bank (``live_events_q``, ``frozen_events_q``,
``live_widths_q``, ``frozen_widths_q``), and the swap exchanges them. The
frozen values therefore need no bank multiplexer in front of the outputs.

Update
^^^^^^

An update runs eight read-modify-writes on consecutive cycles, op i on
histogram i, and is in flight in cycles R to R + 8 (``HistUpdateCycles``).
The bins of all eight values are formed in cycle R from the live widths,
``min(v >> w, NumBins - 1)``. Op 0 reads straight from the record, and the
other seven bins wait in a shift register (``bins_q``), so each later read
address comes from a flop.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - R
     - Bins of every histogram. Op 0 reads word ``{0, bin/2}`` of the live
       bank. The live event count counts the record, saturating
   * - R + i, i = 1 to 7
     - Op i reads word ``{i, bin/2}``. Op i - 1 writes its word back
   * - R + 8
     - Op 7 writes its word back
   * - R + 9
     - First cycle in which a waiting swap is made

In the write cycle of an op the RAM data is taken as zero when the word's
valid bit is clear, because the word still holds counts from an earlier fill
of the bank. The addressed half is incremented, held at all ones when it is
already there, and the whole word is written back with its valid bit set.
The valid bit is looked up from the registered write address in the same
cycle, beside the RAM access. Every op addresses a different histogram, so no
write is forwarded to a later read. At reduced ``NumHistograms`` the ops are 0
to ``NumHistograms - 1`` and the update is in flight for ``NumHistograms + 1``
cycles.

The path from ``record_value_i`` to the RAM read address in cycle R is a
4:1 shift of 8 bits, a compare with 31, the 2:1 select between the record and
``bins_q`` and the 2:1 port multiplexer of the bank. The write cycle holds
the RAM read, a 2:1 half select, the valid mask, one 32-bit increment and the
merge into the write word.

Swap
^^^^

A request is made in the cycle it arrives (S = C + 1) unless an update is in
flight, that is ``record_valid_i``, a read still to issue or a write in that
cycle. It then waits in ``pending_q``, which is ``pending_o``, and is made in
the first cycle without an update, R + 9. With R at port cycle ``P + 222``
the update is in flight in ``P + 222`` to ``P + 230`` and a waiting swap is
made in ``P + 231``. A request that arrives while one waits, or in S itself,
sets nothing new. A ``SWAP`` written in S arrives in S + 1 and is a new
request. At the edge that ends S:

- ``live_bank_q`` toggles, so the old frozen bank becomes live and the old
  live bank frozen,
- the valid bits of the new live bank are cleared, all in that edge,
- ``live_events_q`` clears and ``frozen_events_q`` takes the old live count,
- ``live_widths_q`` takes ``widths_i`` and ``frozen_widths_q`` the old live
  widths.

Window read
^^^^^^^^^^^

The read takes three cycles from the first access cycle A, counted in
``gpf_regs`` and ``gpf_hist`` together.

.. list-table::
   :header-rows: 1

   * - Cycle
     - ``gpf_regs``
     - ``gpf_hist``
   * - A - 1
     - Setup phase caught, histogram and bin loaded
     -
   * - A
     - ``hist_read_o`` high, ``pready_o`` low
     - RAM read of word ``{h, b/2}`` of the frozen bank, valid bit sampled
   * - A + 1
     - ``pready_o`` low, ``window_wait_q`` high
     - RAM data, ``read_data_q`` loaded at the edge that ends the cycle
   * - A + 2
     - ``pready_o`` high, ``prdata_o`` is ``hist_read_data_i``
     - ``read_data_o`` holds the bin

A read in cycle A reads word ``{h, b/2}`` of the bank that is frozen in A and
samples that word's valid bit in A, together with the bank and the half. The
RAM returns the word in A + 1, and ``read_data_q`` takes the half, or zero
for a clear valid bit, at the edge that ends A + 1. The read sees the frozen
bank as it is in A, even when A is the swap cycle. The RAM read port of the
live bank serves only the updates and that of the frozen bank only the window
reads, so the two never meet on one port. A bank read in a swap cycle A
becomes live in A + 1, but its first update write comes no earlier than
A + 2, after the read data has left the RAM.

Reset clears the control state only (valid bits, roles, widths to
``HistWidthsReset``, counts, ``pending_q``, the update and read pipelines and
``read_data_q``). The RAM contents are not reset, and the clear valid bits
hide them.

Assertions check that no record arrives during an update
(``NoRecordInUpdate``), that a swap is never made in one
(``SwapOutsideUpdate``) and that the live bank holds over it
(``LiveBankHeldInUpdate``). A swap waits only for an update
(``WaitOnlyForUpdate``), a bank is not written in the cycle its window read
returns (``ReadBankNotWritten``), the frozen state changes only at a swap
(``FrozenBankHeld``) and the live count never falls between swaps
(``LiveEventsCount``). Update, write and read addresses stay inside the RAM
(``UpdateAddrInRange``, ``WriteAddrInRange``, ``ReadAddrInRange``), and the
control inputs and all outputs are known after reset. ``OpsInOrder`` checks
that op 0 is never issued from the shift register. The live and frozen
banks are one flop and its inverse, so they cannot coincide and need no check.

gpf_pf_arbiter
~~~~~~~~~~~~~~

Inputs: the track stream and its descriptor, the hadronic link stream
(``had_slot_i``, ``had_link_i``), the EM and muon links (``em_done_i``,
``em_link_i``, ``mu_done_i``, ``mu_link_i``), the cluster read side
(``had_i``, ``had_valid_i``, ``em_i``, ``em_valid_i``), ``cfg_i`` and
``commit_now_i``. Outputs: ``slot_o`` (``slot_t``), ``lane_o``
(``lane_t [NumLanes-1:0]``) and ``desc_o``, slot s in event cycle 144 + s for
s = 0 to 39. Lane 0 carries the charged candidates in track slot order (slots
32 to 39 empty). Lane 1 carries neutral slot s, the neutral hadron of
hadronic slot s for s below 24 and the photon of EM slot s - 24 above, each
with input index 32 + s and its unweighted remainder as pt. The track copy
holds three events in a ``gpf_ram_1r1w``.

The sums sit in ``gpf_pf_sums``. Each track pt waits 28 cycles in a delay line
and is stored with its hadronic link as the link arrives (event cycle 94 + s).
Pairs of tracks are read from event cycle 125, looked up against the EM and
muon links in the next cycle and accumulated in the one after, so the 24 sums
change in event cycles 128 to 143 and are final in 143. The lookup forms the
muon and electron tags (the electron tag with the muon veto) and the EM
subtraction. The EM links and taken pts are copied on the last pair, because
the next event's links replace them while this event's photons are still in
the window.

The neutral slots sit in ``gpf_pf_neutral``. The cluster payloads are copied
from the read side into two ``gpf_ram_1r1w`` (hadronic and EM), three event
sets each, written in event cycles 66 to 89. For neutral slot s the RAM is read
in event cycle 140 + s, the resolution entry is selected in 141 + s and
multiplied by ``res_k`` in 142 + s, and the remainder and the cut are formed in
143 + s, so the slot leaves in 144 + s. ``res_k`` and both tables load when the
token's neutral pipeline starts (event cycle 139). The previous event's window
has ended by then, and the shadow cannot change between the token's phase 0
and that cycle because it is frozen.

The built count of the window is the charged count plus each neutral as it
passes, so it is final on the last window slot. The weight unit and the packer
carry the count of the last slot to their own last slot.

gpf_had_linker
~~~~~~~~~~~~~~

A systolic array of 24 PEs. The track stream enters PE 0 and moves one PE a
cycle. PE j loads hadronic cluster j from the read side when slot 0 of an event
reaches it, and compares every later track of that event with its cluster. The
running best (``dR2``, cluster slot) travels with the track, so the array
needs no search. The ``had_dr2_max`` of an event enters with slot 0 and travels
with the event, so two events in the array never share a limit.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``trk_slot_i``, ``trk_valid_i``, ``trk_i``, ``desc_i``
     -
     - Track stream, slot s in event cycle 66 + s
   * - ``had_i``, ``had_valid_i``
     - ``local_cluster_t [NumHad-1:0]``, ``[NumHad-1:0]``
     - Read side of the region store
   * - ``cfg_i``, ``commit_now_i``
     -
     - Shadow and immediate commit
   * - ``res_slot_o``, ``res_o``
     - ``slot_t``, ``had_link_t``
     - Link of track slot s in event cycle 94 + s, 32 slots, unlinked for an
       empty track slot

Each PE has three register stages (the track, its ``dR2``, the running best),
and the best follows its track by one cycle. The best starts at the event's
limit, so one strict compare covers the limit, the smallest distance and the
lower slot on ties, because clusters are visited in slot order. Only a
``dR2`` below 2^16 can meet a limit, so each difference is squared from 8 bits
and a larger difference marks the pair as too far. Pad registers after the
last PE make the latency exactly 28 cycles. An unlinked slot shows an all-zero
``had_link_t``.

gpf_em_linker and gpf_mu_linker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Object-centric arrays of 16 and 4 PEs. Each PE loads its object with slot 0
and keeps the best track over the stream. A pipelined compare network then
resolves tracks claimed twice. The EM linker also forms ``ele_ok`` (core,
quality and E/p). The muon veto of the electron tag is applied in the arbiter,
which sees both results.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``trk_slot_i``, ``trk_valid_i``, ``trk_i``, ``desc_i``
     -
     - Track stream
   * - ``em_i``, ``em_valid_i`` (``mu_i``, ``mu_valid_i``)
     -
     - Read side of the region store
   * - ``cfg_i``, ``commit_now_i``
     -
     - Shadow and immediate commit
   * - ``done_o``, ``link_o``
     - 1, ``em_link_t [NumEm-1:0]`` (``mu_link_t [NumMu-1:0]``)
     - ``done_o`` pulses in event cycle 126, when ``link_o`` shows the event's
       links, held until the next event's pulse

Both wrappers instantiate ``gpf_track_claim``. Every track is sent to all PEs
through one register stage, then passes a difference stage and a square and
sum stage before the best-track update. A later track replaces the best only
when strictly nearer, so ties go to the lower slot. The pairwise claim compares
are registered one cycle after the last update and the keep bits the cycle
after, and the result waits for the output register in event cycle 125. The EM
wrapper forms an E/p window ``pt_track`` plus or minus
``floor(pt_track * ele_ep_tolerance / 16)`` once per track, so each PE only
tests that its cluster pt lies inside it, which is the specification's test.
An unlinked object shows track 0.

gpf_puppi_vertex
~~~~~~~~~~~~~~~~

Inputs: the track stream and descriptor, ``vtx_z0_i``, ``vtx_valid_i``,
``cfg_i``, ``commit_now_i``. Output: ``pv_o``
(``[NumSets-1:0][NumTracks-1:0]``), the PV flag of every track slot of the last
three events by ``set``. Set k mod 3 is final by event cycle 100 and held until
event k+3 rewrites it.

gpf_puppi_cone
~~~~~~~~~~~~~~

Four instances of one module, each with the 8 lanes of track slots
``8 * slice_i`` to ``8 * slice_i + 7``. The slice number is a port that
``gpf_top`` ties off, so one layout serves all four. Each keeps three lane sets by event
number mod 3, written from the track stream, and compares every neutral of the
arbiter's lane 1 with its 8 lanes in one cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``slice_i``
     - ``[SliceW-1:0]``
     - Slice number, constant
   * - ``trk_slot_i``, ``trk_valid_i``, ``trk_i``, ``desc_i``
     -
     - Track stream (writes the lane set of ``desc_i.set``)
   * - ``pv_i``
     - ``[NumSets-1:0][NumTracks-1:0]``
     - PV flags from the vertex unit
   * - ``slot_i``, ``neutral_i``, ``neutral_desc_i``
     - ``slot_t``, ``lane_t``, ``evt_desc_t``
     - Arbiter lane 1, slot s in event cycle 144 + s
   * - ``cfg_i``, ``commit_now_i``
     -
     - ``rmin_sq`` and ``r0_sq``, switched with the token at the first neutral slot
   * - ``part_o``
     - ``[ConePartW-1:0]``
     - Partial sum of neutral slot s in event cycle 156 + s

Each track's pt squared is formed once, as the track is written into its lane
set, and kept as the 12-bit mantissa and exponent. The compare runs in 12
stages: differences, squares, the distance and the cone limits with the leading
one, the mantissa and term shift, the reciprocal lookup, the product, the term
and a three-level adder tree. Each 512-entry table is split into two banks of
256 entries, because the flow treats a larger constant array as a memory over
its size limit. The tables are generated into ``gpf_puppi_tables_pkg`` by
``rtl/gen_gpf_puppi_tables.py``.

gpf_puppi_weight
~~~~~~~~~~~~~~~~

Inputs: the arbiter's lanes, slot and descriptor, ``pv_i``, the four partial
sums ``part_i``, ``cfg_i``, ``commit_now_i``. Outputs the same stream 32 cycles
later (slot s in event cycle 176 + s). Charged candidates take ``pv`` from
``pv_i[desc.set][index]`` and weight 256 when from the PV, else 0. Neutral
candidates take the final sum, alpha, the band's median and reciprocal RMS,
the probability table and the weighted pt. ``center_eta`` and the band edges
switch as the token's first slot enters. The median and the reciprocal RMS are
held as a next copy and switch when that slot reaches the stage that uses them,
so the previous event finishes on the old values. ``gpf_puppi_recip`` forms
the four reciprocals by restoring division, one quotient bit a cycle for 17
cycles, starting when the unit takes a configuration (event cycle 144 or
``commit_now_i``). It finishes by event cycle 162, before the first use in
168. After reset the reciprocals hold the values of ``cfg_default()``.

gpf_packer
~~~~~~~~~~

The packer forms the word and the key of every candidate once, and both
survivor masks from them in the same stage. A slot leaves four cycles after it
enters.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``slot_i``, ``lane_i``, ``desc_i``
     -
     - Weight unit's stream, slot s in event cycle 176 + s
   * - ``cfg_i``, ``pup_cfg_i``, ``commit_now_i``
     - ``cfg_t``, ``pup_cfg_t``, 1
     - Shadows and immediate commit
   * - ``slot_o``, ``desc_o``
     - ``slot_t``, ``evt_desc_t``
     - Slot s in event cycle 180 + s, with the main stream's ``suppressed``
   * - ``item_o``
     - ``sort_item_t [NumLanes-1:0]``
     - Word and key of every candidate, ``valid`` for the main survivors only
   * - ``pup_valid_o``
     - ``[NumLanes-1:0]``
     - PUPPI survivors among the same items, aligned with ``item_o``
   * - ``pup_suppressed_o``
     - ``[CountW-1:0]``
     - Suppressed count of the PUPPI stream, final on the last slot and held
       until the next first slot
   * - ``hist_record_o``
     - ``hist_record_t``
     - The event's eight histogram values, ``valid`` in event cycle 220 only,
       zero in every other cycle

A word or key outside ``item_o[l].valid`` is still formed, so the PUPPI sorter
and store take them from ``item_o`` with ``pup_valid_o`` as the valid bit. The
PUPPI selection reads the 9-bit weight, before the type field limits it to
255, and it does not read ``chs_enable``. Its compares run beside those of
the main selection in the stage that forms the words, so the packer keeps its
four stages.

The packer gives one histogram record per event, whatever the framers later
decide. The select stage flags a lane 0 candidate that is charged
(``id >= PidHadronNeg``) and has ``pv`` set, and ``pv_count_q`` adds the flags
of an event's slots, restarting with its first slot. Only lane 0 is looked at,
because the arbiter puts every charged candidate there. In the cycle of the
last output slot the record is formed from ``desc_o``, ``pup_suppressed_o``
and the count, and one flop gives it on ``hist_record_o`` in the next cycle.

.. list-table::
   :header-rows: 1

   * - h
     - Value
   * - 0 to 3
     - ``desc_o.objects[h]``, the region store's class count of link h
   * - 4
     - ``desc_o.built``
   * - 5
     - ``desc_o.built - desc_o.suppressed``
   * - 6
     - ``desc_o.built - pup_suppressed_o``
   * - 7
     - ``pv_count_q``

No value can reach 255, so none is saturated here. Assertions check that a
record follows every last slot and comes at no other time
(``RecordAfterLastSlot``, ``OneRecordPerEvent``, ``RecordZeroWhenIdle``), and
that the candidate values stay within ``built`` and ``NumCand``.

gpf_sorter
~~~~~~~~~~

Parameters ``Slots`` (46), ``WindowCycles`` (40) and ``KeyW`` (24). The sorter
carries keys only. A key holds the input index of its candidate, so the
candidate word is found again from the key.

The sorter takes two keys a cycle during the window. The input stage orders the
pair, and the insertion bank places both in one cycle by comparing them with
every slot. A key that ranks below the last slot is dropped and counts as
truncated. The bank is final two cycles after ``in_last_i`` and is then copied
whole to a drain bank, which shifts one key a cycle to the output while the
next event fills the insertion bank. Only the insertion bank has comparators.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``in_first_i``, ``in_last_i``
     - 1, 1
     - First and last cycle of the window
   * - ``in_valid_i``, ``in_key_i``
     - ``[1:0]``, ``[1:0][KeyW-1:0]``
     - Two keys a cycle, distinct within an event
   * - ``out_first_o``, ``out_active_o``
     - 1, 1
     - Drain slot 0, and every one of the ``Slots`` drain slots
   * - ``out_valid_o``, ``out_key_o``
     - 1, ``[KeyW-1:0]``
     - Kept key, largest first, then idle slots with ``out_valid_o`` low
   * - ``out_kept_o``, ``out_truncated_o``
     - ``[CountW-1:0]`` each
     - Counts of the event, held through its drain

Drain slot 0 comes three cycles after ``in_last_i``. The copy must not come
before the previous drain has shown its last slot, so ``in_last_i`` of two
events must be at least ``Slots`` cycles apart (event cycle 222 + s in the
instance).

gpf_cand_store
~~~~~~~~~~~~~~

The word store keeps the packer's candidate words until the framer needs them.
It holds one ``gpf_ram_1r1w`` of 120 words per lane, three event copies of 40
window slots, selected by ``evt_desc_t.set``. Entry ``40 * set + slot`` of lane
0 holds index ``slot`` and the same entry of lane 1 holds index ``32 + slot``.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``write_slot_i``, ``write_valid_i``, ``write_word_i``, ``write_set_i``
     - ``[SlotW-1:0]``, ``[NumLanes-1:0]``, ``cand_word_t [NumLanes-1:0]``,
       ``[EventSetW-1:0]``
     - Survivors of the packer, slot s in event cycle 180 + s
   * - ``read_i``, ``read_index_i``, ``read_set_i``
     - 1, ``[IndexW-1:0]``, ``[EventSetW-1:0]``
     - Read of one candidate by input index
   * - ``word_o``
     - ``[WordW-1:0]``
     - The word two cycles after ``read_i``, or zero two cycles after a cycle
       without a read

gpf_framer
~~~~~~~~~~

Takes the sorter drain and the packer's descriptor, forms the header and the
trailer counts, and reads the slot words from the word store. The frame
sequence is left to ``gpf_frame_buffer``, which decides between writing and
dropping, computes the CRC 64 bits a cycle, writes the 96-word output buffer
and drives the output lane.

The frame cannot enter the output buffer before its decision in event cycle 251,
because until then the buffer may still hold unsent words of earlier frames.
The framer therefore keeps only the input index and event set of each drained
slot, in a 28-stage delay line from the drain (event cycle 222 + s). The line
reads the word store in event cycle 250 + s, so the word of slot s arrives in
cycle 252 + s, when it enters the CRC and the buffer. An idle slot sends no
read and takes the zero word. Every flop of the line is reset, the index and
set as well as the read bit, although the word store ignores the index
without a read.

``frame_done``, ``frame_commit`` and the per-event counter increments are
reported together in event cycle 252, one cycle after the decision, for a
written and a dropped frame alike.

The parameters ``HeaderTag`` and ``TrailerTag`` (``gpf_pkg::HeaderTag`` and
``gpf_pkg::TrailerTag`` by default) set the tags of the frame. The suppressed
count comes on ``suppressed_i`` and is sampled with the descriptor
(``desc_valid_i``), so each instance writes its own stream's count into its
trailer and its ``cnt_o``. The ``suppressed`` field of ``desc_i`` is not read.

PUPPI lane
~~~~~~~~~~

``gpf_top`` builds the PUPPI lane from second instances of the back-end
units: ``u_pup_sorter`` and ``u_pup_cand_store`` at their default parameters,
as the main ones, and ``u_pup_framer``. The sorter takes the packer's keys
with ``pup_valid_o``, the store takes the packer's words with the same mask,
and both are fed in the same window as the main ones. The framer is built with
``gpf_pkg::PupHeaderTag`` (0xC3) and ``gpf_pkg::PupTrailerTag`` (0x3C) and
takes ``pup_suppressed_o`` on ``suppressed_i``. Its decision and buffer are
its own, so backpressure on one lane cannot reach the other.

Only the main framer drives ``frame_done_i`` and ``frame_commit_i`` of the
register block, which count the events in flight and release the frozen
shadow. The PUPPI framer's ``cnt_o`` goes to ``pup_event_cnt_i``, and its
``frame_done_o`` and ``frame_commit_o`` are read only by the assertions
``FramesDoneTogether`` and ``FrameCommitsAgree`` in ``gpf_top``, which check
that both framers report each event in the same cycle with the same token.
The lane ports ``pup_tdata_o``, ``pup_tvalid_o``, ``pup_tready_i`` and
``pup_tlast_o`` carry the same checks as the main lane
(``PupOutputHeldUnderBackpressure``, ``PupOutputValidKnown``).

Halo exchange
~~~~~~~~~~~~~

The exchange adds one ``gpf_halo_rx`` per side (``u_halo_rx_minus`` and
``u_halo_rx_plus``), a send tap in the regionizer, two-ended stores in the
region store, a
flag queue in both framers and the ``HALO_`` registers. Every path from a port
to a store has the same latency. A link beat taken in port cycle ``t`` is
written to its store in cycle ``t + 5`` (stage A, stage B, the receiver's
object register, the two locate stages), and an exchange beat taken in port
cycle ``t`` is written in cycle ``t + 5`` as well (input register, window
stage, object register, the two locate stages). At the window stage the event
cycle of a beat equals its phase, and at the regionizer's locate input it is
the phase plus one.

.. code-block:: text

    links ----> link_rx x4 -> regionizer locate x4 --+--> two-ended stores
                                      |               |        ^
                                      +-> send tap ---|--> halo_o (sync reset)
    halo_minus_i -> halo_rx (window, locate x4) ------+--------+
    halo_plus_i --> halo_rx (window, locate x4) ---------------+
                          flags (event cycle 50) --> both framers (4-entry queue)

gpf_halo_rx
^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``halo_i``
     - ``halo_group_t``
     - The side's input group, straight from the ports
   * - ``evt_start_i``, ``evt_ctx_i``
     -
     - Cadence strobe and context (expected crossing number, parity, token)
   * - ``cfg_i``, ``rx_enable_i``, ``commit_now_i``
     - ``cfg_t``, 1, 1
     - Shadow geometry, the shadow enable of this side, immediate commit
   * - ``obj_o``
     - ``halo_obj_t [NumLinks-1:0]``
     - Objects to store, one per class, in cycle ``t + 5`` for a beat of port
       cycle ``t``. Only objects of an open event, inside the region and
       outside the core are valid
   * - ``flag_valid_o``, ``flag_o``
     - 1, 1
     - In event cycle 50 of every started event, the side's flag of that event
   * - ``cnt_o``
     - ``halo_rx_cnt_t``
     - ``flagged`` once per flagged event, ``discarded`` for beats outside an
       open cycle, outside the region or in the core

The input register takes the group every cycle. In the next cycle the beat is
at the window stage, where the event cycle equals its phase: the event opens on
a rise in event cycles 0 to 8 with ``evt_ctx.bx``, closes on a fall or at
event cycle 48, and only beats of open cycles go on. The enable and the
expected crossing number of the event are taken in event cycle 0 (with a
bypass, because the window stage already holds the beat of phase 0). The
object register feeds four ``gpf_regionizer_locate`` units, whose geometry
loads in event cycle 0 of the token's event, or on ``commit_now_i``, so a beat
of phase 0 is the first located with it. The locate units get the send enables
tied to 0, and their ``send_o`` is left open.

.. list-table:: Stages of a beat of port cycle ``t``
   :header-rows: 1

   * - Cycle
     - Stage
   * - ``t + 1``
     - Input register, active and valid bits reset
   * - ``t + 2``
     - Window stage, event cycle equal to the phase
   * - ``t + 3``
     - Object register at the locate inputs
   * - ``t + 5``
     - ``obj_o``, the locate output flops gated by ``inside_o && !core_o``
   * - ``t + 6``
     - ``cnt_o.discarded`` for every lane beat of port cycle ``t``

Beats refused at the window stage wait three cycles for the located beats of
the same port cycle before they are counted, so one cycle never counts more
than four beats.

An event cycle counter starts at ``evt_start_i`` and stops at 63. The side's
event closes at event cycle 48 in any case, on the next ``evt_start_i`` or on
the counter after a loss of lock. Its flag is final there and reaches
``flag_o`` two registers later, in event cycle 50, with the ``flagged``
pulse in the same cycle. After a loss of lock the enable of the latest event
stays in force until the next start, so beats of that time are counted as
discarded when it was set.

The held enable resets to 0, which keeps the side disabled after a reset until
a token event or ``commit_now_i`` loads the enable again. An event cut by a
reset of the unit is not reported.

gpf_regionizer_locate
^^^^^^^^^^^^^^^^^^^^^

The locate unit takes the geometry with ``load_i`` into the registers of its
first stage and copies the values of its second stage one cycle later, so an
object at the input in the cycle after ``load_i`` is the first one located
wholly with the new geometry, and the one before it wholly with the old. It
also takes ``halo_cfg_t`` with the geometry. Its second stage clears
``inside_o`` of an object in the phi halo of an enabled side (the link rule),
and its first stage drives ``send_o`` without a register: the object is
inside the region and in the send band of the phi core, and the link's
``send`` enable is set. The receive units tie the enables to 0.

The second-stage copies cost one flop per geometry bit, but they keep the link
path exactly as before. A link never presents an object in a load cycle. A
header accept takes the object slot of its own cycle. The load one cycle after
``settle`` (event cycle 13) meets no object either, because a link without a
header of the new event is closed for the previous one from phase 12 on. Also,
``commit_now_i`` comes only while no event is in flight.

``send_o`` is one subtraction with the wrap and a set of compares after the
receiver's object register, and the send tap registers it at once. The inner
edge of the send band (``core_phi_half - halo_phi``) is formed at the load.
It is negative when the band covers the whole core.

With ``SyncReset``, which the regionizer sets, the first-stage geometry is
cleared synchronously from a ``gpf_reset_sync`` of the unit, two or three
edges after ``rst_ni`` falls, because ``send_o`` feeds the exchange output
register. The second stage keeps the asynchronous reset, since only the region
test reads it. The receive units keep the asynchronous reset in both stages.

gpf_store_slots
^^^^^^^^^^^^^^^

One slot allocator per class store, parameter ``Capacity``, both banks. It
applies the slot rule of the interface specification to one link write and
two exchange writes a cycle, each with its own parity, and clears a bank on
``evt_start`` of its parity.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``clear_i``
     - ``[1:0]``
     - Clear the bank
   * - ``link_write_i``, ``link_parity_i``
     - 1, 1
     - A link object to store
   * - ``side_write_i``, ``side_parity_i``
     - ``[NumSides-1:0]`` each
     - Exchange objects to store, minus then plus
   * - ``link_slot_o``, ``side_slot_o``
     - slot, ``[NumSides-1:0]`` slots
     - The slot of each write, valid with its write
   * - ``side_store_o``, ``side_full_o``
     - ``[NumSides-1:0]`` each
     - The exchange object is stored, or discarded for lack of a slot
   * - ``lost_o``
     - ``[NumSides-1:0]``
     - An exchange object of that side lost its slot to the link write
   * - ``source_o``
     - ``[1:0][Capacity-1:0][1:0]``
     - Per bank and slot: empty, link, minus or plus
   * - ``side_count_o``
     - ``[1:0][NumSides-1:0]`` counts
     - Exchange objects of each side held in each bank

The outputs of the cycle are combinational, because the data arrays write in
the same cycle. ``source_o`` and ``side_count_o`` come from flops.

Each bank holds the link count ``L``, the lowest exchange slot ``C - X`` and
a count per side. Applying the link write first and then the two sides gives
a chain of small compares and 6-bit increments, and the slot of each write
comes straight from it. The side lost to a link write is read from the source
of slot ``L``. The source codes are:

.. list-table::
   :header-rows: 1

   * - Code
     - Slot
   * - 0
     - Empty
   * - 1
     - Link object
   * - 2
     - Minus object
   * - 3
     - Plus object

Bit 1 marks an exchange object, and bit 0 then gives its side. A write in the
cycle that clears its bank is not allowed (``NoWriteAtClear``), and the
region store never produces one. The unit checks its own layout with
assertions: link slots below ``L``, exchange slots from ``C - X`` up, empty
slots between them, and counts that match the sources.

gpf_regionizer and gpf_region_store
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The exchange ports are split between the two units. ``gpf_regionizer`` takes
``halo_cfg_i`` (``halo_cfg_t``) and drives ``halo_o`` (``halo_group_t``, the
output group) and the send counts. ``gpf_region_store`` takes ``xobj_i``
(``halo_obj_t [NumSides-1:0][NumLinks-1:0]``, the receive units' objects) and
drives the store counts. ``gpf_top`` merges the two count structs into the
``halo_cnt_t`` of ``gpf_regs``.

The stores take their slots from four ``gpf_store_slots`` (capacities 32, 24,
16 and 4). The cluster and muon arrays take three writes a cycle: the link
object and one object of each side. An exchange entry has ``core`` at 0, the
local eta and phi of the receiver, and its other fields from the word in the
link format of its class. The link tracks stay in their ``gpf_ram_1r1w`` of 64
words, and the exchange tracks of each side have one of their own, addressed
``{parity, slot}`` like it, because a register-file macro takes one write a
cycle. All three gate address and data to zero between writes. The stream
reads all three at the slot's address. The track sources of the bank are
copied into a shift register at the swap, and the head picks the word in the
output stage, so an empty slot streams with ``trk_valid_o`` low. The read side
of the clusters and muons takes its select bits from the sources, with the
same timing as before.

The send tap sits in ``gpf_regionizer_send`` and works on the locate inputs,
where a link object of phase ``d`` is in event cycle ``d + 1``. An event cycle
counter starts with ``evt_start``, and the event's ``send`` enable is taken
with the token at ``evt_start`` (or by ``commit_now_i``). In event cycles 1 to
40 the active bit is set with the latest event's ``bx``, and an object (not
the vertex) of the latest event's parity with ``send_o`` is sent on the lane
of its class with its link word. The output register shows it four cycles
after its port beat, and the active bit in port cycles ``P + 4`` to
``P + 43``. The same object outside those cycles, or of an older event,
counts as late.

The output register is a cell that must not see ``rst_ni`` change between
clock edges, so no flop of the two stages in front of it is cleared by
``rst_ni`` at once (Reset crossings). The event state of the send tap
(window, cycle count, parity, crossing number and ``send`` enable) is reset
through ``gpf_reset_sync``, and the first-stage geometry of the four locate
units through synchronizers of their own (``SyncReset``). The receivers'
object register has no reset, and the receiver, cadence, regionizer and
register flops behind it and behind the geometry take a synchronous clear.
The output register itself has no reset. A flop that takes ``rst_ni`` at
every edge (``live_q``) gates the active bit, and through it the crossing
number and every lane.

.. list-table:: Send tap after ``rst_ni`` falls before edge E1
   :header-rows: 1

   * - Edge
     - Flops in front of the output register
     - Output group after the edge
   * - E1
     - ``live_q`` takes the old or the new level of ``rst_ni``. Every other
       first-stage flop takes what it would take without the reset, from
       second-stage flops that have held since E0. Each second-stage flop
       with a synchronous clear takes its old or its cleared value.
     - What would have been sent without the reset
   * - E2
     - ``live_q`` is low. The other first-stage flops can take a mix of old
       and cleared values
     - Low, or what would have been sent without the reset
   * - E3
     - As at E2
     - Low
   * - E3 or E4
     - The synchronizers clear the event state and the geometry
     - Low

The crossing number follows ``evt_ctx_i.bx`` while the window is closed
instead of loading at ``evt_start_i``.

The counts come from flops, ``sent`` and ``late`` in ``gpf_regionizer_send``
and ``lost`` and ``stored`` in ``gpf_region_store``:

.. list-table::
   :header-rows: 1

   * - Field
     - Cycle
     - Content
   * - ``sent``, ``late``
     - One cycle after the locate input, with the group
     - Objects sent and late beats of that cycle (0 to 4)
   * - ``lost``
     - One cycle after the store write
     - ``side_full_o`` and ``lost_o`` of the four stores, per side (0 to 8)
   * - ``stored``
     - Event cycle 64, zero otherwise
     - Exchange objects per side in the four stores of the bank selected in
       event cycle 63

gpf_framer
^^^^^^^^^^

New ports ``halo_flags_i`` (``[NumSides-1:0]``) and ``halo_flags_valid_i``.
Every started event reports its flags in event cycle 50, in event order, long
before its frame is formed in event cycle 219. The framer keeps them in a
queue of four entries and writes the oldest into bits 54 and 55 of the header
of the next frame, written or dropped. Four entries cover the events from the
report of event k to its frame (k to k + 3).

The queue is pushed on ``halo_flags_valid_i`` and popped on ``desc_valid_i``.
The popped entry is registered with the descriptor, and it is read at the
decision, so the flags leave with the frame whether it is written or dropped.
Assertions check that no report arrives while four wait (unless the same cycle
pops) and that no descriptor comes with the queue empty.

Both framers take both flags with the minus receiver's ``flag_valid_o`` as
the push. The receivers report every event in the same cycle, which
``HaloFlagsTogether`` in ``gpf_top`` checks.

gpf_regs
^^^^^^^^

New ports ``halo_cfg_o`` (``halo_cfg_t``, shadow of ``HALO_CTRL``),
``halo_rx_cnt_i`` (``halo_rx_cnt_t [NumSides-1:0]``) and ``halo_cnt_i``
(``halo_cnt_t``). ``HALO_*_DISCARDED`` adds the receive unit's ``discarded``
and the region store's ``lost`` of its side.

``HALO_CTRL`` is a third shadow with the write, refusal and freeze rules of
the other two, and the commit proof covers it with them. The eight counters
sit at event page words 16 to 23 in the order of the register map. They take
increments of ``HaloStoredW`` bits, enough for 76 stored objects and for the
sum of ``discarded`` and ``lost`` at their full port widths.

gpf_reset_sync
^^^^^^^^^^^^^^

A reset synchronizer wrapper with parameter ``Stages`` (2). ``rst_no`` follows
``rst_ni`` through ``Stages`` flops clocked by ``clk_i``, so both its edges
fall on clock edges. The flops have no reset of their own, because an
asynchronous one would pass the assertion straight through.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``clk_i``
     - 1
     - Clock of the synchronized domain
   * - ``rst_ni``
     - 1
     - Reset to synchronize, active low, asserted at any time
   * - ``rst_no``
     - 1
     - ``rst_ni`` delayed by ``Stages`` clock edges

An assertion checks that ``rst_no`` only ever changes to the value that
``rst_ni`` had ``Stages`` edges earlier. It waits until ``rst_ni`` has passed
the whole chain, because the flops start with random values.

Jet lane
~~~~~~~~

The jet lane hangs off the PUPPI framer and runs on its own fixed schedule.
Cycles below are event cycles. The header leaves the lane at event cycle 362,
which is port cycle ``P + 364``.

.. code-block:: text

    pup_cand_store -> pup_framer --> PUPPI lane
                        | tap (slot s in 253 + s)
                        v
                   jet_chain (16 x jet_pe) --closes--> jet_sums ---words---> jet_framer --> jet lane
                   settings copy at slot 0            jet store (2 banks)   decision in 359
                                                      HT, MHT x/y, CORDIC   header on the lane in 362

.. list-table:: Jet schedule
   :header-rows: 1

   * - Event cycle
     - Step
   * - 251
     - PUPPI framer decision
   * - 253 + s
     - Slot s on the PUPPI framer's tap, slot 0 with the event record. The
       chain copies the settings in 253 when the record carries the token
   * - 254 + s + 3j
     - Slot s in the first stage of PE j
   * - 302 + 3j
     - PE j closes its jet on ``jet_o``
   * - 348
     - Event record out of the chain, with the jet, unclustered and
       lost-seed counts
   * - 359
     - Jet framer decision, header into the buffer
   * - 360 to 377
     - Words 1 to 18 from the sums unit
   * - 362
     - Header on the jet lane
   * - 378
     - Trailer

gpf_framer tap
^^^^^^^^^^^^^^

With ``TapEnable`` set, the framer registers every slot word it reads for
its frame, with its markers, on ``tap_o`` (``frame_tap_t``) one cycle after
it takes the word, so slot s is on the tap in event cycle 253 + s for a
written and a dropped frame alike. ``tap_evt_o`` (``tap_evt_t``) holds the
event's crossing number, link flags, vertex-missing and exchange flags,
commit token, written bit and emitted count, and is valid with
``tap_o.first``. The emitted count and the event fields are taken at the
decision, because the next drain and descriptor overwrite them before slot 45
passes. With ``TapEnable`` clear both outputs are zero.

gpf_jet_chain and gpf_jet_pe
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Contract
   * - ``tap_i``, ``tap_evt_i``
     - ``frame_tap_t``, ``tap_evt_t``
     - The PUPPI framer's tap, slot s in 253 + s
   * - ``jet_cfg_i``, ``commit_now_i``
     - ``jet_cfg_t``, 1
     - Shadow settings. Copied to the active settings in the cycle of
       ``tap_i.first`` when ``tap_evt_i.commit`` is set, and on
       ``commit_now_i``. An event whose first slot meets ``commit_now_i``
       keeps the active settings from before it
   * - ``jet_o``, ``jet_index_o``, ``jet_close_o``
     - ``jet_t``, ``[JetIndexW-1:0]``, 1
     - PE j's jet in 302 + 3j, every PE every event, ``valid`` clear when
       the PE made no seed
   * - ``jet_cfg_o``
     - ``jet_cfg_t``
     - Settings of the event whose jets close, from PE 0's close to PE 15's
   * - ``evt_o``, ``evt_valid_o``
     - ``jet_evt_t``, 1
     - The event record in 348

The event's settings travel down the chain with its first marker, so every
PE uses them for the whole event even when a commit applies at once while
the event is in the chain.

gpf_jet_sums
^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Contract
   * - ``jet_i``, ``jet_index_i``, ``jet_close_i``, ``jet_cfg_i``
     - as the chain's
     - Closed jets, written into the bank of the event's parity in the jet
       store (32 words on a ``gpf_ram_1r1w``) with their HT bit
   * - ``evt_i``, ``evt_valid_i``
     - ``jet_evt_t``, 1
     - The chain's event record
   * - ``frame_start_o``, ``frame_evt_o``
     - 1, ``jet_evt_t``
     - Decision strobe in 359, record held until the next strobe
   * - ``word_o``, ``word_valid_o``
     - ``[WordW-1:0]``, 1
     - Frame words 1 to 18 in 360 to 377: the jet words in seed order with
       zero after the last jet, then the two sums words

The jet store has two banks because the next event's PE 0 closes in
350, before the framer reads jet 0 of this event. With ``c = 302 + 3j`` the
close of PE j, the unit runs this schedule:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - c
     - HT test of the jet with the event's ``ht_threshold`` and ``ht_eta``,
       the only use of the settings here, and the jet word with its HT bit
       into the store at {parity, j}, an idle word for an empty PE
   * - c + 2
     - HT and the HT jet count summed, table indexes formed
   * - c + 3, c + 4
     - Q for the cosine, then for the sine, from one table
   * - c + 4, c + 5
     - ``pt * Q`` on one 16x16 multiplier
   * - c + 5, c + 6
     - ``-SX``, then ``-SY``, on one 35-bit adder. MHX and MHY are final in
       352 and 353
   * - 354
     - The CORDIC loads the vector and folds its quadrant
   * - 355 to 366
     - 12 iterations in one stage, one per cycle
   * - 367 to 374
     - Gain: the two halves of x times 39797 on the table multiplier, in
       cycles that no jet uses, summed on the accumulator adder
   * - 358 to 373
     - Store reads of jets 0 to 15 from the bank of the event record
   * - 359
     - ``frame_start_o`` and ``frame_evt_o``
   * - 360 to 377
     - Words 1 to 18

The CORDIC iterates in one stage, because a vector comes at most once every
48 cycles. Twelve pipelined stages synthesized to more than twice the cells
of the unit. The unit needs closes at least 3 cycles apart, PE 0 to 15 in
order, and the event record after PE 15's close, and its assertions check
all three.

gpf_jet_framer
^^^^^^^^^^^^^^

The framer forms the header and the trailer counts from the record and
passes them with the strobe and the words to ``gpf_frame_buffer``. In the
strobe cycle (359) the 40-word buffer is written with the header or the frame
is dropped. Words 1 to 18 come in 360 to 377 and go into the CRC and, for a
written frame, into the buffer. The trailer is formed in 378 from the
unclustered and lost-seed counts of the record, which the sums unit holds
until its next strobe. With the lane ready the header is on
``jet_tdata_o`` in 362. The first frame written after a drop carries the
dropped flag. ``cnt_o`` carries the decision in 360 for a written and a
dropped frame alike and is zero in other cycles. Assertions check that
``word_valid_i`` is high exactly in 360 to 377 (``WordsOnSchedule``) and that
the record does not change while a frame is formed (``RecordHeld``).

gpf_frame_buffer
^^^^^^^^^^^^^^^^

Every framer (``gpf_framer``, ``gpf_jet_framer`` and ``gpf_tau_framer``)
builds its frame through ``gpf_frame_buffer``. A framer only forms its
header, its body words and the low half of its trailer. The unit holds the
rest of the frame sequence:

- the backlog of written words not yet on the lane, and the write-or-drop
  decision against it,
- the dropped flag for the next header,
- the word counter, and the CRC over the header and the body, 64 bits a
  cycle, closed with the low half of the trailer (``gpf_crc_pkg``),
- the buffer of 2 x ``FrameWords`` words (a ``gpf_ram_1r1w``), its read
  side, the output register and the two skid entries.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``start_i``, ``header_i``
     - 1, ``WordW``
     - Decision in cycle d. The header is written when at most
       ``FrameWords`` words wait, otherwise the whole frame is dropped
   * - ``write_ok_o``
     - 1
     - The outcome of a decision in its own cycle, for the framer's counters
   * - ``dropped_o``
     - 1
     - The last decision dropped its frame, for the dropped bit of the next
       header
   * - ``word_o``, ``body_o``
     - ``WordIndexW``, 1
     - Frame word k in cycle d + k. ``body_o`` is high for the body words,
       1 to ``FrameWords`` - 2
   * - ``word_i``
     - ``WordW``
     - Body word, taken into the CRC and, for a written frame, into the
       buffer while ``body_o`` is high
   * - ``trailer_low_i``
     - 32
     - Low half of the trailer in cycle d + ``FrameWords`` - 1. The unit adds
       the CRC in the high half
   * - ``tdata_o``, ``tvalid_o``, ``tready_i``, ``tlast_o``
     -
     - The lane. With the lane ready the header is on it in d + 3

A decision must not come while a frame is still being formed
(``OneFrameAtATime``). The unit's assertions also check that a frame is
written whole (``WriteWhole``) and that the backlog, the words in the
buffer, the read side and the lane position agree with each other.

Tau lane
~~~~~~~~

The tau lane reads the same tap as the jet lane and makes two passes over
every event. In pass 1 a chain of eight seed PEs decides the seeds while every
tap slot is written into a replay store. Pass 2 reads the slots back ``R`` =
49 cycles later (``TauReplayDelay``) and sends them through the tau chain,
whose PEs have taken their seeds from pass 1 by then. Below, ``t`` counts
cycles from the tap's slot 0, which is event cycle 253.

.. code-block:: text

    pup_framer tap (slot s in 253 + s)
        |
        v
    tau_seeds: 8 x tau_seed_pe ---seed_write_o, seed_o (302 + 3j)---> tau_chain holding registers
        |
        +-- replay store (128x64, bank = event parity) ---slot_o (302 + s), cfg_o, evt_o---> tau_chain

.. list-table:: Pass 1 and the replay
   :header-rows: 1

   * - Event cycle
     - ``t``
     - Step
   * - 253 + s
     - s
     - Slot s on the tap, written into the replay store. The settings are
       copied in 253 and the seed candidate bit is formed
   * - 254 + s + 3j
     - s + 1 + 3j
     - Slot s in the first stage of seed PE j
   * - 301 + 3j
     - 48 + 3j
     - Seed PE j closes, with slot 45 in its third stage
   * - 302 + 3j
     - 49 + 3j
     - ``seed_write_o[j]`` and ``seed_o[j]``
   * - 300 + s
     - 47 + s
     - Replay read of slot s
   * - 302 + s
     - 49 + s
     - Slot s on ``slot_o``, ``cfg_o`` from 302
   * - 323
     - 70
     - Slot 45 leaves seed PE 7. The seed and lost-seed counts are final
       and go into the event's record bank
   * - 347
     - 94
     - ``slot_o.last`` and ``evt_o``

gpf_cone_test
^^^^^^^^^^^^^

The cone geometry of a seed PE lives in its own module, which
``gpf_jet_pe``, ``gpf_tau_seed_pe`` and ``gpf_tau_pe`` instantiate. It holds
payload only, with no reset and no markers, so the caller keeps the slot's
markers in step with it.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Contract
   * - ``eta_i``, ``phi_i``
     - signed ``EtaW``, ``PhiW``
     - Slot position, in the caller's first stage (cycle c)
   * - ``seed_eta_i``, ``seed_phi_i``
     - signed ``EtaW``, ``PhiW``
     - Seed position, in cycle c
   * - ``far_o``
     - 1
     - In c + 2. A difference reached the clamp, so dR2 is above every limit
   * - ``dr2_o``
     - ``[ConeDr2W-1:0]``
     - In c + 2. dR2 of the unclamped differences, meaningful when
       ``far_o`` is clear

The stages are:

- c: the differences, ``dphi`` wrapped into [-720, 720), the two
  magnitudes and the far flag (a magnitude of 256 or more), registered,
- c + 1: the squares of the two 8-bit magnitudes, each from half the
  partial products of a multiplier, registered,
- c + 2: ``dr2_o`` as the sum of the two squares.

A slot is in a cone with limit ``L`` when ``!far_o && dr2_o <= L``. A
clamped difference squares to 65536, above every 16-bit limit, so this is
the decision of the clamped dR2 of the spec. ``dr2_o`` is the one output
not taken from a flop, because the caller compares it in the same stage, as
the jet PE did before the module was split out. The jet PE is unchanged bit
for bit.

gpf_tau_seeds
^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Contract
   * - ``tap_i``, ``tap_evt_i``
     - ``frame_tap_t``, ``tap_evt_t``
     - The PUPPI framer's tap, as for ``gpf_jet_chain``
   * - ``tau_cfg_i``, ``commit_now_i``
     - ``tau_cfg_t``, 1
     - Shadow settings, taken as in ``gpf_jet_chain``
   * - ``seed_write_o``, ``seed_o``
     - ``[NumPes-1:0]``, ``tau_seed_t [NumPes-1:0]``
     - Seed PE j hands over its seed in 302 + 3j, every PE every event,
       ``valid`` clear when the PE made no seed. ``seed_o[j]`` holds until
       the next write
   * - ``slot_o``
     - ``tau_slot_t``
     - Pass 2, slot s in 302 + s with the markers of the tap, zero in
       other cycles
   * - ``cfg_o``
     - ``tau_cfg_t``
     - The event's settings, from ``slot_o.first`` until the next one
   * - ``evt_o``
     - ``tau_evt_t``
     - The event's tap record, seed count and lost-seed count, from
       ``slot_o.last`` until the next one

``evt_o`` is valid with ``slot_o.last`` and not with ``slot_o.first``,
because the lost-seed count of an event is final only at ``t`` = 70, when
its slot 45 leaves the last seed PE.

The parameters are ``NumPes`` (8), ``Slots`` (46) and ``ReplayDelay``
(``R``, 49). With ``MinPeriod`` = max(``Slots`` + 2, 3 ``NumPes``), the
shortest spacing of two first slots on the tap, the unit checks at
elaboration that:

- ``R >= Slots + 3``, so that tau PE j holds its seed, written in
  ``t = Slots + 3 + 3j``, before pass 2's slot 0 reaches it in
  ``t = R + 1 + 3j``,
- ``R >= 3 NumPes + 3``, so that the counts are in their bank before
  ``evt_o`` takes them in ``t = R + Slots - 2``,
- ``R + Slots <= 2 MinPeriod + 2``, the bank rule below.

At the default sizes these read 49 >= 49, 49 >= 27 and 95 <= 98. With
``NumPes`` = 3 and ``Slots`` = 6 they allow ``R`` from 12 to 14.

The seed test happens once, in the input stage. A slot is a seed candidate
when it is valid, its id is h- or h+ and its ``pt`` is at or above the
event's ``seed_threshold``. The PEs then carry one candidate bit with the
slot's position and markers, and no ``pt`` or id. The event's
``signal_dr2`` travels down the chain with the first marker.

Seed PE j (``gpf_tau_seed_pe``) sees slot s in its first stage in
``t = s + 1 + 3j``. An empty PE takes the first candidate that reaches it as
its seed, in that cycle, and that slot leaves as a non-candidate. A
candidate that reaches a PE holding a seed is compared with it through
``gpf_cone_test``. In the third stage the candidate bit is cleared when the
slot lies in the seed's signal cone, which is the blocked state of the spec,
so a blocked slot never seeds further down. A candidate bit still set as the
slot leaves PE ``NumPes - 1`` is a lost seed. The PE closes when the last
marker is in its third stage (``t = Slots + 2 + 3j``) and is empty for the
next event's slot 0. The unit counts the seeds as the PEs close and the lost
seeds as the slots leave, as ``gpf_jet_chain`` does for its jets.

The replay store is a ``gpf_ram_1r1w`` of 128 words of 64 bits, which maps
onto the 128x64 macro. Slot s of an event is written straight from the tap
at address ``bank * 64 + s`` with ``{valid, id, phi, eta, pt}`` in the low
41 bits (``TauReplayW``) and zero above. It is written from the tap and not
from the input stage, because a flop that drives nothing but a macro pin
misses the macro's hold time of 50 ps at BC. The bank is the event's parity. It
starts at 0 after reset and toggles at every first slot, so the first event
after a reset or a relock replays like any other. A timer per bank starts at
the first slot and starts the read of slot 0 ``R - 2`` cycles later. The read
data are registered once more on ``slot_o``, and the payload is cleared
between events, because the macro's read data are undefined after a cycle
without a read. Two timers are needed because ``R - 2`` may be longer than
the spacing of two events.

Two small register banks, by the same parity, hold every event's settings
and tap record (written at its first slot) and its two counts (written in
``t = Slots + 3 NumPes``). ``cfg_o`` loads from the bank of the event being
replayed for ``slot_o.first`` and ``evt_o`` for ``slot_o.last``.

The bank rule in numbers, at the default sizes and an event every 48 cycles:
event k writes its bank of the store in ``t`` = 0 to 45 and reads it in 47
to 92, and ``evt_o`` takes its record in 93. Event k + 1 writes the other
bank in 48 to 93. Event k + 2 takes the first bank again from 96. A read and
a write of one address therefore never meet.

The assertions of the unit check the tap (whole events of ``Slots`` slots,
first slots at least ``MinPeriod`` apart), the bank rule at every first slot
(``BankFree``), one replay at a time, one close at a time, the counts, and
that ``slot_o`` equals the tap of ``R`` cycles before (``ReplayIsTap``,
against a delay line kept in simulation). In simulation they also check
with the spec's dR2 that every seed lies outside the signal cone of each
earlier seed of its event and that the PEs fill in order
(``SeedOutsideEarlierCones``, ``SeedsFillInOrder``). Each seed PE checks
its block against the spec's dR2 (``BlockInSignalCone``).

gpf_tau_chain and gpf_tau_pe
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The tau chain builds the taus in pass 2. It has the input register and the
systolic form of the jet chain, with one tau PE per seed PE, three cycles
apart. A tau PE makes no seed. It gets its seed from the seed PE of the same
number through a holding register, so it knows the seed before the event's
first slot arrives and compares every slot of the event with it.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Contract
   * - ``seed_write_i``, ``seed_i``
     - ``[NumPes-1:0]``, ``tau_seed_t [NumPes-1:0]``
     - Seed of PE j into its holding register in 302 + 3j
   * - ``slot_i``
     - ``tau_slot_t``
     - Pass 2, slot s in 302 + s
   * - ``cfg_i``
     - ``tau_cfg_t``
     - Settings of the event, taken with ``slot_i.first``
   * - ``evt_i``
     - ``tau_evt_t``
     - Record of the event, taken with ``slot_i.last``
   * - ``tau_o``, ``tau_index_o``, ``tau_close_o``
     - ``tau_t``, ``[TauIndexW-1:0]``, 1
     - PE j's tau in 351 + 3j, every PE every event. ``tau_o`` is zero for a
       PE without a seed and in every cycle without a close
   * - ``cfg_o``
     - ``tau_cfg_t``
     - Settings of the event whose taus close, from 351 until the next
       event's 351
   * - ``evt_o``, ``evt_valid_o``
     - ``tau_evt_t``, 1
     - The event record in 373

.. list-table:: Pass 2
   :header-rows: 1

   * - Event cycle
     - ``t``
     - Step
   * - 302 + s
     - 49 + s
     - Slot s on ``slot_i``. The chain copies the settings with slot 0 and
       the record with slot 45 (347)
   * - 302 + 3j
     - 49 + 3j
     - ``seed_write_i[j]``, the seed of PE j into its holding register
   * - 303 + s + 3j
     - 50 + s + 3j
     - Slot s in the difference stage of PE j
   * - 305 + s + 3j
     - 52 + s + 3j
     - Slot s in the cone stage of PE j, take or isolation
   * - 350 + 3j
     - 97 + 3j
     - PE j closes with the take of slot 45
   * - 351 + 3j
     - 98 + 3j
     - Tau of PE j on ``tau_o``, ``cfg_o`` loaded in 351
   * - 373
     - 120
     - Event record on ``evt_o``

Counted from slot 0 on ``slot_i``, the tau of PE j is on ``tau_close_o``
``Slots + 3 + 3j`` cycles later (49 + 3j) and the record on ``evt_valid_o``
``Slots + 3 * NumPes + 1`` cycles later (71).

The holding register of PE j holds its seed from 303 + 3j, the cycle in
which slot 0 is in the PE's difference stage. That stage compares with
``first ? holding : working`` and loads the working seed from the holding
register, so slot 0 already meets the new seed and the first event after a
reset gets its taus. The holding register is written for the next event in
350 + 3j, while the working seed still serves the closing tau.

In the cone stage a PE with a seed decides every valid slot:

- A slot with a signal id (h-, h+, photon, e-, e+), the taken bit clear and
  ``!far && dr2 <= signal_dr2`` is taken. The PE sets its taken bit on the way
  out, adds its ``pt`` (saturating at 65535) and counts a prong for h- and h+
  (with charge -1 or +1) or a strip for the others, all three counts exact.
- Any other slot with ``!far && dr2 <= iso_dr2`` adds its ``pt`` to the
  isolation sum (saturating at 8191). That includes slots taken by an
  earlier PE, while a slot taken by this PE never counts in its own
  isolation.

A PE without a seed takes nothing and sums nothing. The seed slot is taken
by its own PE at ``dR2`` = 0, because a seed is never in the signal cone of
an earlier seed. Both saturating sums are formed for every slot and selected
by the two decisions, so the adders run beside the ``dR2`` compare and the
cone stage is no deeper than the jet PE's. ``signal_dr2`` and ``iso_dr2``
travel down the chain with the first marker, as the jet settings do, and
``rel_iso`` reaches the framer on ``cfg_o``.

The settings and the record move to their output registers when PE 0
closes. The record needs a second register for this, because events can
follow each other by ``3 * NumPes`` cycles, fewer than the
``3 * NumPes + 1`` from the last slot to ``evt_o``. With it the chain works
with events ``MinPeriod`` cycles apart (9 cycles at ``NumPes`` = 3 and
``Slots`` = 6).

The assertions of the chain and its PEs check:

- one close at a time (``OneClose``) and ``tau_o`` zero without a close
  (``TauOnlyOnClose``),
- that the slots leaving the last PE with the taken bit set are as many as
  the prongs and strips of the event's taus (``TakenOnce``),
- takes and isolation only with a seed (``TakeNeedsSeed``,
  ``IsolateNeedsSeed``),
- members within ``Slots``, charge within the prongs and of their parity
  (``MembersFitSlots``, ``ChargeWithinProngs``, ``ChargeParity``), and a PE
  without a seed holding nothing (``EmptyHoldsNothing``),
- the input timing, which is no seed write in the cycle slot 0 reaches the
  PE (``HoldingNotOnFirst``), each close before the next first slot
  (``CloseBeforeNextEvent``), the record held until ``evt_o``
  (``RecordHeld``) and whole events at the input and output of the chain.

gpf_tau_framer
^^^^^^^^^^^^^^

The framer turns every closing tau into its frame word, keeps the words of an
event in a tau store and builds the 10-word frame through
``gpf_frame_buffer``, whose 20-word buffer maps onto the 64x64 macro.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Contract
   * - ``tau_i``, ``tau_index_i``, ``tau_close_i``
     - ``tau_t``, ``[TauIndexW-1:0]``, 1
     - The chain's registered closes, PE 0 to ``NumPes`` - 1 in order, at
       most one a cycle
   * - ``cfg_i``
     - ``tau_cfg_t``
     - The closing event's settings. Only ``rel_iso`` is read, on each close
   * - ``evt_i``, ``evt_valid_i``
     - ``tau_evt_t``, 1
     - The event record, after the last close of the event
   * - ``tau_tdata_o``, ``tau_tvalid_o``, ``tau_tready_i``, ``tau_tlast_o``
     - ``[WordW-1:0]``, 1, 1, 1
     - The tau lane
   * - ``cnt_o``
     - ``tau_cnt_t``
     - The decision's counter increments, one cycle after it, zero in
       other cycles

With ``c`` = 351 + 3j the registered close of tau PE j, the framer runs this
schedule:

.. list-table::
   :header-rows: 1

   * - Event cycle
     - Step
   * - c
     - Clamps of ``prongs``, ``strips`` and ``charge``, the decay mode from
       the exact counts, and ``pt * rel_iso`` on the one 16x8 multiplier
   * - c + 1
     - Isolation test, then the word with its isolated bit into the tau
       store at {bank, j}, and the bank's isolated count
   * - 373
     - ``evt_valid_i``. The record and the bank of its taus are registered
   * - 376
     - Decision (``TauDecisionCycle``), header into the buffer, tau 0 read
       from the store
   * - 377
     - ``cnt_o``
   * - 377 to 384
     - Frame words 1 to 8, each read from the store one cycle before it
       enters the CRC
   * - 379
     - Header on ``tau_tdata_o`` with the lane ready, port cycle ``P + 381``
   * - 385
     - Trailer, with the lost-seed count of the record

A PE without a seed gives an idle word of zero, whatever seed position the
chain still shows for it, and its isolated bit is clear. The multiplier takes
``rel_iso`` on the close, because ``cfg_i`` moves to the next event's
settings at its PE 0 close.

The tau store holds two banks of ``NumPes`` words in flops (1,024 bits). The
bank toggles at every close of PE 0, so the taus of an event go to the bank
of its parity, and the record takes the bank number with it. The isolated
count of the header is summed per bank as the words are written.

The decision is ``evt_valid_i`` delayed by the parameter ``DecisionDelay``
(3, ``TauDecisionCycle - TauEventCycle``). At this delay a single bank would
do, because the next event's PE 0 closes in 399, after the last read in 383.
The second bank lets the decision move later without a new conflict. The
delay must stay at most 39, so that the last tau word is read before the next
record arrives (``EventWhileIdle``).

Assertions check that the closes come in PE order (``ClosesInOrder``), that a
seeded tau has a prong (``SeededTauHasProng``), and that the record comes
after the last close (``EventAfterCloses``) and while no frame is being read
(``EventWhileIdle``). A bank is read only when every PE has written it
(``ReadBankWhole``) and is not written while its frame is pending
(``ReadBankHeld``). At the decision the seeded PEs come first
(``TausInSeedOrder``) and their number equals the record's seed count
(``TauCountAgrees``).

gpf_ram_1r1w
~~~~~~~~~~~~

Parameters ``Depth`` and ``Width``. One write port (``we_i``, ``waddr_i``,
``wdata_i``) and one read port (``re_i``, ``raddr_i``, ``rdata_o``, data in the
cycle after ``re_i``). With ``GPF_MACRO_RAM`` defined it instantiates the ASAP7
register-file macro (128x64 or 64x64). Otherwise it is a behavioural array.

gpf_spy and gpf_spy_link
~~~~~~~~~~~~~~~~~~~~~~~~

Capture and playback are split into one ``gpf_spy_link`` per link and one
``gpf_spy``. Each link unit holds its link buffer, a 128x64 RAM behind
``gpf_ram_1r1w`` with two banks of 48 words (bank b, word p at 64b + p), and
96 x 3 flag flops (``taken``, ``user``, ``last``) beside it. The link unit also
holds the source mux in front of its receiver. ``gpf_spy`` holds the two frame
buffers (128x64 each), the capture and playback control and the access port.
It steers every link unit through ``spy_link_ctrl_t``. Buffer contents and
flags are payload and have no reset. Every control flop is reset, most of
them by a synchronous clear (Reset crossings), except those of the access
write path (see Access port).

Port cycles count from phase 0 ``P`` of the event (or ``Q`` of the played
cadence). The receivers hold the port beat of cycle ``T`` in stage A in
``T + 1`` and in stage B in ``T + 2``, and ``evt_start`` is in ``P + 2``.

Parameters
^^^^^^^^^^

The defaults are the package values. The formal harness runs two links, a
6-cycle cadence and 8-word frames with smaller counts.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Unit
     - Default
     - Meaning
   * - ``Links``
     - spy
     - ``NumLinks``
     - link units steered
   * - ``Cadence``
     - both
     - 48
     - words per bank, cycles per cadence
   * - ``Depth``, ``BankStride``
     - both
     - 128, 64
     - buffer words, bank distance (a power of two, ``Depth = 2 * BankStride``)
   * - ``FrameSecond``
     - spy
     - 64
     - first word of the jet and tau frames
   * - ``MainWords``, ``JetWords``, ``TauWords``
     - spy
     - 48, 20, 10
     - frame lengths, the last word sets ``LANDED``
   * - ``ImmediateWords``
     - spy
     - 48
     - words of an immediate capture
   * - ``LateFirst``, ``LateLast``
     - spy
     - 48, 59
     - phases of late object beats
   * - ``EndCount``
     - spy
     - 321
     - ``DONE`` from mark cycle + ``EndCount`` (``P + 389``)
   * - ``AbortCount``
     - spy
     - 323
     - ``BUSY`` 0 from abort access cycle + ``AbortCount``

Internal interface
^^^^^^^^^^^^^^^^^^

``spy_link_ctrl_t`` comes from flops of ``gpf_spy``. All link units share
every field except the two access strobes.

.. list-table::
   :header-rows: 1

   * - Field
     - Cycle
     - Meaning
   * - ``trace_write``
     - ``T + 3``
     - write the registered stage-B beat of port cycle ``T`` to ``write_word``
   * - ``apb_write``
     - a2
     - write ``{apb_flags, apb_data}`` to ``write_word``, this link only
   * - ``write_word``
     - with the write
     - buffer word of either write
   * - ``play_read``
     - ``Q + p - 2``
     - read ``read_word`` for phase ``p`` of a played cadence
   * - ``apb_read``
     - a2
     - read ``read_word`` for the access port, this link only
   * - ``read_word``
     - with the read
     - buffer word of either read
   * - ``rewrite``, ``play_bx``
     - ``Q + p - 1``
     - rewrite bits 11:0 of the word read in the cycle before, when its
       ``user`` flag is set

``spy_link_read_t`` is the flop that holds the word and flags read two cycles
earlier. It is the played beat in a played cycle and the access word in a4.

Capture
^^^^^^^

An arm is seen on ``ctrl_i.arm`` in ``C + 1`` and sets ``ARMED`` and ``BUSY``
at that edge. In the event modes ``trigger_o.live`` is set with ``ARMED``, so
the region store samples the armed bit at ``evt_start`` and again at its
fetch. We keep our own armed bit per parity for the checks.

The trace pointer (bank, offset) names the word written in the current cycle.
Every ``evt_start`` loads word 0 of the bank of the event's parity for the
next cycle, and the pointer otherwise steps through 48 words and flips the
bank. The trace is switched on by the first ``evt_start`` that sees ``live``,
and off by the accepted mark, the abort or the last immediate word. The write
strobe is registered from the next-cycle pointer and gated with ``SOURCE`` of
three cycles earlier, so played cycles leave their words as they were. Each
link unit registers the receiver's stage-B beat once and writes it with its
flags.

.. list-table:: Capture in an event mode, arm in ``C``, event at ``P >= C``
   :header-rows: 1

   * - Cycle
     - Step
   * - ``C + 1``
     - ``ctrl_i.arm``, mode, crossing number and mask taken
   * - ``C + 2``
     - ``ARMED``, ``BUSY``, ``trigger_o.live`` read 1
   * - ``P + 2``
     - ``evt_start`` with ``live``: trace on, pointer to word 0 of bank ``k mod 2``
   * - ``P + 3``
     - phase 0 written
   * - ``P + 51`` to ``P + 62``
     - receivers' kept and overflow pulses of phases 48 to 59 set the late
       bit of their parity
   * - ``P + 68``
     - ``mark_i`` accepted when ``live`` and no abort: last trace write
       (phase 65), end timer loaded
   * - ``P + 69``
     - ``ARMED`` 0, ``MARKED``, ``BANK``, ``LATE``, crossing number
   * - ``P + 254`` to ``P + 301``
     - main frame to A 0 to 47, PUPPI frame to B 0 to 47
   * - ``P + 302``
     - ``LANDED`` and ``DROPPED`` of main and PUPPI
   * - ``P + 362`` to ``P + 381``
     - jet frame to A 64 to 83, ``LANDED`` from ``P + 382``
   * - ``P + 379`` to ``P + 388``
     - tau frame to B 64 to 73, ``LANDED`` from ``P + 389``
   * - ``P + 389``
     - ``DONE`` 1, ``BUSY`` 0, ``cnt_o.captured`` pulse

An immediate arm starts a two-cycle lead and writes port cycles ``C + 1`` to
``C + 48`` in ``C + 4`` to ``C + 51``, to bank 0. ``DONE`` reads 1 from
``C + 52``. While an immediate capture is armed the event starts do not move
the pointer.

Frame words are written in the cycle they arrive, while the capture is marked,
busy and not aborted. Buffer A takes the main or the jet lane and buffer B the
PUPPI or the tau lane, which never arrive together. A lane's ``LANDED`` bit is
set by its last word, with ``DROPPED`` from that word's ``written`` bit.

An abort is a ``ctrl_i.stop`` while ``BUSY`` is 1. It clears ``ARMED`` and
``live``, sets ``ABORTED`` and loads the end timer with the abort count. A
stop in the cycle of ``mark_i`` wins, so an abort accessed in ``P + 67`` leaves
the event unmarked.

Playback
^^^^^^^^

Two phase counters run side by side. The timer's counter follows every
``evt_start`` (phase 2 in that cycle). The playback counter runs on its own
while a cadence is in flight, takes the timer's phase while none is and the
timer is locked, and otherwise keeps its last grid. The decision for the
cadence at ``Q`` is made in phase 45, ``Q - 3``, from ``ctrl_i`` of that
cycle. A rise of ``play_enable`` while ``locked_i`` is 0 and nothing is in
flight forces phase 45 in that cycle (``C + 1``), so the own grid has phase 0
in ``C + 4``. The cadence's crossing number is ``PLAYBACK_BX`` for that start,
the previous cadence's advanced by 6 when the previous cadence was played, and
otherwise the latest started event's advanced by 6 (registered the cycle after
its ``evt_start``).

.. list-table:: Played cadence at ``Q``, phase ``p`` of link word ``p``
   :header-rows: 1

   * - Cycle
     - Step
   * - ``Q - 3``
     - decision: enable, bank, rewrite and crossing number taken
   * - ``Q + p - 2``
     - ``play_read`` of word ``64b + p``, flags looked up from the flops
   * - ``Q + p - 1``
     - RAM data, rewrite of bits 11:0 when ``user`` is set, into the word flop
   * - ``Q + p``
     - link select 1, receivers take the word flop. ``SOURCE`` 1
   * - ``Q + p + 1``
     - ``discard_o`` for a port beat taken in ``Q + p``
   * - ``Q``
     - ``PLAYBACK_STATUS`` bank and crossing number, ``cnt_o.played`` pulse

The link select is the read strobe delayed twice inside the link unit, and
``SOURCE`` is the same delay in ``gpf_spy``, so the two agree in every cycle.
Consecutive cadences read without a gap, because the next decision falls in
the cycle of the last read. The source mux is the only path through the link
unit without a register. Every other output comes from a flop.

Access port
^^^^^^^^^^^

A read pulse in a1 is registered, so the link or frame RAM is read in a2. Link
data reach the link unit's word flop in a4, frame data a half-word flop in a4,
and ``read_o`` carries the half and the flags in a5. A write of a low half
loads the held register. A write of a high half is registered and writes the
link buffer in a2, with the flags of the access.

An accepted write must land whatever reset follows it, because the buffers
keep their words through reset. The write strobes, ``write_word``, the formed
word and its flags therefore have no reset, and a write pulse that comes in
the first reset cycle is carried on to the link buffer. The held register is
cleared at a clock edge in reset instead of at once, so a high half in that
cycle still takes the low half written before it.

Limits
^^^^^^

- ``status_o.play_on`` covers the cadences in flight only. The register
  block forms ``PLAYBACK_STATUS.ON`` from it and its own ``ENABLE`` flop, so
  ``ON`` follows a ``PLAYBACK_CTRL`` write in the next cycle, which can be
  the setup cycle of a read.
- An enable that rises in the cycle after the last played cycle belongs to
  the playback that ended there, so it continues that playback's grid.
- An abort whose access cycle is the last cycle of ``BUSY`` reaches the unit
  after the capture has ended and has no effect. ``DONE`` and ``CAPTURES``
  then stand.
- A write of ``ENABLE`` while it already reads 1 is not seen as a start. The
  unlocked start needs a rise of ``ENABLE``.
- With the lock lost after the locked start, the first cadence takes the
  latest started event's crossing number advanced by 6 once, whatever the
  number of grid steps since that event.

Size
^^^^

``make pnr`` gives 3,058 cells for ``gpf_spy_link`` and 5,388 for
``gpf_spy``, macros and hold buffers included (syn/README.rst).

Capture taps
~~~~~~~~~~~~

The capture unit reads three kinds of taps from the existing units: the mark
from the region store, the formed frame words from the four framers and the
port beat from each link receiver. None of them adds a cycle to the units'
own paths, and with the capture never armed every tap stays idle.

Cycles below count from phase 0 ``P`` of the marked event, as port cycles.

.. list-table::
   :header-rows: 1

   * - Tap
     - Sampled or formed
     - Shown at the unit output
   * - armed bit (region store)
     - ``P + 2``, at ``evt_start``
     - kept per parity
   * - mark (region store)
     - ``P + 67``, descriptor of slot 0
     - ``mark_o`` and ``desc_o.capture`` in ``P + 68``
   * - main and PUPPI frame
     - ``P + 253`` to ``P + 300``
     - ``spy_o`` in ``P + 254`` to ``P + 301``
   * - jet frame
     - ``P + 361`` to ``P + 380``
     - ``spy_o`` in ``P + 362`` to ``P + 381``
   * - tau frame
     - ``P + 378`` to ``P + 387``
     - ``spy_o`` in ``P + 379`` to ``P + 388``
   * - link beat
     - port cycle ``T``
     - ``beat_o`` in ``T + 2``

Mark
^^^^

We keep one armed bit per event parity beside the event context. It is loaded
with ``capture_i.live`` at every ``evt_start``. The trigger is evaluated in
the cycle that loads the descriptor, the fetch of track slot 0 (event cycle
65). The event is marked when its armed bit is set, ``capture_i.live`` is
still high and the mode's condition holds:

- next event: always,
- crossing: the event's expected crossing number equals ``capture_i.bx``,
- error: a link flag as the descriptor takes it, read as a 20-bit vector in
  the packing order of ``link_flags_t`` (bit ``5n + f``), has its bit set in
  ``capture_i.mask``.

The immediate mode never marks. The mark is registered in the same edge as
the descriptor, so ``desc_o.capture`` and the one-cycle ``mark_o`` (with the
event's parity and crossing number) both show from event cycle 66. The
condition adds a 12-bit compare, a 20-bit AND-OR and a 4-way select in front
of two flops. It has not been through synthesis yet.

The descriptor's capture bit then travels with the descriptor through the
arbiter, the weight unit and the packer, which copy the descriptor whole.
The PUPPI framer copies it into its tap event at the decision, next to the
commit token, and the jet chain, jet sums, tau seeds and tau chain pass the
tap event on whole. None of these units needed a change.

Frame tap
^^^^^^^^^

``gpf_frame_buffer`` forms each word as it goes to the output buffer: the
header at ``start_i`` with index 0, then one word per sequence cycle through
the trailer with ``word_q`` as index. ``written`` is the frame's write
decision, ``write_ok`` at the start and ``write_q`` after it, and the word is
the buffer's write data, so a written frame gives exactly the words the
output buffer takes. A dropped frame gives the words it would have written.
The frame buffer registers the formed word into ``spy_o`` when ``capture_i``
says that the frame belongs to a marked event, and drives zero otherwise.
Only the valid bit of ``spy_o`` is reset (Reset crossings).

Each framer drives ``capture_i``:

- ``gpf_framer`` keeps the descriptor's capture bit from the decision. The
  next descriptor reaches ``desc_q`` in event cycle 267, while the frame is
  still being formed, so the bit cannot be read from ``desc_q`` after the
  header.
- ``gpf_jet_framer`` takes ``frame_evt_i.tap.capture``, which the jet sums
  hold from the strobe until the next one.
- ``gpf_tau_framer`` takes its record ``evt_q.tap.capture``. A new record can
  only arrive with the trailer, and it takes effect one edge later.

Beat tap
^^^^^^^^

``gpf_link_rx`` shows its stage-B flops on ``beat_o``: ``taken`` is the
stage-B valid bit (a transfer two cycles earlier), and ``user``, ``last`` and
``data`` are the port's bits of that cycle, whether or not a beat was taken.
There is no new logic, only the output.

Checks
^^^^^^

- The region store asserts that a mark comes only for an event with its armed
  bit set, at most once in 48 cycles, and together with the descriptor's
  capture bit and crossing number.
- The frame buffer asserts that a captured frame reaches ``spy_o`` whole,
  with indices counting up from the header, and that a formed word marked
  written is exactly a buffer write.
- The formal harnesses of the three framers check ``spy_o`` cycle by cycle
  against their frame model, and the link receiver harness checks ``beat_o``
  against the port two cycles earlier.

Register block: link capture and playback
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The capture and playback registers sit in ``gpf_regs_spy``, which
``gpf_regs`` instantiates beside ``gpf_regs_counters``. The layout of
``gpf_regs`` therefore still covers them. ``gpf_regs`` keeps the APB response
(``pready`` flop, ``pslverr_o``, ``prdata_o``), the address decode of the
other pages and the byte merge. ``gpf_regs_spy`` decodes page 8 (0x800 to
0x8FF) and returns to ``gpf_regs``:

- ``hit_o`` and ``read_only_o``, which join the common mapped and read-only
  terms,
- ``refuse_o``, the capture and buffer access refusals, which join the error
  term, so a refusal counts in ``APB_ERRORS`` and blocks the write like any
  other error,
- ``rdata_o``, selected by the read multiplexer for page 8,
- ``hold_o`` and ``waiting_o`` for the ``pready`` flop.

Registers
^^^^^^^^^

Every written value (``MODE``, ``CAPTURE_BX``, ``CAPTURE_MASK``, the
``PLAYBACK_CTRL`` fields, ``PLAYBACK_BX``, ``SPY_ADDR`` and ``SPY_FLAGS``) is
a flop that takes the merged word of ``gpf_regs`` at the edge that ends the
access cycle ``C``. ``spy_ctrl_o`` is wired straight from these flops, so a
write shows from ``C + 1``. ``ARM`` and ``ABORT`` read 0, so the merged word
holds them only where byte 0 is strobed. The strobes ``arm`` and ``stop``
are flops loaded from the accepted write and are high in ``C + 1`` only.
``arm`` is suppressed when ``ABORT`` is written in the same word.

``CAPTURE_STATUS`` and ``PLAYBACK_STATUS`` are packed combinationally from
``spy_status_i`` in the access cycle. None of the page 8 registers is a
shadow register, so ``COMMIT_BUSY`` does not refuse them.

The register layouts are local packed structs of 32 bits, checked at
elaboration by ``LayoutsFitWord``.

SPY_DATA read pipeline
^^^^^^^^^^^^^^^^^^^^^^

``pready_o`` comes from a flop, so an accepted read must be known one cycle
before its first access cycle. The request is taken in the same slot as the
window read of the histograms: in the setup phase, or, for an access phase
under way when reset is released, in the first cycle after reset. In that
cycle the read is accepted unless ``SPY_ADDR`` selects a link buffer and
``spy_status_i.play_on`` is 1. A request starts a five-stage shift register
(``wait_q``) followed by ``last_q``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - ``pready_o``
     - State
     - Ports
   * - setup
     - 1 (no access)
     - request decided
     -
   * - a0
     - 0
     - ``wait_q[0]``
     -
   * - a1
     - 0
     - ``wait_q[1]``
     - ``spy_access_o.read`` with the address held in a0
   * - a2
     - 0
     - ``wait_q[2]``
     - gpf_spy reads the buffer
   * - a3
     - 0
     - ``wait_q[3]``
     -
   * - a4
     - 0
     - ``wait_q[4]``
     -
   * - a5
     - 1
     - ``last_q``
     - ``spy_read_i.valid``, ``prdata_o`` from ``spy_read_i.data``

At the edge that ends a5 the address steps by one half and, for the low half
of a link buffer word, ``SPY_FLAGS`` takes ``spy_read_i.flags``. An access
phase under way at the release of reset has its request in the first cycle
after reset, which is one cycle later, so it has six wait states, as the
window read has three.

A read that was not requested reaches its access cycle with ``pready_o``
high and ``last_q`` low. ``refuse_o`` is raised for every ``SPY_DATA`` read
in that state, so the request decision and ``pslverr_o`` always agree.

Writes and address stepping
^^^^^^^^^^^^^^^^^^^^^^^^^^^

A ``SPY_DATA`` write has no wait state. When it is accepted in cycle ``C``,
``spy_access_o.write`` is high in ``C + 1`` with the buffer, word and half of
``SPY_ADDR`` in ``C``, ``pwdata_i`` of ``C`` and ``SPY_FLAGS``. The
``spy_access_o`` fields are registered each cycle, and only the read and
write bits are pulses. Only the read bit is reset. A write accepted in the
cycle before ``rst_ni`` falls still shows in ``C + 1`` and reaches the
buffer. ``{WORD, HALF}`` is an 8-bit counter that wraps from
255 to 0. It steps at the end of every accepted ``SPY_DATA`` access and takes
``SPY_ADDR`` writes otherwise.

Refusals
^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Access
     - Refused when
   * - ``SPY_DATA`` read
     - no request was taken, which is a link buffer with ``play_on`` in the
       request cycle
   * - ``SPY_DATA`` write
     - the buffer is 4 or 5, or ``play_on`` or ``armed`` is 1
   * - ``SPY_ADDR`` write
     - the merged ``BUFFER`` field is 6 or 7 (a write without byte 1 keeps the
       buffer and is accepted)
   * - ``CAPTURE_CTRL`` write
     - ``ARM`` without ``ABORT`` while ``busy`` is 1

A refused access has no wait state, raises ``pslverr_o`` and has no effect.

Counters
^^^^^^^^

``gpf_regs_counters`` holds ``CAPTURES``, ``PLAY_CADENCES`` and
``PLAY_DISCARDED[n]`` at words 0x22 to 0x27 of the event page, fed from
``spy_cnt_i`` with 1-bit increments and the common clear.

Timing
^^^^^^

Every new output is a flop. The page 8 read path adds one arm to the read
multiplexer, which answers combinationally like the other pages. The refusal
logic is a few gates on ``spy_status_i`` and the decoded address, in front of
the existing error term.

Open points
^^^^^^^^^^^

- The read refusal is decided on ``play_on`` in the request cycle (the setup
  phase), not in the first access cycle. ``ON`` cannot rise between the two
  cycles, because only a ``PLAYBACK_CTRL`` write raises it. It can fall there
  when the tail of a played cadence ends in that cycle, and the read is then
  refused although ``ON`` reads 0 in its access cycle. A flopped ``pready_o``
  cannot accept it at that point.
- ``spy_access_t`` has no byte strobes, so a ``SPY_DATA`` write passes all of
  ``pwdata_i`` whatever ``pstrb_i`` holds, and a write with no strobe is still
  an accepted access that steps the address.
- A refused ``SPY_DATA`` read returns zero on ``prdata_o``.

Sizes and timing
----------------

A pipeline stage holds at most one 16x16 multiply, or two 32-bit adds, or a
24-bit compare with a 64-bit 4:1 mux.

Design rules
------------

Every unit follows these rules:

- Every unit output comes from a flop, a clocked read of a register-file macro
  or a constant, except the ports in the table below.
- No inferred memory holds more than 4,096 bits. An array read by address
  above that size sits behind ``gpf_ram_1r1w``, which maps onto a register-file
  macro of ASAP7. Arrays read in parallel stay register arrays.
- The PUPPI cone is built as four ``gpf_puppi_cone`` slices of eight lanes
  (``NumTracks / LanesPerSlice``), so one layout serves all four.
- No ``$past``, ``$stable``, ``$rose``, ``$fell``, ``$changed``, ``|=>``,
  ``##`` or ``GPF_ASSERT_STREAM`` is applied to an expression that depends on
  a generate loop variable. Verilator 5.052 keeps one past value for all
  iterations of a loop and feeds it from the first, so every other iteration
  would be checked against iteration 0. Such a check compares with a
  registered copy instead, as the receiver's flag rules do.

.. list-table:: Unregistered outputs
   :header-rows: 1

   * - Unit
     - Port
     - Reason
   * - ``gpf_regs``, and ``gpf_top`` through it
     - ``prdata_o``, ``pslverr_o``
     - The APB read answers in the access phase without wait states. The read
       data of ``STATUS`` and ``EXPECTED_BX`` also passes ``locked_i`` and
       ``expected_bx_i`` to ``prdata_o`` without a register.
   * - ``gpf_cadence``
     - ``commit_take_o``
     - The commit token is taken in the decision cycle.
   * - ``gpf_halo_rx``
     - ``obj_o[*].valid``
     - The AND of three flops of the locate stage (valid, inside, not core).
       Another register would make the exchange path one cycle longer than
       the link path to the stores.

The layout flow, STA and the tests enforce these rules, and no script of ours
reads the source for them. The synthesis step of the flow stops on an inferred
memory over 4,096 bits (``make synth``, ``make pnr``), and ``make pnr`` lays
out one cone slice as its own block. STA of a block layout gives each output
20% of the period from its launching flop to the block pin (layout notes,
Constraints), so logic behind an output flop must fit in that share, which STA
checks but does not forbid. A check that reads the wrong iteration of a loop
shows only where a test drives that iteration apart from the first, as
``test_assertion_faults`` does for the flag rule of parity 1.

Reset crossings
---------------

Two kinds of cells sample their inputs at a clock edge and must not see
``rst_ni`` change between edges:

- the exchange output register (``halo_q`` in ``gpf_regionizer_send``),
  because it feeds a neighbouring instance,
- the capture buffers, which are the register files behind ``gpf_ram_1r1w``
  of the four link buffers (``gpf_spy_link``) and of frame buffers A and B
  (``gpf_spy``), and the link buffers' flag flops (``flags_q``), because they
  keep their content through reset and a word must be written whole or not
  at all.

The first stage in front of such a cell consists of the flops that reach its
inputs through logic only, and the second stage of the flops that reach a
first-stage flop through logic only. No flop of either stage is cleared by
``rst_ni`` at once, and ``rst_ni`` reaches no input of the cells through
logic only. Let E1 be the first rising edge in whose sampling window
``rst_ni`` can fall. At E1 a cell takes what the first stage has held since
E0, and at E2 what the first stage took at E1 from a second stage that has
held since E0. Both are values from before the reset. From E3 on, flops that
sampled ``rst_ni`` low at E2 keep the cells quiet, because ``rst_ni`` stays
low for at least two rising edges after E1. The only first-stage flops that
sample ``rst_ni`` are single-bit enables whose cleared value blocks the group
or the write, so at E2 a cell takes either nothing or a whole value:

- The exchange output group is low, because ``live_q``, the one first-stage
  flop of the group that samples ``rst_ni``, is low from E2.
- No trace or frame word is written, because the write enables take a
  synchronous clear at E1 or E2. These are ``trace_write_q`` for the trace
  and ``frames_open_q``, the frame window (marked, busy and not aborted), in
  ``gpf_spy``, and the valid bit of each framer's capture tap in
  ``gpf_frame_buffer``. The index and word of the tap have no reset, so a
  word is never moved or split by a clear. The link buffer write of a
  ``SPY_DATA`` access accepted before the reset still lands, because its
  write path has no reset (Access port).

The flops below take a synchronous clear (``always_ff @(posedge clk_i)``
with ``if (!rst_ni)``), and so do the ``SPY_ADDR`` and ``SPY_FLAGS`` flops of
``gpf_regs_spy``. Not all of them lie in the two stages, because a process
is cleared as a whole. They clear at the first rising edge at which
``rst_ni`` is low, E1 or E2. Release is unchanged, because ``rst_ni`` is
released synchronously to ``clk_i``, so at the first edge after the release
they run as the asynchronously cleared flops do. The reset seen at the ports
is kept, and link ``tready``, output ``tvalid``, ``pready_o`` and every
counter still clear at once.

.. list-table:: Flops with a synchronous clear on ``rst_ni``
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - Flops
   * - ``gpf_link_rx``
     - Stage B (``stage_b_valid_q``, ``stage_b_user_q``, ``stage_b_last_q``),
       the open event (``open_q``, ``open_parity_q``, ``count_q``,
       ``beat_q``, ``have_header_q``) and ``hdr_accept_o``. ``ready_q`` and
       stage A keep the asynchronous clear
   * - ``gpf_cadence``
     - The lock state (``locked_q``, ``early_q``, ``miss_run_q``,
       ``early_run_q``, ``next_parity_q``, ``next_set_q``), ``evt_start_o``,
       ``close_o`` and ``close_parity_o``
   * - ``gpf_regionizer``
     - ``commit_q``, ``settle_q`` and ``hdr_seen_q``
   * - ``gpf_regs``
     - The settings (``cfg_q``, ``pup_cfg_q``, ``halo_cfg_q``, ``jet_cfg_q``,
       ``tau_cfg_q``) and ``commit_now_q``
   * - ``gpf_regs_spy``
     - The capture and playback registers (``mode_q``, ``capture_bx_q``,
       ``capture_mask_q``, ``play_enable_q``, ``play_bank_q``,
       ``play_rewrite_q``, ``play_bx_q``, ``arm_q``, ``stop_q``) and
       ``read_q``
   * - ``gpf_spy``
     - The late-beat state, the trace, the capture status, the playback grid
       and the access state, which is every process but the read return
       ``read_o``, the discard counts and the checks
   * - ``gpf_framer``
     - The descriptor and drain state, the halo flag queue, the trailer
       counts and the capture bit ``frame_capture_q``
   * - ``gpf_frame_buffer``
     - The frame sequence (``seq_q``, ``word_q``, ``write_q``,
       ``drop_pending_q``, ``crc_q``), ``backlog_q`` and the capture tap's
       valid bit ``spy_valid_q``
   * - ``gpf_tau_framer``
     - The isolated counts, the event record (``evt_q``, ``read_bank_q``)
       and the decision strobe ``strobe_q``
   * - ``gpf_jet_sums``
     - The frame record and word outputs (``frame_start_o``,
       ``frame_evt_o``, ``word_o``, ``word_valid_o``)
   * - ``gpf_cand_store``
     - The output register (``read_q``, ``read_lane_q``, ``word_q``)
   * - ``gpf_region_store``
     - The capture mark ``mark_q``

In a zero-delay simulation these flops hold their value from the fall of
``rst_ni`` to the next rising edge. Such a simulation cannot show a crossing
fault, which needs ``rst_ni`` to fall inside a sampling window where flops
can resolve it differently, so the rule is checked on the structure.
``make elab`` runs ``scripts/reset_crossing.tcl`` on the flattened
``gpf_top``. It walks back two flop stages through logic from the group
flops and from the buffer cells, a whole wire at a time, so a flop that
drives another bit of a wire in a cone counts too. It fails when a flop of
either stage is cleared by ``rst_ni`` at once, when ``rst_ni`` reaches the
cells' inputs through logic only, when a memory lies in a cone (the walk
cannot follow one), or when a group flop has an asynchronous clear or load.
It also fails unless the first-stage flops that sample ``rst_ni`` are
single-bit and exactly ``live_q`` for the group and the six enables above
for the buffer writes, the write cones taken a bit at a time, and when it
finds no group flop, an empty stage, not six buffer register files or no
flag flops. That each enable blocks its write when cleared is left to
review.
