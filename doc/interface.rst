Giulianova-PFC interface specification
======================================

One instance of the correlator takes one detector region every 48 cycles of a
320 MHz clock on four 64-bit AXI4-Stream links, builds particle-flow candidates
from it and emits one 48-word frame per region on a 64-bit AXI4-Stream lane.
A second lane of the same kind carries a frame of the region's PUPPI
candidates for a jet finder, a third lane carries the seeded-cone jets of
that stream with the event's HT and missing HT, and a fourth lane carries the
hadronic tau candidates of the same stream. Instances on neighbouring phi
regions of the same crossing can exchange the objects of their phi halo.
This document states what is seen at the ports and registers. It is the
reference for the transaction model and the tests. Where the RTL and this
document disagree, this document decides which one is fixed.


Clock and reset
---------------

The whole instance runs on ``clk_i``. The APB port is in the same domain. The
integrator bridges the link and control clocks into it.

``rst_ni`` is asynchronous and active low. The integrator deasserts it
synchronously to ``clk_i`` and holds it low for at least two rising edges of
``clk_i``, not counting an edge in whose setup or hold window it falls. While
it is low:

- every link ``tready`` is low, every output ``tvalid`` is low and ``pready_o`` is low,
  so no port accepts a transfer while the logic behind it is in reset,
- the cadence timer is hunting, every register returns to its reset value,
  every counter is zero and both histogram banks are empty,
- events in flight are lost without a frame.

The link ``tready`` outputs and ``pready_o`` go high at the first rising edge of
``clk_i`` after ``rst_ni`` is deasserted. The first cycle after reset can
carry an APB access or a link beat. There is one clock domain, so there is no
partial reset. The output group of the halo exchange is cleared
synchronously, as Halo exchange states.

Cycles in this document are counted in rising edges of ``clk_i``. A transfer
happens in a cycle when ``tvalid`` and ``tready`` are both high at its rising
edge.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Core clock, 320 MHz
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``trk_tdata_i``
     - in
     - 64
     - Track link data
   * - ``trk_tvalid_i``, ``trk_tready_o``, ``trk_tlast_i``, ``trk_tuser_i``
     - in, out, in, in
     - 1 each
     - Track link handshake, end of event, start of event (header beat)
   * - ``had_*``
     - as ``trk_*``
     -
     - Hadronic cluster link
   * - ``em_*``
     - as ``trk_*``
     -
     - Electromagnetic cluster link
   * - ``mu_*``
     - as ``trk_*``
     -
     - Muon and vertex link
   * - ``out_tdata_o``
     - out
     - 64
     - Frame word
   * - ``out_tvalid_o``, ``out_tready_i``, ``out_tlast_o``
     - out, in, out
     - 1 each
     - Output handshake, ``tlast`` on the trailer word
   * - ``pup_tdata_o``
     - out
     - 64
     - PUPPI frame word
   * - ``pup_tvalid_o``, ``pup_tready_i``, ``pup_tlast_o``
     - out, in, out
     - 1 each
     - PUPPI lane handshake, ``tlast`` on the trailer word
   * - ``jet_tdata_o``
     - out
     - 64
     - Jet frame word
   * - ``jet_tvalid_o``, ``jet_tready_i``, ``jet_tlast_o``
     - out, in, out
     - 1 each
     - Jet lane handshake, ``tlast`` on the trailer word
   * - ``tau_tdata_o``
     - out
     - 64
     - Tau frame word
   * - ``tau_tvalid_o``, ``tau_tready_i``, ``tau_tlast_o``
     - out, in, out
     - 1 each
     - Tau lane handshake, ``tlast`` on the trailer word
   * - ``halo_*_o``, ``halo_minus_*_i``, ``halo_plus_*_i``
     - out, in, in
     - 273 each
     - Halo exchange groups, see Halo exchange
   * - ``paddr_i``
     - in
     - 12
     - APB byte address, bits 1:0 ignored
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB control
   * - ``pwdata_i``
     - in
     - 32
     - APB write data
   * - ``pstrb_i``
     - in
     - 4
     - APB write byte strobes
   * - ``pprot_i``
     - in
     - 3
     - APB protection, accepted and ignored
   * - ``pready_o``, ``prdata_o``, ``pslverr_o``
     - out
     - 1, 32, 1
     - APB response

The links are numbered 0 (tracks), 1 (hadronic), 2 (electromagnetic) and
3 (muons). The input links have no ``tkeep`` or ``tstrb``. Every beat carries
eight valid bytes.

Port timing
~~~~~~~~~~~

Every port is timed against the rising edge of ``clk_i`` at 3,125 ps as it
reaches the flops of the instance, which is the edge at the ``clk_i`` pin plus
the instance's clock insertion delay. The logic around the instance, the
driver of ``rst_ni`` included, is expected to hang on the same balanced clock
tree, so its edge arrives together with ours. Every output except
``prdata_o`` and ``pslverr_o`` comes straight from a flop. These two answer in
the APB access phase from ``paddr_i`` and the other APB inputs without a
register, so the APB master and the read decode share the period. The
constraints of the instance (``make synth``) assume the figures below, in
picoseconds after that edge, and the integrator's logic and wires must meet
them.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Ports
     - Input valid by
     - Input held until
     - Output valid by
     - Output held until
   * - Links, the four output lanes, ``pready_o``, ``rst_ni``
     - 625
     - 62
     - 1,250
     - 0
   * - Exchange groups (``halo_*``)
     - 1,500
     - 20
     - 1,000
     - 20
   * - APB inputs
     - 625
     - 62
     -
     -
   * - ``prdata_o``, ``pslverr_o``
     -
     -
     - 2,500
     - 0

An output can change as early as the edge itself, so any hold margin at the
receiving flop must come from the integrator's own wiring or clock tree.

The exchange groups join two instances of this block, so their figures fit
each other. The output group is valid 1,000 ps after the edge and the input
group is due 1,500 ps after it, which leaves 500 ps for the wires between the
two instances. The output group holds its value for 20 ps after the edge,
and the input group needs no more than those 20 ps.

Input links
-----------

After reset every link holds ``tready`` high. Every beat is absorbed in the
cycle it is offered, whether it is used or discarded.

An event on a link is one header beat, marked by ``tuser``, followed by object
beats, one 64-bit word each. ``tlast`` marks the final beat of the event and can
sit on the header itself. ``tuser`` is sampled only on a transfer.

Header word (every link):

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 11:0
     - ``bx``
     - Crossing number, 0 to 3563
   * - 15:12
     -
     - Ignored
   * - 23:16
     - ``count``
     - Announced number of objects (muons on the muon link)
   * - 63:24
     -
     - Ignored

The muon link carries the vertex word first, then ``count`` muons. Its event
therefore announces ``count + 1`` object beats. On the other links the event
announces ``count`` object beats.

Coordinates on the links are global. eta and phi are signed, in units of pi/720.
phi is expected in [-720, 720). pt is unsigned in units of 0.125 GeV.

Track word:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Format
   * - 15:0
     - ``pt``
     - unsigned, 0.125 GeV
   * - 27:16
     - ``eta``
     - signed 12, pi/720
   * - 38:28
     - ``phi``
     - signed 11, pi/720
   * - 50:39
     - ``z0``
     - signed 12, 0.125 mm
   * - 58:51
     - ``d0``
     - signed 8, impact parameter, passed through
   * - 62:59
     - ``quality``
     - unsigned 4
   * - 63
     - ``charge``
     - 1 for positive, 0 for negative

Hadronic and electromagnetic cluster word: ``pt`` 15:0, ``eta`` 27:16,
``phi`` 38:28 as for tracks, ``quality`` 42:39 (unsigned 4), bits 63:43 ignored.

Muon word: ``pt`` 15:0, ``eta`` 27:16, ``phi`` 38:28, ``charge`` 39 (1 for
positive), ``quality`` 43:40, bits 63:44 ignored.

Vertex word: ``z0`` 11:0 (signed 12, 0.125 mm), bits 63:12 ignored.

Capacities per event are 32 tracks, 24 hadronic clusters, 16 electromagnetic
clusters, 4 muons and one vertex.

Cadence and the input timing contract
-------------------------------------

Events arrive on a grid of 48 cycles. The earliest header of each event, on any
link, falls on the grid. This cycle is phase 0 of the event. The other links
may lag it by up to 7 cycles but never lead it. Phase n of an event is the
cycle n cycles after its phase 0.

The cadence timer finds the grid by itself after reset and after a loss of
lock. No event is started while it hunts.

A header beat is *leading* when no header beat was transferred on any link in
the 8 cycles before it, and when those 8 cycles all lie after reset (a header
in the first 8 cycles in which ``tready`` is high is never leading). When
several links transfer a header in one cycle, the crossing number of the
lowest-numbered link stands for that cycle.

Hunting:

- A leading header becomes the candidate, with its cycle and crossing number.
- A leading header exactly 48 cycles after the candidate whose crossing number
  equals the candidate's advanced by 6 confirms it. The timer locks, and that
  cycle is phase 0 of the first event. The event started there is processed and
  its expected crossing number is the confirming header's.
- A leading header that does not confirm becomes the new candidate.
- Headers that are not leading are ignored by the timer.

Advancing a crossing number ``b`` by 6 gives ``b + 6 - 3564`` when
``b + 6 >= 3564`` and ``b + 6`` otherwise.

Locked: the timer starts an event at every phase 0, 48 cycles apart. The
expected crossing number of each event is the previous event's advanced by 6.
At each phase 0 after the first it also checks the grid:

- *miss*: no header beat on any link in the phase-0 cycle,
- *early*: a header beat on any link in the 7 cycles before it (phases 41 to 47
  of the previous event).

When the phase-0 cycle makes the fourth miss in a row, or the fourth early in a
row, the lock is lost in that cycle. No event starts there, ``LOCK_LOST`` counts
once, and the timer hunts from that cycle on. A phase 0 without a miss resets
the miss run, and one without an early resets the early run. Events started
before the loss finish normally and send their frames.

Note that a link that leads the grid is lost for good unless the lock drops,
because its headers fall outside the window. The early rule drops the lock in
that case, and the quiet rule then picks the leading link's header as the next
candidate.

Receiver rules
--------------

Each link is handled on its own. For event *k*, started at phase 0 cycle
``P``, the header window is cycles ``P`` to ``P + 7``.

Headers:

- A header in the window of the latest started event, on a link that has no
  header for that event yet, is the link's header for that event. If its
  ``bx`` differs from the expected crossing number, the link's ``bx_mismatch``
  flag is set.
- A second header in the window is refused and sets ``framing``.
- A header after the window (cycles ``P + 8`` to ``P + 47``) is refused and
  sets ``framing`` of event *k*.
- A header while no event has been started, or more than 47 cycles after the
  latest started event (after a loss of lock), is refused and sets no flag,
  except that the confirming header of a lock starts its event as above.
- A refused header and every beat after it up to its ``tlast`` or the next
  header are discarded.
- Any header beat first closes an event still open on that link, which sets
  ``truncated`` for it.

Objects: after an accepted header the object beats are numbered from 0.

- On the track, hadronic and electromagnetic links, object beat ``n`` is kept
  when ``n < count`` and ``n`` is below the capacity.
- On the muon link, beat 0 is the vertex word and is always kept. Beat ``n >= 1``
  is muon ``n - 1`` and is kept when ``n <= count`` and ``n <= 4``.
- Every other object beat of the event is an extra. It is discarded, sets
  ``overlong`` and counts in ``OVERFLOW`` (not in ``DISCARDED``).

Closing: ``tlast`` closes the event after its beat. An event whose announced
beats have all arrived stays open until its ``tlast``, a header or cycle
``P + 60``. If fewer object beats than
announced arrived (``count``, or ``count + 1`` on the muon link), ``truncated``
is set. An event still open at cycle ``P + 60`` is closed there with
``truncated`` set, and beats from that cycle on are discarded up to the next
header.

Missing: a link with no header in the window of event *k* sets ``missing`` for
it. The link contributes no objects to event *k*. An event without a vertex word
sets the vertex-missing flag and uses z0 = 0.

Beats that belong to no open event are discarded and counted in the link's
``DISCARDED`` counter, refused headers included.

.. list-table:: Error cases
   :header-rows: 1

   * - Condition
     - Action
     - Flag
     - Counter
   * - Header crossing number differs from the expected one
     - Event processed
     - ``bx_mismatch``
     - ``BX_MISMATCH``
   * - ``tlast`` before the announced count, a header before ``tlast``, or the
       event open at ``P + 60``
     - Objects received so far kept
     - ``truncated``
     - ``TRUNCATED``
   * - Object beat beyond the announced count or the capacity
     - Beat discarded
     - ``overlong``
     - ``OVERLONG`` per event, ``OVERFLOW`` per beat
   * - No header in phases 0 to 7
     - Link contributes nothing
     - ``missing``
     - ``MISSING``
   * - Second header in the window, or a header after the window
     - Header and its beats discarded
     - ``framing``
     - ``FRAMING``
   * - Beat outside any event
     - Discarded
     -
     - ``DISCARDED``
   * - No vertex word in the event
     - z0 = 0
     - vertex missing
     - ``VERTEX_MISSING``
   * - Object outside the region
     - Discarded
     -
     - ``OUTSIDE``
   * - Four phase-0 misses or four early headers in a row
     - Lock lost, timer hunts
     - ``STATUS.LOCKED`` low
     - ``LOCK_LOST``

Flag counters count once per event and link, however often the condition
occurs in that event. Two conditions in one event set both flags and count in
both counters.

Region
------

Every kept object is converted to region-local coordinates with the geometry
in force for its event:

- local eta = eta - ``center_eta``,
- local phi = wrap(phi - ``center_phi``), where wrap(d) is d - 1440 for
  d >= 720, d + 1440 for d < -720, and d otherwise.

With ``he = core_eta_half + halo_eta`` and ``hp = core_phi_half + halo_phi``,
the object is inside the region when ``-he <= local eta < he``,
``-hp <= local phi < hp``, and both local values lie in [-512, 511]. It is in
the core when ``-core_eta_half <= local eta < core_eta_half`` and
``-core_phi_half <= local phi < core_phi_half``. The half-open intervals make
neighbouring regions partition the detector exactly. Objects outside the region
are discarded and counted in ``OUTSIDE``. The others are counted in
``ACCEPTED`` and stored in arrival order. The n-th stored track of an event is
track slot n. The same holds for cluster and muon slots. With the halo exchange
enabled, objects of the exchange fill the stores from the top slot down, and
link objects in the phi halo of an enabled side are discarded (see Halo
exchange).

Candidates are built only from core objects. Halo objects take part in linking
and in the PUPPI sums.

Halo exchange
-------------

Instances that process neighbouring phi regions of the same crossing can pass
each other the objects that lie near their shared edges. The upstream then
sends every object on the links of one instance only, the one whose core holds
it, and each instance takes its phi halo from its two neighbours. In the
six-way arrangement, where every instance sees the same region at another
crossing, the exchange stays off and the halo keeps coming on the links. With
every exchange enable at its reset value of 0 the instance behaves exactly as
without the exchange.

Ports
~~~~~

An instance has one output group and two input groups of the same shape, minus
(from the neighbour at lower phi) and plus (from the neighbour at higher phi).
There is no ready. A receiver takes every beat, and stores it or discards it.

.. list-table::
   :header-rows: 1
   :widths: 34 8 8 50

   * - Port
     - Dir
     - Width
     - Description
   * - ``halo_active_o``
     - out
     - 1
     - The sender's event is being sent
   * - ``halo_bx_o``
     - out
     - 12
     - Expected crossing number of that event while ``halo_active_o`` is high, else 0
   * - ``halo_trk_valid_o``, ``halo_trk_data_o``
     - out
     - 1, 64
     - Track lane: a track word in link format, ``halo_trk_data_o`` is 0 while
       ``halo_trk_valid_o`` is low
   * - ``halo_had_*``, ``halo_em_*``, ``halo_mu_*``
     - out
     - as the track lane
     - Hadronic, electromagnetic and muon lanes
   * - ``halo_minus_active_i``, ``halo_minus_bx_i``
     - in
     - 1, 12
     - Minus group, wired to the output group of the neighbour at lower phi
   * - ``halo_minus_trk_valid_i``, ``halo_minus_trk_data_i``, and the same for
       ``had``, ``em`` and ``mu``
     - in
     - 1, 64 each
     - Minus group lanes
   * - ``halo_plus_*``
     - in
     - as ``halo_minus_*``
     - Plus group, wired to the output group of the neighbour at higher phi

Every lane carries the object word exactly as the sender took it on its link,
with global coordinates, so the receiver applies its own geometry. The vertex
word is never sent.

Integration
~~~~~~~~~~~

The exchange joins instances that run on one ``clk_i`` and process the same
crossing in every event, with their phase 0 within 4 cycles of each other. The
integrator wires the output group of every instance to the minus group of the
neighbour at higher phi and to the plus group of the neighbour at lower phi,
across phi = pi as well. The regions of a ring partition phi, so the core of
each region ends where the core of its neighbour begins.

To turn the exchange on without a flagged event, software commits
``send_enable`` on both neighbours first, then the receive enables, and then
the upstream stops sending the halo on the links. To turn it off, the upstream
sends the halo on the links again first, then software clears the receive
enables, and then ``send_enable``.

Sending
~~~~~~~

Let ``P`` be the phase-0 cycle of event *k* of the sender. When
``send_enable`` is 1 in the configuration of event *k*, ``halo_active_o`` is
high in cycles ``P + 4`` to ``P + 43``, exactly 40 cycles, with ``halo_bx_o``
holding the event's expected crossing number. Otherwise it stays low for the
event and nothing is sent.

An object beat of link *n* taken in cycle ``P + d`` is sent on the lane of its
class in cycle ``P + d + 4`` when all of these hold:

- the receiver kept it as an object of event *k* (the vertex word is not an
  object),
- ``d <= 39``,
- ``send_enable`` is 1 in the configuration of event *k*,
- it is inside the region, by the geometry of event *k*,
- its local phi lies in the phi core, ``-core_phi_half <= local phi <
  core_phi_half``, and within ``halo_phi`` of a core edge, ``local phi <
  halo_phi - core_phi_half`` or ``local phi >= core_phi_half - halo_phi``.

Objects in the eta halo are sent too when their phi meets the rule, so the
corner halo reaches the neighbours. Objects taken from the exchange are never
sent again. The sender's own store capacity has no effect on what it sends, and
neither do its receive enables. The lanes carry the objects in arrival order,
one per class and cycle, and a lane is valid only while ``halo_active_o`` is
high. An object beat that meets every rule but ``d <= 39`` is not sent and
counts in ``HALO_LATE``. A link that keeps the input contract takes its last
object at phase 39 at the latest (a header at phase 7, then 32 objects), so
nothing of such an event is late.

The output group comes from flops that are cleared synchronously to ``clk_i``,
because they feed another instance, whose clock edges an asynchronous change
could fall between. For the same reason no flop in the two flop stages in
front of the group is cleared by ``rst_ni`` at once, so the group changes only
at rising edges of ``clk_i``, also when ``rst_ni`` falls.

Receiving
~~~~~~~~~

Each input group is handled on its own, the minus side with
``rx_minus_enable`` and the plus side with ``rx_plus_enable``. A side is
enabled for event *k* when its enable is 1 in the configuration of event *k*.
A side that is not enabled ignores its inputs: it stores, flags and counts
nothing. In the cycles below, ``P`` is the receiver's phase 0 of event *k*. A
rise of the active bit is a cycle in which it is high after a cycle in which it
was low.

- Open: the first rise in cycles ``P`` to ``P + 8`` opens the side's event *k*
  when the crossing number in that cycle equals the expected crossing number
  of event *k*. When it differs, the side is flagged and stays closed for
  event *k*. A later rise in the same event does not open the side.
- Close: the side's event closes in the first cycle after its rise in which
  the active bit is low, or in cycle ``P + 48``, whichever comes first. Its
  open cycles run from the rise up to the cycle before that.
- Objects: a lane beat in an open cycle is an object of event *k*. It is
  stored when it is inside the region and outside the core, by the receiver's
  geometry of event *k*. An object in the core breaks the partition and is
  discarded, like one outside the region. A lane beat of an enabled side in a
  cycle that is not open is discarded. A lane counts by its valid bit, whatever
  the active bit shows.
- Outside events: before the first event after reset the inputs are ignored.
  After the close of the latest started event, while no later event has
  started (the timer hunts), a lane beat is discarded and counted when that
  event had the side enabled.
- Flag: an enabled side is flagged for event *k* when it has no rise in cycles
  ``P`` to ``P + 8``, when the crossing number of that rise differs, or when
  its event closes by a low active bit fewer than 40 cycles after the rise (a
  sender reset in mid-event). A flagged side keeps what it stored.

The flags of event *k* are bit 54 (minus) and bit 55 (plus) of the header of
both of its frames, and every flagged event counts once in the side's
``HALO_FLAGGED`` counter.

Note that with the neighbours' phase 0 within 4 cycles, the sender's active bit
rises in the receiver's cycles ``P`` to ``P + 8`` and falls by ``P + 48``, so
the last object of event *k* arrives by cycle ``P + 47``, before the
neighbour's event *k + 1* can start sending.

Link objects in an enabled side's halo
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While a side is enabled, the links no longer bring its halo. A link object of
event *k* inside the region is discarded and counted in ``OUTSIDE`` when
``rx_minus_enable`` of event *k* is 1 and ``local phi < -core_phi_half``, or
when ``rx_plus_enable`` of event *k* is 1 and ``local phi >= core_phi_half``.
So no object is stored twice. Objects in the eta halo within the phi core are
still taken from the links.

Stores
~~~~~~

A link object and an exchange object of the same port cycle reach the store in
the same cycle. Link objects fill each class store from slot 0 upward in
arrival order, as without the exchange. Exchange objects fill the same store
from its top slot downward, in the order of their port cycle, minus before plus
within one cycle. The capacities stay at 32 tracks, 24 hadronic clusters, 16
EM clusters and 4 muons for all objects together.

With ``C`` the capacity, ``L`` the link objects and ``X`` the exchange objects
stored so far in event *k*, link objects sit in slots 0 to ``L - 1`` and
exchange objects in slots ``C - X`` to ``C - 1``. For every port cycle, in this
order:

1. A stored link object takes slot ``L``. When ``L + X = C``, the exchange
   object in that slot is lost and counts as discarded for its side, and ``X``
   drops by one. The receiver never keeps more than ``C`` link objects, so a
   link object always finds a slot.
2. A stored minus object takes slot ``C - 1 - X`` when ``L + X < C``, and is
   discarded otherwise.
3. A stored plus object does the same with the updated ``X``.

So an event's own objects are never pushed out by its neighbours'. The slots
between the two ends read as empty, and empty slots take no part in linking or
PUPPI. Candidate input indexes are unchanged, because candidates come only from
core objects and core objects come only on the links. Linking breaks ties by
slot, so a tie between a link object and an exchange object goes to the link
object.

Counters
~~~~~~~~

Per side, ``HALO_STORED`` counts the side's objects that are in a store when
the event's bank is read, in cycle ``P + 66``, and ``HALO_DISCARDED`` counts
every other lane beat that the enabled side received, as it is discarded:
outside an open cycle, outside the region, in the core, with no free slot, or
lost to a link object. So for every enabled side, once an event's bank is read,
stored plus discarded equals received. ``HALO_SENT`` counts sent objects and
``HALO_LATE`` the late beats above. All of them follow the rules of the other
counters.

Reset
~~~~~

A reset of one instance alone reaches its neighbours only through its output
group. ``rst_ni`` can fall at any time, and the group follows it at the next
rising edges of ``clk_i``:

- At the first edge after ``rst_ni`` falls, the group takes what the instance
  would have sent without the reset.
- At the second edge it is low, or it carries what the instance would have
  sent there without the reset, which is the active bit and crossing number of
  the event being sent with whole objects that the links took before ``rst_ni``
  fell.
- From the third edge on it is low until the instance sends again.

No word on the group is ever partly cleared. The group cannot be low from the
first edge, because only a flop that samples ``rst_ni`` at that edge could tell
that the reset has come. With ``rst_ni`` low for the two rising edges that
Clock and reset asks for, the send state is cleared before the group can rise
again.

So an enabled neighbour flags every event the instance should have sent, and
an event cut short by the reset is flagged as ending fewer than 40 cycles after
its rise. The objects of that event that arrived before the reset stay stored.
An instance in reset ignores its input groups, and after reset it stores
nothing from the exchange until an event is started and its enables are set
again.

Vertex association
------------------

Every stored track, core or halo, is tested against the event's vertex z0 (0 if
the vertex word is missing). The track's global eta is ``g = local eta +
center_eta``. Its band is 0 when ``|g| < band_edge[0]``, else 1 when
``|g| < band_edge[1]``, else 2 when ``|g| < band_edge[2]``, else 3. The track
is from the primary vertex (PV) when ``|z0_track - z0_vertex| < dz_cut[band]``.

Linking
-------

Linking compares local coordinates. For two objects a and b the distance is
``dR2 = (eta_a - eta_b)^2 + (phi_a - phi_b)^2``, with both differences taken
of the region-local values (no wrap, up to 21 bits). Every stored object of the
event takes part, core and halo alike, and empty slots never match. A limit
``L`` is met when ``dR2 < L``, so a pair exactly at the limit does not link.

Hadronic linking is track-centric. Each track links to the hadronic cluster
with the smallest ``dR2`` that meets ``had_dr2_max``, the lower cluster slot
on ties. Several tracks can link to one hadronic cluster.

Electromagnetic and muon linking are object-centric and have two steps:

1. Each EM cluster takes the track with the smallest ``dR2`` that meets
   ``em_dr2_max``, the lower track slot on ties. Each muon does the same with
   ``mu_dr2_max``.
2. When two or more EM clusters take the same track, the one with the smaller
   ``dR2`` keeps it, the lower cluster slot on ties, and the others are left
   unlinked. They do not try another track. Muons are resolved the same way
   among themselves.

After these steps a track has at most one hadronic cluster, one EM cluster
and one muon, and every EM cluster and muon has at most one track.

Tags:

- A track linked to a muon is a *muon track*.
- An EM cluster is an *electron* when it is in the core, its track is not a
  muon track, its quality is at least ``ele_quality_min`` and
  ``|pt_em - pt_track| * 16 <= pt_track * ele_ep_tolerance``. Its track is an
  *electron track*.

A track claimed by a muon and by an EM cluster at once is therefore a muon
track. Its EM cluster is no electron, nothing is subtracted from it, and it can
give a photon like an unlinked cluster.

Candidates
----------

Each core track in slot ``s`` gives one charged candidate with input index
``s``. Its id is mu+ or mu- for a muon track, e+ or e- for an electron track
and h+ or h- otherwise, + when the track's ``charge`` is 1. Its pt, position, z0, d0 and
quality are the track's, and its PV flag is the track's association.

Track subtraction uses every stored track, core and halo. A track adds to the
*track sum* of its hadronic cluster, if it has one:

- nothing when it is a muon track or an electron track,
- ``pt_track - min(pt_track, pt_em)`` when it is linked to an EM cluster,
- ``pt_track`` otherwise.

Track sums saturate at 65535. The remainder of a hadronic cluster is
``pt - sum`` when its pt exceeds its track sum and 0 otherwise. The remainder
of an EM cluster is ``pt_em - min(pt_track, pt_em)`` when its linked track is
not a muon track, whether or not the track has a hadronic cluster, and its
full pt when it has no track or its track is a muon track.

A core hadronic cluster in slot ``h`` gives a neutral hadron with input index
``32 + h`` when its remainder ``r`` satisfies
``r * 16 > res_k * had_res[min(15, pt >> 6)]``, where ``pt`` is the
cluster's own pt. A core EM cluster in slot ``e`` that is not an electron
gives a photon with input index ``56 + e`` by the same rule with ``em_res``.
A neutral candidate takes the cluster's position and quality, its PV flag is
0, and its pt is the remainder weighted by PUPPI.

The built count of an event is the number of charged, neutral hadron and
photon candidates.

.. list-table:: Particle ids
   :header-rows: 1

   * - id
     - Particle
     - Threshold class
   * - 0
     - neutral hadron
     - ``THR_NEUTRAL``
   * - 1
     - photon
     - ``THR_PHOTON``
   * - 2, 3
     - h-, h+
     - ``THR_HADRON``
   * - 4, 5
     - e-, e+
     - ``THR_ELECTRON``
   * - 6, 7
     - mu-, mu+
     - ``THR_MUON``

PUPPI weights
-------------

A charged candidate has weight 256 when it is from the PV and 0 otherwise, and
its pt is never weighted. A neutral candidate is weighted from the PV tracks
around it. Every step below is integer arithmetic, and ``>>`` is an
arithmetic shift that rounds towards minus infinity. The three tables are
stated as formulas and rounded half up.

Cone sum. Each stored track with the PV flag is a *lane*. A lane is in the
cone of a neutral when its ``dR2`` to the neutral satisfies
``max(rmin_sq, 1) <= dR2 <= r0_sq``. Both limits belong to the cone. For each
lane in the cone:

- ``e = floor(log2(dR2))`` and ``m = ((dR2 << 9) >> e) - 512``, the nine bits
  after the leading one,
- ``RECIP[m] = round(2^20 / (1025 + 2m))``, ten bits,
- ``p = pt^2``, ``pe = floor(log2(p))`` and ``pm = (p << 11) >> pe``, twelve
  bits from the leading one, for a track pt above 0 (a lane of pt 0 adds 0),
- the term is ``T = (pm * RECIP[m]) << (pe - e - 5)`` when ``pe - e - 5`` is 0
  or more, and ``(pm * RECIP[m]) >> (e + 5 - pe)`` otherwise.

``T`` is ``pt^2 / dR2`` in units of 2^-16, below 2^48. The sum ``S`` of the
terms is exact and below 2^53, so it never saturates.

Alpha. When ``S`` is 0 (no PV track in the cone) the weight is 0. Otherwise:

- ``E = floor(log2(S))`` and ``q = ((S << 9) >> E) - 512``,
- ``LN[q] = round(65536 * ln((1025 + 2q) / 1024))``,
- ``alpha = (E * 45426 + LN[q] - 287060 + 128) >> 8``.

``alpha`` is the natural log of the sum in GeV squared per radian squared, in
units of 1/256. The constant 45426 is ln 2 and -287060 converts the units of
``S``, both times 65536.

Weight. The neutral's band follows from its global eta as for tracks, and
``median`` and ``rms`` are that band's registers. With
``d = alpha - median``:

- ``d <= 0`` gives weight 0, a neutral exactly at the median included,
- else ``rms = 0`` gives weight 256,
- else with ``L = floor(log2(rms))``, ``inv = floor(2^(L + 16) / rms)`` and
  ``i = (d * inv + 2^(L + 8)) >> (L + 9)``, the weight is 256 when
  ``i >= 512`` and ``PROB[i] = round(256 * erf(i / (128 * sqrt(2))))``
  otherwise.

``i`` is close to ``128 * d / rms`` rounded and can be one less, and the
formula decides. ``PROB`` is the chi-squared cumulative probability with one
degree of freedom of ``(i / 128)^2``. ``d`` ranges over 17 signed bits,
``inv`` reaches 2^16 when ``rms`` is a power of two, so it has 17 bits, and
``PROB`` entries reach 256 from ``i = 397``.

The weighted pt of a neutral with remainder ``r`` and weight ``w`` is
``(r * w + 128) >> 8``. Its type bits carry ``min(255, w)``.

Accuracy. For at least 99% of neutrals the weight is within 2/256 of a
float64 evaluation of the same formula, from the cone sum through ``ln`` and
``erf``. The target holds while every ``PUPPI_MEDIAN[b]`` lies between 640 and
1920 and every ``PUPPI_RMS[b]`` between 256 and 1024, both in 1/256 units.
The range is centred on the alpha of pile-up neutrals in the generated
events, whose median is about 1200 and whose spread is about 600 to 750 in
every band (``make test``, ``test_pileup_alpha_profile``). The median range
spans about one spread either side of that median, and the RMS range runs
from less than half the spread to more than its full value.

Output candidate word
---------------------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Rule
   * - 13:0
     - ``pt``
     - min(16383, (pt + 1) >> 1), from 0.125 to 0.25 GeV, half up, saturated
   * - 25:14
     - ``eta``
     - local eta + ``center_eta``, saturated to [-2048, 2047]
   * - 36:26
     - ``phi``
     - wrap(local phi + ``center_phi``), in [-720, 720)
   * - 39:37
     - ``id``
     - Particle id
   * - 63:40
     - type bits
     - Charged or neutral layout below

Charged type bits (ids 2 to 7), offsets within the 24 type bits:

- 9:0 ``z0``: floor((z0 + 1) / 2) saturated to [-512, 511], 0.25 mm,
- 17:10 ``d0``: copied,
- 21:18 ``quality``: copied,
- 22 ``pv``: the PV flag,
- 23: zero.

Neutral type bits (ids 0 and 1): 7:0 PUPPI weight min(255, w) with w in units of
1/256, 11:8 cluster quality, 23:12 zero.

Zero suppression
----------------

A built candidate is suppressed when any of these holds:

- its output pt is 0,
- its output pt is below the threshold of its class,
- it is charged, ``chs_enable`` is 1 and it is not from the PV,
- it is neutral and its weight (0 to 256, before the type field limits it to
  255) is below ``weight_threshold``.

Suppressed candidates are counted and never reach the sorter.

Order and truncation
--------------------

Survivors are ordered by output pt, highest first, then by id, lowest first,
then by input index, lowest first. Every key in an event is distinct. The
first 46 are emitted. The rest are truncated.

For every event: built = emitted + truncated + suppressed.

Frame
-----

Every started event gives one frame of 48 words, unless it is dropped at the
output buffer. Word 0 is the header, words 1 to 46 are candidate slots in
order, and word 47 is the trailer. Slots after the emitted candidates hold idle
words, which are all zero. A candidate word is never zero, because its pt is
never zero.

Header word:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 11:0
     - Expected crossing number of the event
   * - 15:12
     - zero
   * - 22:16
     - Built count
   * - 23
     - zero
   * - 30:24
     - Emitted count
   * - 31
     - zero
   * - 51:32
     - Link flags, link n at bits ``32 + 5n`` upward: ``bx_mismatch``,
       ``truncated``, ``overlong``, ``missing``, ``framing``
   * - 52
     - Vertex missing
   * - 53
     - Dropped: one or more frames were dropped since the previous frame
   * - 54
     - Minus side of the halo exchange flagged for the event
   * - 55
     - Plus side of the halo exchange flagged for the event
   * - 63:56
     - Tag 0xA5

Trailer word: suppressed count 7:0, truncated count 15:8, zero 23:16, tag 0x5A
31:24, CRC 63:32.

The CRC is CRC-32 with the Ethernet polynomial, exactly as ``zlib.crc32``
computes it, over 380 bytes: words 0 to 46, each as 8 bytes little-endian,
followed by the low 4 bytes of the trailer, little-endian.

Output lane and latency
-----------------------

The lane follows AXI4-Stream rules. Once ``out_tvalid_o`` is high, it and
``out_tdata_o`` and ``out_tlast_o`` hold until the word is accepted.
``out_tlast_o`` is high on the trailer only.

With the lane ready, the header of the event whose phase 0 is at cycle ``P``
is on the lane at cycle ``P + 256``, the rest of the frame follows on
consecutive cycles, and a frame leaves every 48 cycles. The latency of 256
cycles is the same for every event and meets the limit of 320.

The output buffer holds 96 words. At cycle ``P + 253`` the frame of the event is
either written or dropped whole. Let ``W`` be the number of words of earlier
frames that were written, minus the words transferred on the lane before cycle
``P + 253``. The frame is written when ``W <= 48`` and dropped otherwise. A
drop counts in ``FRAMES_DROPPED`` and sets the dropped flag of the next frame
written. Each cycle of backpressure delays later words by one cycle, and the
delay is recovered only by a drop.

PUPPI candidate stream
----------------------

The PUPPI lane carries, for every started event, one frame of the event's
candidates that pass the PUPPI selection. It runs on the same schedule as the
main lane and shares nothing with it but the event. Its own settings and
counters are listed in the register map with the prefix ``PUP_``.

Selection. A built candidate enters the PUPPI stream when all of these hold:

- its output pt is not 0,
- its output pt is at or above its class threshold for this stream
  (``PUP_THR_*``, the classes of the particle id table),
- it is a charged candidate from the PV, or a neutral candidate whose weight
  (0 to 256, before the type field limits it to 255) is at or above
  ``pup_weight_threshold``.

Charged candidates not from the PV never enter the stream, whatever
``chs_enable`` says. The main selection (zero suppression above) and the PUPPI
selection are independent, so a candidate can be in both streams, in one of
them or in neither. A built candidate that does not enter the stream counts
as suppressed for this stream.

The candidate word is exactly the word of the main lane for the same
candidate. The survivors are ordered by the key of the main lane (output pt,
then id, then input index), the first 46 are emitted and the rest are
truncated. For every event: built = emitted + truncated + suppressed, with
this stream's own emitted, truncated and suppressed counts.

Frame. The frame has the layout of the main frame: 48 words, header, 46 slots
with idle words after the emitted candidates, and the trailer with the CRC-32
over the same 380 bytes. These fields differ from the main frame of the same
event:

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - PUPPI frame
   * - Header
     - 30:24
     - Emitted count of this stream
   * - Header
     - 53
     - Dropped: one or more PUPPI frames were dropped since the previous PUPPI
       frame
   * - Header
     - 63:56
     - Tag 0xC3
   * - Trailer
     - 7:0
     - Suppressed count of this stream
   * - Trailer
     - 15:8
     - Truncated count of this stream
   * - Trailer
     - 31:24
     - Tag 0x3C

The crossing number, built count, link flags, vertex-missing flag and halo
exchange flags are those of the main frame of the event.

Lane. ``pup_tdata_o``, ``pup_tvalid_o``, ``pup_tready_i`` and ``pup_tlast_o``
follow the rules of the main lane. With both lanes ready, both headers of the
event whose phase 0 is at cycle ``P`` are on their lanes at cycle ``P + 256``.
The PUPPI lane has its own output buffer of 96 words and makes its own
decision at cycle ``P + 253`` by the rule of the main lane, from its own words
written and transferred. A drop of a PUPPI frame counts in
``PUP_FRAMES_DROPPED`` and sets the dropped flag of the next PUPPI frame
written. Backpressure on one lane never delays, drops or changes anything on
the other.

Jet lane
--------

The jet lane carries, for every started event, one frame of seeded-cone jets
found in the event's PUPPI stream, with the event's HT and missing HT. It
reads the PUPPI stream exactly as it leaves the PUPPI candidate store, so a
dropped PUPPI frame still gives its jets and backpressure on the PUPPI lane
never changes them. Its settings and counters carry the prefix ``JET_``.

Input
~~~~~

The input of event *k* is the 46 slots of its PUPPI frame, in slot order,
which is the order of the PUPPI stream's key. A slot is valid when it is below
the PUPPI emitted count. Only valid slots take part. From a candidate word the
jet stage uses ``pt`` (14 bits, 0.25 GeV), ``eta`` (signed 12) and ``phi``
(signed 11), all as they are on the lane.

Clustering
~~~~~~~~~~

Seeds are numbered 0 to 15 in the order they are made. The valid slots are
taken one at a time in slot order, and each one is handled by the first rule
that applies:

1. It joins the first seed, in seed order, whose cone holds it.
2. It becomes the next seed when its ``pt`` is at or above
   ``seed_threshold`` and fewer than 16 seeds exist.
3. It is unclustered. An unclustered candidate whose ``pt`` is at or above
   ``seed_threshold`` is also a lost seed.

A seed is the first constituent of its own jet. A candidate is in the cone of
a seed when ``dR2 <= cone_dr2``, computed in integers as follows:

- ``deta = eta - seed_eta``,
- ``dphi = phi - seed_phi``, then 1440 is subtracted when ``dphi >= 720`` and
  added when ``dphi < -720``, so ``dphi`` lies in [-720, 720),
- each difference is clamped to [-256, 256],
- ``dR2 = deta^2 + dphi^2`` of the clamped differences.

The clamp changes no outcome, because a clamped difference squares to 65536,
which is above every ``cone_dr2``.

A jet has the seed's ``eta`` and ``phi``. Its ``pt`` is the sum of its
constituents' ``pt`` in 0.25 GeV, saturated at 65535, and its saturated bit
is set when the sum passed 65535. Its count is the number of constituents,
the seed included.

For every event, the constituents of all jets plus the unclustered candidates
equal the PUPPI emitted count. Because the stream is in key order, this is the
outcome of the loop that takes the highest remaining candidate as a seed and
removes every candidate within its cone, for at most 16 seeds.

A jet counts in HT when its ``pt`` is at or above ``ht_threshold`` and
``|eta| <= ht_eta``. These are the HT jets.

Sums
~~~~

Every jet phi has a cosine ``C`` and a sine ``S`` from a quarter-wave table of
361 integers:

- ``Q(n) = round(16384 * cos(n * pi / 720))`` for ``n`` = 0 to 360, rounded
  half away from zero (``Q(0)`` = 16384, ``Q(360)`` = 0),
- with ``a = |phi|``: ``C = Q(a)`` for ``a <= 360`` and ``C = -Q(720 - a)``
  otherwise,
- ``S = Q(|360 - a|)``, negated when ``phi < 0``.

Over the HT jets:

- ``HT`` is the sum of ``pt``, 20 bits, 0.25 GeV. It cannot overflow.
- ``SX`` and ``SY`` are the sums of ``pt * C`` and ``pt * S``, in units of
  0.25 GeV / 16384.
- ``MHX = floor(-SX / 64)`` and ``MHY = floor(-SY / 64)``, signed, in units of
  0.25 GeV / 256. These are the MHT x and y of the sums word.

The MHT magnitude and phi come from ``MHX`` and ``MHY`` by a CORDIC in
vectoring mode, in integers. First a quadrant fold gives ``(x, y, z)``:

- ``(MHX, MHY, 0)`` when ``MHX >= 0``,
- ``(MHY, -MHX, 23040)`` when ``MHX < 0`` and ``MHY >= 0``,
- ``(-MHY, MHX, -23040)`` when ``MHX < 0`` and ``MHY < 0``.

Then 12 iterations, ``i`` = 0 to 11, where ``>>`` is an arithmetic shift
(floor):

- when ``y >= 0``: ``x' = x + (y >> i)``, ``y' = y - (x >> i)``,
  ``z' = z + A[i]``,
- when ``y < 0``: ``x' = x - (y >> i)``, ``y' = y + (x >> i)``,
  ``z' = z - A[i]``,

with ``A`` = 11520, 6801, 3593, 1824, 916, 458, 229, 115, 57, 29, 14, 7, which
is ``round(atan(2^-i) * 720 * 64 / pi)``. The angle ``z`` is in units of
pi/720/64. From the final ``x`` and ``z``:

- ``MHT = min(1048575, (x * 39797 + 2^23) >> 24)``, 0.25 GeV, where 39797 is
  ``round(2^16 / K)`` and ``K`` = 1.6467602 is the gain of 12 iterations,
- ``MHT phi = wrap((z + 32) >> 6)``, in pi/720, where ``wrap`` adds or
  subtracts 1440 to land in [-720, 720).

``MHT`` can pass 1048575 before the ``min``, although the exact magnitude
never exceeds ``HT``, because the table, the floor shifts and the gain
constant each round. Sixteen jets of ``pt`` 65535 at ``phi`` = 106 give
1048599, for example.

An event without HT jets has ``MHX = MHY = 0``, ``MHT = 0`` and an MHT phi of
``wrap((25563 + 32) >> 6)`` = 399, which carries no meaning.

Frame
~~~~~

Every started event gives one jet frame of 20 words, unless it is dropped at
the jet output buffer. Word 0 is the header, words 1 to 16 hold the jets in
seed order with idle words (all zero) after the last jet, words 17 and 18 are
the sums words and word 19 is the trailer. A jet word is never zero, because
its count is at least 1.

Header word:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 11:0
     - Expected crossing number of the event
   * - 15:12
     - zero
   * - 20:16
     - Jet count, 0 to 16
   * - 22:21
     - zero
   * - 23
     - Lost seed: the event has one or more lost seeds
   * - 30:24
     - PUPPI emitted count of the event
   * - 31
     - zero
   * - 51:32
     - Link flags, as in the main header
   * - 52
     - Vertex missing
   * - 53
     - Dropped: one or more jet frames were dropped since the previous jet frame
   * - 54
     - Minus side of the halo exchange flagged for the event
   * - 55
     - Plus side of the halo exchange flagged for the event
   * - 63:56
     - Tag 0x96

The crossing number, link flags, vertex-missing flag and halo exchange flags
are those of the PUPPI frame of the event. The dropped flag of another lane
never shows here.

Jet word:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Format
   * - 15:0
     - ``pt``
     - unsigned, 0.25 GeV, saturated at 65535
   * - 27:16
     - ``eta``
     - signed 12, pi/720, the seed's
   * - 38:28
     - ``phi``
     - signed 11, pi/720, the seed's
   * - 44:39
     - ``count``
     - constituents, 1 to 46
   * - 45
     - ``saturated``
     - the ``pt`` sum passed 65535
   * - 46
     - ``ht``
     - the jet is an HT jet
   * - 63:47
     -
     - zero

Sums word 0 (word 17): ``HT`` 19:0, ``MHT`` 39:20, MHT phi 50:40 (signed),
the number of HT jets 55:51, zero 63:56.

Sums word 1 (word 18): ``MHX`` 31:0 and ``MHY`` 63:32, both signed 32 bits.

Trailer word: unclustered count 7:0, lost-seed count 15:8, zero 23:16, tag
0x69 31:24, CRC 63:32.

The CRC is CRC-32 as ``zlib.crc32`` computes it, over 156 bytes: words 0 to
18, each as 8 bytes little-endian, followed by the low 4 bytes of the trailer,
little-endian.

Lane and timing
~~~~~~~~~~~~~~~

``jet_tdata_o``, ``jet_tvalid_o``, ``jet_tready_i`` and ``jet_tlast_o``
follow the handshake rules of the main lane, ``jet_tlast_o`` on the trailer.
Word ``i`` of the jet frame of the event whose phase 0 is at cycle ``P`` is
on the lane from cycle ``P + 364 + i``, or from the cycle after the word
before it is transferred, whichever is later. With the lane ready the header
is therefore on the lane at ``P + 364`` for every event, the rest of the frame
follows on consecutive cycles, and the lane idles for 28 cycles until the next
frame. These idle cycles take up a delay from backpressure. The main and
PUPPI lanes keep their latency of 256.

The jet output buffer holds 40 words. At cycle ``P + 361`` the jet frame of
the event is either written or dropped whole. Let ``W`` be the number of
words of earlier jet frames that were written, minus the words transferred
on the jet lane before cycle ``P + 361``. The frame is written when
``W <= 20`` and dropped otherwise. A drop counts in ``JET_FRAMES_DROPPED``
and sets the dropped flag of the next jet frame written. Backpressure on any
lane never delays, drops or changes anything on another lane.

Settings
~~~~~~~~

``JET_SEED``, ``JET_CONE`` and ``JET_HT`` are configuration registers like
the others. The jet stage takes an event's settings when slot 0 of its PUPPI
frame passes, at ``P + 255``, so an event runs with the configuration of
Configuration and commit, end to end, on all three lanes.

A jet frame is emitted only for an event whose PUPPI frame decision was made.
A reset loses every jet frame not yet on the lane, and after a loss of lock
the events in flight still give their jet frames.

Tau lane
--------

The tau lane carries, for every started event, one frame of hadronic tau
candidates built from the event's PUPPI stream. It reads the same slots as the
jet lane, so a dropped PUPPI frame still gives its taus and backpressure on
the PUPPI lane never changes them. Its settings and counters carry the prefix
``TAU_``. With the tau lane ignored, the main, PUPPI and jet lanes are exactly
what they are without it.

Input
~~~~~

The input of event *k* is the 46 slots of its PUPPI frame, in slot order, as
for the jet lane. A slot is valid when it is below the PUPPI emitted count.
Only valid slots take part. From a candidate word the tau stage uses ``pt``
(14 bits, 0.25 GeV), ``eta`` (signed 12), ``phi`` (signed 11) and the particle
id, all as they are on the lane.

Distances use the ``dR2`` of the jet lane: the differences to the seed, with
``dphi`` wrapped into [-720, 720), each clamped to [-256, 256], and squared
and summed. A slot is in the signal cone of a seed when ``dR2 <=
signal_dr2`` and in its isolation cone when ``dR2 <= iso_dr2``.

Seeds
~~~~~

Seeds are numbered 0 to 7 in the order they are made. The valid slots are
taken one at a time in slot order. A slot is a seed candidate when its id is
h- or h+ and its ``pt`` is at or above ``seed_threshold``. A seed candidate
is then handled by the first rule that applies:

1. It is blocked when it lies in the signal cone of a seed made before it.
2. It becomes the next seed when fewer than 8 seeds exist.
3. It is a lost seed.

Blocked and lost candidates are not seeds, so they block nothing. Every seed
gives one tau, and the tau count of the event is its seed count, 0 to 8.

Taus
~~~~

Each tau is built over every valid slot of the event, before and after its
seed alike. The signal ids are h-, h+, photon, e- and e+. A valid slot with a
signal id joins the signal of the first seed, in seed order, whose signal cone
holds it. Muons and neutral hadrons never join a signal. A seed always joins
its own tau, because no earlier seed's signal cone holds it.

Of tau *i*, with the signal members of seed *i*:

- ``pt`` is the sum of their ``pt``, saturated at 65535,
- ``prongs`` is the number of h- and h+ members, at least 1,
- ``charge`` is the number of h+ members less the number of h- members,
- ``strips`` is the number of photon, e- and e+ members,
- ``iso`` is the sum of the ``pt`` of every valid slot of any id in the
  isolation cone of seed *i* that is not a signal member of tau *i*, whether
  or not another tau took it, saturated at 8191,
- ``eta`` and ``phi`` are the seed's.

The decay mode comes from the exact counts:

.. list-table::
   :header-rows: 1

   * - Mode
     - Value
     - Condition
   * - One prong
     - 0
     - ``prongs`` = 1 and ``strips`` = 0
   * - One prong with strip
     - 1
     - ``prongs`` = 1 and ``strips`` >= 1
   * - Three prongs
     - 2
     - ``prongs`` = 3
   * - Other
     - 3
     - every other case

The tau is isolated when ``iso * 256 <= pt * rel_iso``, with ``pt`` and
``iso`` as saturated above. Note that a slot in the signal cones of two seeds
joins the first one and counts in the isolation of the second one when it lies
in that seed's isolation cone.

Two passes
~~~~~~~~~~

A tau has to see slots of higher ``pt`` than its seed, so the stage makes two
passes over the event. Pass 1 takes slot *s* at cycle ``P + 255 + s`` with the
jet stage and decides the seeds. Pass 2 takes the same slots again at cycle
``P + 255 + R + s``, with ``R`` = 49, from a replay store of two banks that
event *k* uses by *k* mod 2, and builds the taus. So pass 2 of event *k* runs
in the same cycles as pass 1 of event *k + 1*. The first event after a reset
or a relock gets its taus like every other event.

Frame
~~~~~

Every started event gives one tau frame of 10 words, unless it is dropped at
the tau output buffer. Word 0 is the header, words 1 to 8 hold the taus in
seed order with idle words (all zero) after the last tau, and word 9 is the
trailer. A tau word is never zero, because ``prongs`` is at least 1.

Header word:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 11:0
     - Expected crossing number of the event
   * - 15:12
     - Tau count, 0 to 8
   * - 19:16
     - Isolated tau count, 0 to 8
   * - 22:20
     - zero
   * - 23
     - Lost seed: the event has one or more lost seeds
   * - 30:24
     - PUPPI emitted count of the event
   * - 31
     - zero
   * - 51:32
     - Link flags, as in the main header
   * - 52
     - Vertex missing
   * - 53
     - Dropped: one or more tau frames were dropped since the previous tau frame
   * - 54
     - Minus side of the halo exchange flagged for the event
   * - 55
     - Plus side of the halo exchange flagged for the event
   * - 63:56
     - Tag 0xE1

The crossing number, link flags, vertex-missing flag and halo exchange flags
are those of the PUPPI frame of the event. The dropped flag of another lane
never shows here.

Tau word:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Format
   * - 15:0
     - ``pt``
     - unsigned, 0.25 GeV, saturated at 65535
   * - 27:16
     - ``eta``
     - signed 12, pi/720, the seed's
   * - 38:28
     - ``phi``
     - signed 11, pi/720, the seed's
   * - 41:39
     - ``prongs``
     - unsigned, saturated at 7
   * - 44:42
     - ``charge``
     - signed 3, clamped to [-4, 3]
   * - 47:45
     - ``strips``
     - unsigned, saturated at 7
   * - 49:48
     - decay mode
     - from the exact counts, as above
   * - 50
     - isolated
     - the isolation test above
   * - 63:51
     - ``iso``
     - unsigned, 0.25 GeV, saturated at 8191

Trailer word: lost-seed count 7:0, zero 23:8, tag 0x1E 31:24, CRC 63:32.

The CRC is CRC-32 as ``zlib.crc32`` computes it, over 76 bytes: words 0 to 8,
each as 8 bytes little-endian, followed by the low 4 bytes of the trailer,
little-endian.

Lane and timing
~~~~~~~~~~~~~~~

``tau_tdata_o``, ``tau_tvalid_o``, ``tau_tready_i`` and ``tau_tlast_o``
follow the handshake rules of the main lane, ``tau_tlast_o`` on the trailer.
Word ``i`` of the tau frame of the event whose phase 0 is at cycle ``P`` is
on the lane from cycle ``P + 381 + i``, or from the cycle after the word
before it is transferred, whichever is later. With the lane ready the header
is therefore on the lane at ``P + 381`` for every event, the rest of the frame
follows on consecutive cycles, and the lane idles for 38 cycles until the next
frame. These idle cycles take up a delay from backpressure. The other lanes
keep their timing.

The tau output buffer holds 20 words. At cycle ``P + 378`` the tau frame of
the event is either written or dropped whole. Let ``W`` be the number of
words of earlier tau frames that were written, minus the words transferred
on the tau lane before cycle ``P + 378``. The frame is written when
``W <= 10`` and dropped otherwise. A drop counts in ``TAU_FRAMES_DROPPED``
and sets the dropped flag of the next tau frame written. Backpressure on any
lane never delays, drops or changes anything on another lane.

Settings
~~~~~~~~

``TAU_SEED``, ``TAU_CONE`` and ``TAU_ISO`` are configuration registers like
the others. The tau stage takes an event's settings when slot 0 of its PUPPI
frame passes in pass 1, at ``P + 255``, and keeps them for both passes and
the frame, so an event runs with the configuration of Configuration and
commit, end to end, on all four lanes, even while pass 2 of the event before
runs with another one.

A tau frame is emitted only for an event whose PUPPI frame decision was made.
A reset loses every tau frame not yet on the lane, and every event in either
pass. After a loss of lock the events in flight still give their tau frames.

Occupancy histograms
--------------------

Every event that the instance starts is histogrammed, so that software can
size stores and thresholds from real running. The histograms never touch the
lanes. With the histograms never read the instance gives exactly the frames,
counters and timing that it gives without them.

Quantities
~~~~~~~~~~

Each event gives eight values, one per histogram. A value is 8 bits and
saturates at 255.

.. list-table::
   :header-rows: 1

   * - h
     - Quantity
     - Largest value
     - Reset width
   * - 0
     - Tracks of the event in the region
     - 32 from the links, 128 with the exchange on both sides
     - 1
   * - 1
     - Hadronic clusters in the region
     - 24 from the links, 120 with the exchange
     - 0
   * - 2
     - Electromagnetic clusters in the region
     - 16 from the links, 112 with the exchange
     - 0
   * - 3
     - Muons in the region
     - 4 from the links, 100 with the exchange
     - 0
   * - 4
     - Candidates built
     - 72
     - 2
   * - 5
     - Main lane survivors, built minus the main lane's suppressed count
     - 72
     - 2
   * - 6
     - PUPPI lane survivors, built minus the PUPPI lane's suppressed count
     - 72
     - 2
   * - 7
     - Charged candidates from the primary vertex
     - 32
     - 1

The objects of a class (h = 0 to 3) are the link objects counted in the
link's ``ACCEPTED`` (inside the region and not in the phi halo of an enabled
side), plus the exchange objects of the class that are stored, find no free
slot, or lose their slot to a link object. Extra link beats, those past the
announced count or the capacity (counted in ``OVERFLOW``), do not count. Exchange objects outside the region, in
the core or outside an open cycle do not count, and neither does the vertex
word. A side is open for at most 48 cycles and takes
one object per class and cycle, which gives the largest values above.
Candidates from the primary vertex (h = 7) are the built charged candidates
whose track is associated with the primary vertex, whether or not they
survive.

Bins
~~~~

Each histogram has 32 bins of 32-bit counts that saturate at 0xFFFFFFFF. A
value ``v`` goes to bin ``min(v >> w, 31)``, where ``w`` (0 to 3) is the
histogram's bin width. The top bin therefore holds every value at or above
``31 << w``, the saturated value 255 included. The reset widths put the
largest value of every quantity below the top bin when the exchange is off.

Banks
~~~~~

The bins sit in two banks. One bank is live and counts every event. The other
is frozen and is read over APB through ``HIST_WINDOW``. Each bank also counts
its events (32 bits, saturating) and keeps the bin widths it is filled with.
After reset both banks are empty, bank 0 is live, both banks hold the reset
widths and no swap waits. ``CTRL.CNT_CLEAR`` does not touch the histograms.

Every started event gives one record, whether its frames are written or
dropped, and events in flight at a loss of lock still give theirs. The record
of the event whose phase 0 is at cycle ``P`` adds one to the bin of its value
in every histogram, and one to the event count, all in the live bank. Its
update is in flight in cycles ``P + 222`` to ``P + 230``. While no bin and no
event count has saturated, the bins of each histogram of a bank sum to the
bank's event count.

Swap
~~~~

Writing 1 to ``HIST_CTRL.SWAP`` in the access phase of cycle ``C`` requests a
swap. The swap is made in cycle ``S``. ``S`` is ``C + 1`` when no update is
in flight in cycle ``C + 1``, and otherwise ``P + 231``, the cycle after that
update. In cycle ``S`` the roles exchange: the live bank is frozen with
everything it counted, and the frozen bank becomes live, empty, with the
widths that ``HIST_WIDTHS`` holds in cycle ``S``. From cycle ``S + 1`` every
read sees the new frozen bank. So a swap never splits an event, and no event
is lost. The event whose phase 0 is at cycle ``P`` lands in the bank frozen by
the first request made in a cycle ``C`` with ``P + 221 <= C``, where a request
absorbed by a waiting swap counts as that swap.

``HIST_STATUS.PENDING`` reads 1 in cycles ``C + 1`` to ``S`` and 0 from
``S + 1``. A second request in a cycle ``C'`` with ``C' + 1 <= S`` has no
further effect, so requests made while one waits are absorbed by it. A
request in cycle ``S`` itself is a new request. While the timer hunts, once
the events started before the loss of lock have given their records, no
update is in flight, so a swap is made in cycle ``C + 1``.

To start clean, software writes ``SWAP``, reads ``HIST_STATUS`` until
``PENDING`` is 0, and writes ``SWAP`` again. The frozen bank then holds only
the events between the two swaps, and the live bank starts empty. Without the
wait, a second write made while the first request waits for an update is
absorbed, and only one swap is made.

Window
~~~~~~

``HIST_WINDOW`` is 1 KiB of read-only words at ``0x400``. Histogram ``h``,
bin ``b`` is at ``0x400 + 128h + 4b``. A read returns the bin of the bank that
is frozen in the first cycle of its access phase, as it is in that cycle. A
bin that the bank has not counted since it was last made live reads zero.
A window read has two wait states: ``pready_o`` is low in the first two cycles
of its access phase and high in the third, which returns the data. Every other
access, a window write included, has none. A window write is refused with
``pslverr_o`` and counts in ``APB_ERRORS``.

Note that the frozen bank never changes between swaps, so reads of it in any
order give one consistent picture, with ``HIST_EVENTS`` and the frozen widths
of ``HIST_STATUS``.

Link capture and playback
-------------------------

For bring-up and in-system test, software can capture one chosen event as the
four link ports delivered it, cycle by cycle, together with the four frames it
produced, and read it back over APB. It can also load one cadence of port
cycles per link and run the instance on it instead of its links, event after
event. With the capture never armed and playback off, the instance gives
exactly the frames, counters and timing that it gives without these features.

Buffers
~~~~~~~

There are six buffers of 128 64-bit words. Each link has a link buffer of two
banks of 48 words. Word ``p`` of bank ``b`` is at buffer word ``64b + p`` and
holds the link port in one cycle: ``tdata`` and three flags, ``taken``
(a beat was transferred), ``tuser`` and ``tlast``. ``tdata``, ``tuser`` and
``tlast`` are stored as the port shows them, in a cycle without a transfer
too. One bank is therefore one
cadence of the port, with phase ``p`` in word ``p``. Buffer words 48 to 63 and
112 to 127 of a link buffer take data writes and read back what was written,
but have no flags, which read as 0.

The two frame buffers hold the frames of the captured event:

.. list-table::
   :header-rows: 1

   * - Buffer
     - Words
     - Frame
   * - A
     - 0 to 47
     - main frame
   * - A
     - 64 to 83
     - jet frame
   * - B
     - 0 to 47
     - PUPPI frame
   * - B
     - 64 to 73
     - tau frame

Frame buffers are read-only. Buffer contents and flags are not reset. A word
that has not been written since power-up reads an undefined value.

Capture
~~~~~~~

Software writes ``CAPTURE_CTRL`` with a mode and ``ARM``. Every accepted
write of ``CAPTURE_CTRL`` with byte 0 strobed sets ``MODE``. The mode,
``CAPTURE_BX`` and ``CAPTURE_MASK`` are taken at the arm. An arm written in
cycle ``C`` is refused with ``pslverr_o`` while ``BUSY`` reads 1. Otherwise
``ARMED`` and ``BUSY`` read 1 from cycle ``C + 2``, and ``MARKED``, ``DONE``,
``ABORTED``, ``LATE``, ``BANK``, ``LANDED``, ``DROPPED`` and the captured
crossing number read 0.

The port beat of cycle ``T`` is written to a link buffer in cycle ``T + 3``,
when it is written at all. A word is written only for a port cycle in which
the receivers take the link port, so a played cycle (see Playback) leaves its
word as it was. Every other word keeps its content.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Mode
     - Behaviour
   * - 0, immediate
     - Port cycles ``C + 1`` to ``C + 48`` go to words 0 to 47 of bank 0 of
       every link, whatever the timer state. ``ARMED`` and ``BUSY`` read 0 and
       ``DONE`` reads 1 from cycle ``C + 52``. No event is marked and no frame
       is written
   * - 1, next event
     - The first event that carries the armed bit is marked
   * - 2, crossing match
     - The first event that carries the armed bit and whose expected crossing
       number equals ``CAPTURE_BX`` is marked
   * - 3, error
     - The first event that carries the armed bit and has a link flag set
       whose bit is set in ``CAPTURE_MASK`` is marked. Bit ``5n + f`` is flag
       ``f`` of link ``n`` (0 ``bx_mismatch``, 1 ``truncated``, 2
       ``overlong``, 3 ``missing``, 4 ``framing``)

Modes 1 to 3 are the event modes. In them:

- Every event whose phase 0 ``P`` has ``ARMED`` reading 1 in cycle ``P + 2``
  carries the armed bit. With the arm in cycle ``C`` and no abort, these are
  the events with ``P >= C``. Events start only while the timer is locked, so
  an arm while the timer hunts waits for the event that confirms the lock.
- The trace starts with phase 0 of the first event that carries the armed
  bit. From there, phase ``p`` of the latest started event goes to bank
  ``(k + p div 48) mod 2``, word ``p mod 48``, where ``k`` is that event's
  number, so its own bank ``k mod 2`` gets phases 0 to 47 and the other bank
  phases 48 to 95. A loss of lock does not stop the trace: it goes on in the
  same way from the last started event until the next event starts.
  Events are numbered from 0, the first event after reset.
- The event at ``P`` is marked when it carries the armed bit, ``ARMED`` still
  reads 1 in cycle ``P + 67``, and its trigger holds. The condition is
  evaluated with the event's link flags as the descriptor holds them at the
  swap. ``ARMED`` reads 0 and ``MARKED`` 1 from cycle ``P + 69``. The arm is
  used up, so one arm marks at most one event.
- The last word traced is phase 65 of the marked event, written in cycle
  ``P + 68``. Bank ``k mod 2`` then holds phases 0 to 47 of the event, and
  words 0 to 17 of the other bank hold phases 48 to 65. The receivers take
  the event's beats up to phase 59, so the two banks together keep its whole
  window.
- ``BANK`` reads ``k mod 2`` and the captured crossing number the marked
  event's expected crossing number, both from ``P + 69``.
- ``LATE`` reads 1 from ``P + 69`` when, in phases 48 to 59 of the marked
  event, a link receiver took an object beat into that event, kept or counted
  in ``OVERFLOW``. An event that keeps the input contract never sets it. A
  capture replays exactly only when ``LATE`` is 0.

Each of the four framers hands the words of the marked event's frame to the
capture as it forms them at its fixed decision time, whether the frame is
then written to its output buffer or dropped. Each word is written to its
frame buffer one cycle after it is formed:

.. list-table::
   :header-rows: 1

   * - Frame
     - Buffer words
     - Written in cycles
     - ``LANDED`` and ``DROPPED`` from
   * - main
     - A 0 to 47
     - ``P + 254`` to ``P + 301``
     - ``P + 302``
   * - PUPPI
     - B 0 to 47
     - ``P + 254`` to ``P + 301``
     - ``P + 302``
   * - jet
     - A 64 to 83
     - ``P + 362`` to ``P + 381``
     - ``P + 382``
   * - tau
     - B 64 to 73
     - ``P + 379`` to ``P + 388``
     - ``P + 389``

``LANDED`` bits 0 to 3 are the main, PUPPI, jet and tau lanes, and so are the
``DROPPED`` bits. A lane's ``DROPPED`` bit is 1 when its frame of the marked
event was dropped at its output buffer. A dropped frame is captured with the
words it would have had if written, so its header's dropped flag tells of the
drops before it, not of its own. The capture ends at a fixed count
after the mark and never waits for a frame: ``DONE`` reads 1 and ``BUSY`` 0
from cycle ``P + 389``, and ``CAPTURES`` counts once. After the end no buffer
word is written until the next arm. Events started before a loss of lock
still give their frames, so a capture whose mark comes before a loss of lock
lands all four frames.

Abort
~~~~~

Writing ``ABORT`` in cycle ``C`` while ``BUSY`` reads 1 aborts the capture.
``ARMED`` reads 0 and ``ABORTED`` 1 from cycle ``C + 2``, and no buffer word
is written after cycle ``C + 1``. ``DONE`` stays 0 and ``CAPTURES`` does not
count. ``BUSY`` reads 1 until cycle ``C + 322`` and 0 from ``C + 323``, so an
arm is refused until then. A further abort while ``BUSY`` still reads 1
starts the count again from its own cycle. A lane whose trailer was not
written by cycle ``C + 1`` keeps ``LANDED`` and ``DROPPED`` at 0. This is the end count after the latest mark that
the abort can follow, so no frame of an aborted capture ever lands in a later
one. An abort while ``BUSY`` reads 0 has no effect, and so has an abort in
the last cycle in which ``BUSY`` reads 1, because the capture ends with that
cycle. ``ABORT`` and ``ARM``
written together make an abort, and the arm is ignored.

An abort in cycle ``P + 67`` or earlier leaves the event at ``P`` unmarked.
An abort in ``P + 68`` or later comes after its mark, so ``MARKED`` reads 1
and ``BANK``, ``LATE`` and the crossing number are kept, but the frames
formed after cycle ``C + 1`` are not written.

Playback
~~~~~~~~

Software loads a bank of each link buffer over APB, selects it with
``PLAYBACK_CTRL.BANK`` and sets ``ENABLE``. Playback then drives the
receivers, in place of the link ports, in cadences of 48 cycles. In the port
cycle of phase ``p`` of a played cadence the receivers see word ``p`` of the
selected bank: ``tvalid`` is its ``taken`` flag, ``tuser`` and ``tlast`` its
flags, and ``tdata`` its data. The link ports keep ``tready`` high, and every
beat they transfer in a played cycle is discarded and counted in
``PLAY_DISCARDED`` of its link. The halo exchange, the histograms and every
lane treat played beats as link beats.

``PLAYBACK_CTRL`` is sampled three cycles before the phase 0 of each cadence,
so a write in cycle ``W`` applies to the cadences whose phase 0 is in cycle
``W + 4`` or later:

- Start, locked: when ``LOCKED`` reads 1 in cycle ``C + 1`` after the write of
  ``ENABLE`` in cycle ``C``, the first played cadence starts at the first phase
  0 of the timer's grid in cycle ``C + 4`` or later. The grid continues from
  the phase 0 of the latest started event in steps of 48 cycles. That
  cadence takes the crossing number of the latest event whose phase 0 lies
  at least 6 cycles before the cadence's phase 0 ``Q``, advanced by 6 once.
- Start, unlocked: when ``LOCKED`` reads 0 in cycle ``C + 1``, playback starts
  its own grid with phase 0 in cycle ``C + 4`` and takes the crossing number
  of ``PLAYBACK_BX``. The timer hunts on the played beats as on link beats and
  locks when some link has a header at word 0 and the crossing numbers
  advance, which with one bank needs ``REWRITE``.
- Each later cadence takes the crossing number of the one before advanced by
  6. A cadence whose previous cadence was not played, other than the first
  of an unlocked start, takes the crossing number of the latest event whose
  phase 0 lies at least 6 cycles before its own, advanced by 6, or 0
  advanced by 6 when no event has started since reset. While playback runs,
  its grid is kept, and the timer's event starts do not move it.
- With ``REWRITE`` set, every played beat whose ``tuser`` flag is set carries
  the cadence's crossing number in bits 11:0 of ``tdata``. Without it the
  beats are played as they are stored, so an unlocked playback of one bank
  without ``REWRITE`` never locks the timer.
- A cadence is played whole: a disable, or another bank, applies from the
  next cadence whose phase 0 is in cycle ``W + 4`` or later, and the
  receivers take the link ports again from that phase 0.
- ``PLAY_CADENCES`` counts every played cadence.
- The start rules apply to a write that changes ``ENABLE`` from 0 to 1 while
  no cadence is played or waits for its sample. A write that keeps
  ``ENABLE`` at 1 starts nothing, and a disable and a new enable that both
  come before a cadence's sample leave playback on its grid. An enable
  written after the sample of a cadence that ends playback, while that
  cadence is still played, takes effect at the first sample after it ends:
  on the timer's grid while ``LOCKED`` reads 1, else on the playback's own
  grid.
- The timer's grid follows every started event, also one that starts while
  playback runs on a grid of its own, so a locked start after such a
  playback finds the timer's latest phase 0.
- Word ``p`` of a played cadence at ``Q`` is read from the buffer in cycle
  ``Q + p - 2``.

``PLAYBACK_STATUS.SOURCE`` reads 1 in exactly the cycles in which the
receivers take played words. ``ON`` reads 1 in cycle ``t`` when ``ENABLE``
reads 1 in ``t``, or when ``t`` lies in ``Q - 3`` to ``Q + 47`` for a played
cadence with phase 0 ``Q``. ``BANK`` and the crossing number of
``PLAYBACK_STATUS`` are those of the latest cadence whose phase 0 has been
played, from that phase 0 on, and 0 after reset.

A capture in an event mode during playback marks events as usual and
captures their frames. Its trace leaves the words of played cycles as they
were. An immediate capture likewise writes only the words of its port cycles
that were not played.

Software must not enable playback on a bank it has not loaded. The receivers
then see whatever the bank holds, which they flag and count, and nothing
hangs.

Buffer access
~~~~~~~~~~~~~

``SPY_ADDR`` selects a buffer (0 to 3 link ``n``, 4 frame buffer A, 5 frame
buffer B), a word and a half. Each accepted access of ``SPY_DATA`` moves on
by one half: from the low half (bits 31:0) of a word to its high half (bits
63:32), and from the high half to the low half of the next word, after word
127 to word 0. A refused access leaves the address as it was.

A read of ``SPY_DATA`` returns the addressed half of the word as the buffer
holds it in the third cycle of the read's access phase. A word written in
that cycle reads its old value. A read has five wait states: ``pready_o`` is
low in the first five cycles of its access phase and high in the sixth,
which returns the data. A read of the low half of a link buffer word also
loads ``SPY_FLAGS`` with the word's flags.

``SPY_DATA`` writes take all 32 bits, whatever ``pstrb_i`` says. A write of
the low half of a link buffer word is held, in a register that reset clears. The write of its high
half stores the held low half, the written high half and the flags of
``SPY_FLAGS`` as one word. Writes have no wait states.

These accesses are refused with ``pslverr_o``, have no wait state, no effect
on the buffers or the address, and count in ``APB_ERRORS``:

- a read of a link buffer while ``PLAYBACK_STATUS.ON`` reads 1 in the
  read's setup cycle, the cycle before its access phase, because playback
  owns the read port and the wait states are decided there,
- a write of either half of a link buffer word while ``ON`` or
  ``CAPTURE_STATUS.ARMED`` reads 1, because the trace owns the write port,
- a write to a frame buffer,
- a write of ``SPY_ADDR`` with a buffer number of 6 or 7,
- an ``ARM`` while ``BUSY`` reads 1.

A refused write leaves the held low half unchanged, and a refused read
returns 0.

Software sequences
~~~~~~~~~~~~~~~~~~

To load and start playback:

1. Wait until ``ON`` and ``ARMED`` read 0.
2. Write ``SPY_ADDR`` with the link, word ``64b`` and the low half.
3. For each of the 48 words, write ``SPY_FLAGS``, then ``SPY_DATA`` twice,
   low half first.
4. Repeat for the other links.
5. Write ``PLAYBACK_BX`` when the timer is not locked, then ``PLAYBACK_CTRL``
   with ``BANK`` = ``b``, ``REWRITE`` as needed and ``ENABLE``.

To capture and read back:

1. Wait until ``BUSY`` reads 0.
2. Write ``CAPTURE_BX`` or ``CAPTURE_MASK`` for the crossing and error modes.
3. Write ``CAPTURE_CTRL`` with the mode and ``ARM``.
4. Poll ``CAPTURE_STATUS`` until ``DONE`` reads 1.
5. Read the link buffers through ``SPY_ADDR`` and ``SPY_DATA``, taking each
   word's flags from ``SPY_FLAGS`` after its low half, and the frame buffers.
   ``BANK`` tells which bank holds phase 0.

To capture and then replay, capture as above with ``LATE`` reading 0, select
the captured bank ``BANK`` and start playback. Every played cadence then
repeats the captured event, with crossing numbers advancing when ``REWRITE``
is set. The replay is exact only for a capture with ``LATE`` 0.

Reset
~~~~~

Reset disarms the capture, stops playback at once and clears every status
field. The buffers and their flags keep their content, so playback after
reset needs a load first, or knowledge of what was loaded before. A trace or
frame word that is not yet written when ``rst_ni`` falls may or may not be
written, and one whose write edge meets the fall of ``rst_ni`` is written
whole at its own word or not at all, leaving every other word and flag as it
was. The word stored by a high-half ``SPY_DATA`` write accepted before
``rst_ni`` falls is in the buffer after reset however soon reset follows,
while the held low half and ``SPY_ADDR`` are cleared. A write whose access
edge meets the fall of ``rst_ni`` is stored whole at its own word or not at
all.

Registers
---------

The APB port has no wait states, except for reads of ``HIST_WINDOW``, which
have two (see Occupancy histograms), and accepted reads of ``SPY_DATA``, which
have five (see Link capture and playback). ``pready_o`` is high in every other
access phase after reset. A read returns the register in that cycle. A write takes effect at
the rising edge that ends the access phase, on the bytes whose ``pstrb_i`` bit
is set. Bits not listed read as zero and ignore writes.

``pslverr_o`` is raised in the access phase, and the access has no effect,
when:

- the address is not mapped (reads return zero),
- a read-only register or ``HIST_WINDOW`` is written,
- a configuration register or ``COMMIT`` is written while ``COMMIT_BUSY`` is 1,
- a capture or buffer access is refused as Link capture and playback states.

Configuration registers are the S registers of the map, those of the PUPPI
stream included.

Every such access counts in ``APB_ERRORS``.

Configuration and commit
~~~~~~~~~~~~~~~~~~~~~~~~

Configuration registers are shadow copies. Writing them changes nothing in the
datapath. Writing 1 to ``COMMIT`` bit 0 hands the shadow values to the
datapath, and ``COMMIT_PENDING`` and ``COMMIT_BUSY`` read 1 from the next
cycle. An event is in flight from its phase 0 ``P`` up to cycle ``P + 254``.
What follows depends on whether an event is in flight in the cycle ``C`` of
the ``COMMIT`` access.

When an event is in flight in cycle ``C``, which includes an event whose phase
0 is ``C``, the commit waits for a token:

- The first event whose phase 0 is at or after ``C`` takes the token, unless
  the events in flight leave first as described below. That event and every
  later one run with the new values, end to end and on every link.
- ``COMMIT_PENDING`` clears when the token is taken. With ``P`` the phase 0
  of the token's event, it reads 1 in cycle ``P + 1`` and 0 from ``P + 2``.
  ``COMMIT_BUSY`` clears after the frame decision of that event, written or
  dropped, and reads 0 from cycle ``P + 255``. Both lanes decide in the same
  cycle, and a drop on either lane leaves this unchanged.

When no event is in flight in cycle ``C``, the commit applies at once:

- Every event whose phase 0 is after ``C`` runs wholly with the new values.
  No event takes a token.
- Both bits read 1 in cycle ``C + 1`` and 0 from cycle ``C + 2``, so the next
  APB access already sees them low and a shadow write is accepted again.

The latest such access for an event at phase 0 ``P`` is in cycle ``P - 1``.
That event then runs with the new values, while both bits read 0 from cycle
``P + 1``. Shadow writes accepted while it is in flight do not reach it.

A waiting commit can outlast every event in flight, which happens only after a
loss of lock while the timer hunts. Let ``P`` be the phase 0 of the latest
event in flight in cycle ``C``. When no phase 0 falls in cycles ``C`` to
``P + 254``, the commit applies at once as that event leaves:

- It applies in cycle ``P + 255``, the first cycle with no event in flight.
  Every event whose phase 0 is after ``P + 254`` runs wholly with the new
  values, and no event takes a token.
- Both bits read 0 from cycle ``P + 256``, and a shadow write is accepted
  again from that cycle.

Note that while the timer is locked an event is always in flight, because one
starts at every phase 0. A commit therefore applies at once only while the
timer hunts, when its access comes after the events of an earlier lock have
left the pipeline or when they leave while it waits. The next phase 0 is then
the cycle of the header that confirms the lock.

Shadow writes are refused while ``COMMIT_BUSY`` is 1, so one commit never mixes
two settings. The configuration of event *k* is therefore the shadow content at
the latest ``COMMIT`` access in a cycle at or before its phase 0, or the reset
values if there was none.

Counters
~~~~~~~~

Counters are 32 bits, read-only and saturate at 0xFFFFFFFF. Writing 1 to
``CTRL.CNT_CLEAR`` clears all of them together. A counter that counts in the
same cycle as the clear holds that cycle's increment afterwards, so no
occurrence is lost. Per-event counters (candidate counts, ``FRAMES``,
``FRAMES_DROPPED``) count in the cycle after the event's frame is written or
dropped, which is ``P + 254`` for the event whose phase 0 is ``P``, so a read
in ``P + 254`` does not yet show the event. The ``PUP_`` counters count for
the event's PUPPI frame in the same cycle, and ``CNT_CLEAR`` clears them with
the others by the same rule. The ``JET_`` counters count in the cycle after
the event's jet frame is written or dropped, at ``P + 362``, whether or not
its PUPPI frame was written. The ``TAU_`` counters count in the cycle after
the event's tau frame is written or dropped, at ``P + 379``, in the same way.
Per-link counters count as their beats are received.

Register map
~~~~~~~~~~~~

Configuration registers are marked S (shadow).

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - Offset
     - Name
     - Access
     - Fields (bits: name, reset value)
   * - 0x000
     - ``ID``
     - RO
     - 31:0 0x47504643
   * - 0x004
     - ``VERSION``
     - RO
     - 31:0 0x00010600
   * - 0x008
     - ``CTRL``
     - RW
     - 0: ``CNT_CLEAR``, write 1 clears all counters, reads 0
   * - 0x00C
     - ``COMMIT``
     - RW
     - 0: ``COMMIT``, write 1 to commit, reads 0
   * - 0x010
     - ``STATUS``
     - RO
     - 0: ``LOCKED``, 1 from cycle ``P + 2`` of the phase 0 ``P`` that
       confirms the lock and 0 from ``L + 2`` of the phase 0 ``L`` at which it
       is lost; 1: ``COMMIT_BUSY``; 2: ``COMMIT_PENDING``
   * - 0x014
     - ``EXPECTED_BX``
     - RO
     - 11:0 expected crossing number of the latest started event, that of the
       event at phase 0 ``P`` from cycle ``P + 2``, 0
   * - 0x018
     - ``HIST_CTRL``
     - RW
     - 0: ``SWAP``, write 1 to request a swap of the histogram banks, reads 0
   * - 0x01C
     - ``HIST_WIDTHS``
     - RW
     - 2h+1:2h bin width of histogram h, taken at the next swap, 0x6A01
       (1, 0, 0, 0, 2, 2, 2, 1 for h = 0 to 7)
   * - 0x020
     - ``HIST_STATUS``
     - RO
     - 0: ``PENDING``, a swap waits, 0; 31:16 widths of the frozen bank,
       laid out as ``HIST_WIDTHS``, 0x6A01
   * - 0x024
     - ``HIST_EVENTS``
     - RO
     - 31:0 event count of the frozen bank, 0
   * - 0x040
     - ``REGION_CENTER``
     - S
     - 11:0 ``center_eta`` (signed), 0; 26:16 ``center_phi`` (signed), 0
   * - 0x044
     - ``REGION_CORE``
     - S
     - 8:0 ``core_eta_half``, 172; 24:16 ``core_phi_half``, 80
   * - 0x048
     - ``REGION_HALO``
     - S
     - 8:0 ``halo_eta``, 72; 24:16 ``halo_phi``, 72
   * - 0x04C
     - ``SUPPRESS``
     - S
     - 0: ``chs_enable``, 1; 24:16 ``weight_threshold``, 26
   * - 0x050
     - ``THR_HADRON``
     - S
     - 13:0 output pt threshold, 4
   * - 0x054
     - ``THR_ELECTRON``
     - S
     - 13:0, 4
   * - 0x058
     - ``THR_MUON``
     - S
     - 13:0, 4
   * - 0x05C
     - ``THR_NEUTRAL``
     - S
     - 13:0, 4
   * - 0x060
     - ``THR_PHOTON``
     - S
     - 13:0, 4
   * - 0x064
     - ``BAND_EDGE01``
     - S
     - 10:0 ``band_edge[0]``, 344; 26:16 ``band_edge[1]``, 573
   * - 0x068
     - ``BAND_EDGE2``
     - S
     - 10:0 ``band_edge[2]``, 688
   * - 0x06C
     - ``DZ_CUT01``
     - S
     - 9:0 ``dz_cut[0]``, 8; 25:16 ``dz_cut[1]``, 12
   * - 0x070
     - ``DZ_CUT23``
     - S
     - 9:0 ``dz_cut[2]``, 16; 25:16 ``dz_cut[3]``, 24
   * - 0x074
     - ``HAD_DR2``
     - S
     - 15:0 hadronic link limit on dR squared, 2101
   * - 0x078
     - ``EM_DR2``
     - S
     - 15:0 electromagnetic link limit, 525
   * - 0x07C
     - ``MU_DR2``
     - S
     - 15:0 muon link limit, 132
   * - 0x080
     - ``ELE_TAG``
     - S
     - 3:0 ``ele_quality_min``, 8; 15:8 ``ele_ep_tolerance``, 8
   * - 0x084
     - ``RES_K``
     - S
     - 7:0 ``res_k``, unsigned 4.4, 0x20
   * - 0x088
     - ``PUPPI_R2``
     - S
     - 15:0 ``rmin_sq``, 5; 31:16 ``r0_sq``, 4727
   * - 0x08C
     - ``HALO_CTRL``
     - S
     - 0: ``send_enable``, 0; 1: ``rx_minus_enable``, 0; 2: ``rx_plus_enable``, 0
   * - 0x090 + 4b
     - ``PUPPI_MEDIAN[b]``
     - S
     - 15:0 signed, 1/256 units, 1024, b = 0 to 3
   * - 0x0A0 + 4b
     - ``PUPPI_RMS[b]``
     - S
     - 15:0 unsigned, 1/256 units, 512, b = 0 to 3
   * - 0x0B0
     - ``PUP_SUPPRESS``
     - S
     - 24:16 ``pup_weight_threshold``, 16
   * - 0x0B4
     - ``PUP_THR_HADRON``
     - S
     - 13:0 output pt threshold of the PUPPI stream, 4
   * - 0x0B8
     - ``PUP_THR_ELECTRON``
     - S
     - 13:0, 4
   * - 0x0BC
     - ``PUP_THR_MUON``
     - S
     - 13:0, 4
   * - 0x0C0
     - ``PUP_THR_NEUTRAL``
     - S
     - 13:0, 4
   * - 0x0C4
     - ``PUP_THR_PHOTON``
     - S
     - 13:0, 4
   * - 0x0C8
     - ``JET_SEED``
     - S
     - 13:0 ``seed_threshold``, candidate pt units, 20
   * - 0x0CC
     - ``JET_CONE``
     - S
     - 15:0 ``cone_dr2``, dR squared in (pi/720)^2, 8404
   * - 0x0D0
     - ``JET_HT``
     - S
     - 15:0 ``ht_threshold``, jet pt units, 120; 26:16 ``ht_eta``, 550
   * - 0x0D4
     - ``TAU_SEED``
     - S
     - 13:0 ``seed_threshold``, candidate pt units, 20
   * - 0x0D8
     - ``TAU_CONE``
     - S
     - 15:0 ``signal_dr2``, dR squared in (pi/720)^2, 525; 31:16 ``iso_dr2``, 8404
   * - 0x0DC
     - ``TAU_ISO``
     - S
     - 7:0 ``rel_iso``, 1/256, 64
   * - 0x100 + 4i
     - ``HAD_RES[i]``
     - S
     - 15:0, 16 + 8i, i = 0 to 15
   * - 0x140 + 4i
     - ``EM_RES[i]``
     - S
     - 15:0, 8 + 4i, i = 0 to 15
   * - 0x200 + 0x40n
     - link n counters
     - RO
     - see below, n = 0 to 3
   * - 0x300
     - event counters
     - RO
     - see below
   * - 0x400 + 128h + 4b
     - ``HIST_WINDOW``
     - RO
     - 31:0 bin b of histogram h of the frozen bank, h = 0 to 7, b = 0 to 31
   * - 0x800
     - ``CAPTURE_CTRL``
     - RW
     - 0: ``ARM``, write 1 to arm, reads 0; 1: ``ABORT``, write 1 to abort,
       reads 0; 5:4 ``MODE``, 1
   * - 0x804
     - ``CAPTURE_BX``
     - RW
     - 11:0 crossing number of the crossing match mode, 0
   * - 0x808
     - ``CAPTURE_MASK``
     - RW
     - 19:0 link flags of the error mode, bit 5n + f, 0xFFFFF
   * - 0x80C
     - ``CAPTURE_STATUS``
     - RO
     - 0: ``ARMED``; 1: ``MARKED``; 2: ``DONE``; 3: ``BUSY``; 4: ``ABORTED``;
       5: ``LATE``; 6: ``BANK``; 9:8 ``MODE`` of the latest arm; 15:12
       ``LANDED`` (main, PUPPI, jet, tau); 19:16 ``DROPPED``; 31:20 crossing
       number of the marked event; all 0
   * - 0x810
     - ``PLAYBACK_CTRL``
     - RW
     - 0: ``ENABLE``, 0; 1: ``BANK``, 0; 2: ``REWRITE``, 0
   * - 0x814
     - ``PLAYBACK_BX``
     - RW
     - 11:0 crossing number of the first cadence of an unlocked start, 0
   * - 0x818
     - ``PLAYBACK_STATUS``
     - RO
     - 0: ``ON``; 1: ``SOURCE``; 2: ``BANK`` of the latest played cadence;
       27:16 its crossing number; all 0
   * - 0x820
     - ``SPY_ADDR``
     - RW
     - 0: ``HALF``; 7:1 ``WORD``; 10:8 ``BUFFER``; all 0
   * - 0x824
     - ``SPY_DATA``
     - RW
     - 31:0 the addressed half of a buffer word
   * - 0x828
     - ``SPY_FLAGS``
     - RW
     - 0: ``TAKEN``; 1: ``TUSER``; 2: ``TLAST``; all 0

Per-link counters, at ``0x200 + 0x40n`` plus:

.. list-table::
   :header-rows: 1

   * - Offset
     - Counter
     - Counts
   * - 0x00
     - ``BX_MISMATCH``
     - events with ``bx_mismatch``
   * - 0x04
     - ``TRUNCATED``
     - events with ``truncated``
   * - 0x08
     - ``OVERLONG``
     - events with ``overlong``
   * - 0x0C
     - ``MISSING``
     - events with ``missing``
   * - 0x10
     - ``FRAMING``
     - events with ``framing``
   * - 0x14
     - ``DISCARDED``
     - beats outside any event
   * - 0x18
     - ``ACCEPTED``
     - objects stored in the region (the vertex word is not an object)
   * - 0x1C
     - ``OUTSIDE``
     - objects outside the region
   * - 0x20
     - ``OVERFLOW``
     - extra object beats

Event counters, at ``0x300`` plus:

.. list-table::
   :header-rows: 1

   * - Offset
     - Counter
     - Counts
   * - 0x00
     - ``EVENTS``
     - events started
   * - 0x04
     - ``FRAMES``
     - frames written to the output buffer
   * - 0x08
     - ``FRAMES_DROPPED``
     - frames dropped
   * - 0x0C
     - ``LOCK_LOST``
     - losses of lock
   * - 0x10
     - ``VERTEX_MISSING``
     - events without a vertex word
   * - 0x14
     - ``APB_ERRORS``
     - accesses answered with ``pslverr_o``
   * - 0x18
     - ``CAND_BUILT``
     - sum of built counts
   * - 0x1C
     - ``CAND_SUPPRESSED``
     - sum of suppressed counts
   * - 0x20
     - ``CAND_TRUNCATED``
     - sum of truncated counts
   * - 0x24
     - ``CAND_EMITTED``
     - sum of emitted counts
   * - 0x28
     - ``PUP_FRAMES``
     - PUPPI frames written to their output buffer
   * - 0x2C
     - ``PUP_FRAMES_DROPPED``
     - PUPPI frames dropped
   * - 0x30
     - ``PUP_CAND_EMITTED``
     - sum of the PUPPI stream's emitted counts
   * - 0x34
     - ``PUP_CAND_TRUNCATED``
     - sum of the PUPPI stream's truncated counts
   * - 0x38
     - ``PUP_CAND_SUPPRESSED``
     - sum of the PUPPI stream's suppressed counts
   * - 0x40
     - ``HALO_MINUS_FLAGGED``
     - events with the minus side flagged
   * - 0x44
     - ``HALO_MINUS_STORED``
     - objects of the minus side in a store when their bank is read
   * - 0x48
     - ``HALO_MINUS_DISCARDED``
     - objects of the minus side discarded
   * - 0x4C
     - ``HALO_PLUS_FLAGGED``
     - events with the plus side flagged
   * - 0x50
     - ``HALO_PLUS_STORED``
     - objects of the plus side in a store when their bank is read
   * - 0x54
     - ``HALO_PLUS_DISCARDED``
     - objects of the plus side discarded
   * - 0x58
     - ``HALO_SENT``
     - objects sent on the output group
   * - 0x5C
     - ``HALO_LATE``
     - object beats not sent because they were taken after phase 39
   * - 0x60
     - ``JET_FRAMES``
     - jet frames written to their output buffer
   * - 0x64
     - ``JET_FRAMES_DROPPED``
     - jet frames dropped
   * - 0x68
     - ``JET_JETS``
     - sum of jet counts
   * - 0x6C
     - ``JET_UNCLUSTERED``
     - sum of unclustered counts
   * - 0x70
     - ``JET_LOST_SEEDS``
     - sum of lost-seed counts
   * - 0x74
     - ``TAU_FRAMES``
     - tau frames written to their output buffer
   * - 0x78
     - ``TAU_FRAMES_DROPPED``
     - tau frames dropped
   * - 0x7C
     - ``TAU_TAUS``
     - sum of tau counts
   * - 0x80
     - ``TAU_ISOLATED``
     - sum of isolated tau counts
   * - 0x84
     - ``TAU_LOST_SEEDS``
     - sum of the tau stage's lost-seed counts
   * - 0x88
     - ``CAPTURES``
     - captures that ended with ``DONE``, immediate ones included
   * - 0x8C
     - ``PLAY_CADENCES``
     - played cadences
   * - 0x90 + 4n
     - ``PLAY_DISCARDED[n]``
     - beats transferred on link n in played cycles, n = 0 to 3

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - Counter clear and an increment of that counter
     - The counter holds the increment
   * - ``COMMIT`` access in the phase-0 cycle of an event
     - That event takes the token
   * - ``COMMIT`` access in the cycle before a phase 0, with no event in flight
     - Applied at once. The event at that phase 0 runs with the new values
       without a token
   * - The last event in flight (phase 0 ``P``) leaves while a commit waits
     - Applied at once in cycle ``P + 255``. Both bits read 0 and shadow
       writes are accepted from ``P + 256``. An event at phase 0 ``P + 255``
       runs with the new values without a token
   * - Shadow or ``COMMIT`` write while ``COMMIT_BUSY`` is 1
     - Refused with ``pslverr_o``, counted
   * - Two link errors in one event
     - Both flags set, both counters count
   * - The same flag raised twice in one event
     - Flag set, counter counts once
   * - Headers on several links in one hunting cycle
     - The lowest-numbered link's crossing number is used
   * - Loss of lock while events are in flight
     - Those events finish and send their frames
   * - Frame decision with exactly 48 words waiting
     - The frame is written
   * - Frame decisions of both lanes for one event
     - In the same cycle, each from its own buffer. Each lane's counters
       count its own outcome
   * - Counter clear and the increments of both lanes' decisions
     - Every counter holds its increment
   * - Commit token in an event whose PUPPI frame is dropped
     - ``COMMIT_BUSY`` clears as for a written frame
   * - Backpressure on one lane
     - The other lane's frames, latency and drops are unchanged
   * - A link object and one or two exchange objects for one store in one port
       cycle
     - The link object first, then minus, then plus, by the slot rule of
       Halo exchange, Stores
   * - A link object for a slot that holds an exchange object
     - The link object takes the slot, the exchange object counts as discarded
   * - Exchange objects on both sides in one cycle with one free slot
     - The minus object takes it, the plus object is discarded
   * - Two rises of one side's active bit in cycles ``P`` to ``P + 8``
     - The first decides. The second opens nothing
   * - Active bit of a side rising in cycle ``P + 8`` and falling in ``P + 48``
     - Not flagged. The side closes in ``P + 48``
   * - A candidate in the cones of two seeds
     - It joins the seed made first
   * - A candidate at ``dR2`` exactly ``cone_dr2`` from a seed
     - It is in the cone
   * - A candidate that would be a seventeenth seed
     - Unclustered and counted as a lost seed. Later candidates can still
       join the first 16 jets
   * - Jet frame decision with exactly 20 words waiting
     - The frame is written
   * - PUPPI frame dropped
     - The jet frame of the event is built from the same slots, and decided
       on its own
   * - ``JET_*`` settings written in cycle ``P + 255``, the first cycle in which
       ``COMMIT_BUSY`` of the token's event reads 0
     - The event at ``P`` keeps the settings of its token. The write takes
       effect with the next commit
   * - Counter clear and the increments of a jet frame decision
     - Every counter holds its increment
   * - A slot in the signal cones of two seeds
     - It joins the tau of the seed made first, and counts in the isolation
       of the other one when it lies in that seed's isolation cone
   * - A slot at ``dR2`` exactly ``signal_dr2`` or ``iso_dr2`` from a seed
     - It is in that cone
   * - A charged hadron over the threshold in the signal cone of an earlier
       seed
     - Blocked. It is neither a seed nor a lost seed, and can still join a
       signal
   * - A charged hadron that would be a ninth seed
     - Counted as a lost seed. It lies in no seed's signal cone, so it joins
       no signal, and it counts in the isolation of every tau whose
       isolation cone holds it
   * - ``iso * 256`` exactly ``pt * rel_iso``
     - The tau is isolated
   * - Pass 2 of event *k* and pass 1 of event *k + 1* in one cycle with
       different settings
     - Each pass runs with the settings of its own event
   * - ``TAU_*`` settings written in cycle ``P + 255``, the first cycle in
       which ``COMMIT_BUSY`` of the token's event reads 0
     - The event at ``P`` keeps the settings of its token. The write takes
       effect with the next commit
   * - Tau frame decision with exactly 10 words waiting
     - The frame is written
   * - Counter clear and the increments of a tau frame decision
     - Every counter holds its increment
   * - ``SWAP`` written in cycle ``C`` with an update in flight in ``C + 1``
     - The swap is made in the cycle after that update. The update's event
       lands in the bank that is frozen
   * - ``SWAP`` written while a swap waits (``C' + 1 <= S``)
     - Absorbed. One swap is made
   * - ``SWAP`` written in the cycle ``S`` of a waiting swap
     - A new request, made from ``S + 1`` by the same rule
   * - ``HIST_WIDTHS`` written in the swap cycle ``S``
     - The swap takes the widths held before the write. The new widths wait
       for the next swap
   * - Window read whose access phase starts in the swap cycle ``S``
     - Returns the bin of the bank frozen before the swap. A read starting
       in ``S + 1`` returns the new frozen bank
   * - ``HIST_EVENTS`` or ``HIST_STATUS`` read in the swap cycle ``S``
     - The frozen bank before the swap
   * - ``CTRL.CNT_CLEAR`` and a swap or an update in one cycle
     - Independent. The clear never touches the histograms
   * - A bin or an event count at 0xFFFFFFFF counted again
     - It stays at 0xFFFFFFFF
   * - Window write
     - Refused with ``pslverr_o`` and counted, no wait state
   * - ``SWAP`` or ``HIST_WIDTHS`` written while ``COMMIT_BUSY`` is 1
     - Accepted. Neither is a configuration register
   * - Reset during an update or a waiting swap
     - Both banks empty, bank 0 live, reset widths, nothing waits
   * - Window read whose access phase is under way when ``rst_ni`` rises
     - The read is made from the first cycle after reset and has three wait
       states. It returns zero, because both banks are empty
   * - ``ARM`` in cycle ``C`` and an event at phase 0 ``P``
     - The event carries the armed bit when ``C <= P``
   * - The swap of the event before the first armed one, at phase 19 of the
       first armed event
     - No mark. That event does not carry the armed bit
   * - ``ABORT`` in cycle ``C`` and the mark of the event at ``P``
     - ``C <= P + 67``: no event is marked. ``C >= P + 68``: ``MARKED``
       reads 1, and no word is written after ``C + 1``
   * - ``ARM`` without ``ABORT`` while ``BUSY`` reads 1
     - Refused with ``pslverr_o`` and counted. Mode and status unchanged
   * - ``ARM`` and ``ABORT`` in one write
     - An abort. No error
   * - ``ABORT`` while ``BUSY`` reads 0
     - No effect
   * - Loss of lock after the mark
     - The frames of the marked event land, and the capture ends at
       ``P + 389``
   * - A link buffer read whose third access cycle meets a trace write of the
       same word
     - The read returns the old word
   * - A frame buffer read whose third access cycle meets a frame write of the
       same word
     - The read returns the old word
   * - Link buffer write while ``ARMED`` or ``ON`` reads 1
     - Refused with ``pslverr_o`` and counted
   * - Link buffer read while ``ON`` reads 1 in its setup cycle
     - Refused with ``pslverr_o`` and counted, even when ``ON`` falls to 0 in
       its access cycle
   * - ``PLAYBACK_CTRL`` written in cycle ``W`` and a cadence at phase 0 ``Q``
     - The write applies to that cadence when ``Q >= W + 4``
   * - ``ENABLE`` written while the timer is locked, less than 4 cycles before
       a phase 0
     - Playback starts at the phase 0 after that one
   * - An event mode capture during playback
     - Events are marked and their frames captured. Played cycles leave the
       link buffers as they were
   * - ``CNT_CLEAR`` and an increment of ``CAPTURES``, ``PLAY_CADENCES`` or
       ``PLAY_DISCARDED``
     - The counter holds the increment
   * - Reset during a capture or playback
     - Disarmed, playback off, every status field 0, buffers and flags kept
   * - ``SPY_DATA`` read whose access phase is under way when ``rst_ni`` rises
     - The read is made from the first cycle after reset and has six wait
       states
