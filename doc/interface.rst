Pigeonhole-FH interface specification
=====================================

Pigeonhole-FH takes market-data packets from up to eight redundant line
ports, keeps the first copy of every message sequence of each feed, holds
packets that arrive ahead of sequence, asks host software for missing ones,
and turns every message into one 64-byte normalized record. This document
gives everything you can see at the ports and in the registers. It is the
document the reference model and the tests are written from, and where the
RTL and this document disagree, this document is right.

The block runs on one clock (``clk``, 425 MHz) with one synchronous
active-low reset (``rst_n``). Two builds are shipped from the same RTL.

.. list-table:: Builds
   :header-rows: 1

   * - Parameter
     - Large
     - Small
   * - ``NUM_LINES``
     - 8
     - 2
   * - ``NUM_FEEDS``
     - 4
     - 1
   * - ``NUM_ENGINES``
     - 4
     - 1
   * - ``STORE_KIB`` (reorder store)
     - 256
     - 32
   * - ``STORE_BANKS``
     - 4
     - 2

Ports
-----

All streams follow AXI4-Stream rules. A transfer happens in a cycle where
``tvalid`` and ``tready`` are both high, and a source holds its data stable
from the cycle it raises ``tvalid`` until the transfer. Byte ``k`` of a beat
is ``tdata[8k+7:8k]``, and the first byte of a frame or packet is byte 0 of
its first beat. A source may hold ``tvalid`` low between any two beats of a
frame or packet.

.. list-table:: Top-level ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Core clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_line_tdata``
     - in
     - ``NUM_LINES`` x 64
     - Ethernet frame bytes of each line, without preamble and FCS
   * - ``s_line_tkeep``
     - in
     - ``NUM_LINES`` x 8
     - Valid bytes, contiguous from byte 0, all ones except on the last beat
   * - ``s_line_tlast``
     - in
     - ``NUM_LINES``
     - Last beat of a frame
   * - ``s_line_tuser``
     - in
     - ``NUM_LINES``
     - Frame error, read on the last beat only
   * - ``s_line_tvalid``
     - in
     - ``NUM_LINES``
     - Beat valid
   * - ``s_line_tready``
     - out
     - ``NUM_LINES``
     - High in every cycle outside reset
   * - ``ptp_tod``
     - in
     - 64
     - Time of day, sampled at the first beat of each frame
   * - ``m_rec_tdata``
     - out
     - 512
     - One normalized record per transfer
   * - ``m_rec_tvalid``
     - out
     - 1
     - Record valid
   * - ``m_rec_tready``
     - in
     - 1
     - Backpressure from the record consumer
   * - ``m_req_tdata``
     - out
     - 64
     - Recovery request beats
   * - ``m_req_tlast``
     - out
     - 1
     - Last beat of a request
   * - ``m_req_tvalid``
     - out
     - 1
     - Request beat valid
   * - ``m_req_tready``
     - in
     - 1
     - Backpressure from host software
   * - ``s_rcv_tdata``
     - in
     - 64
     - Recovered packet beats
   * - ``s_rcv_tkeep``
     - in
     - 8
     - Valid bytes, contiguous from byte 0, all ones except on the last beat
   * - ``s_rcv_tlast``
     - in
     - 1
     - Last beat of a recovered packet
   * - ``s_rcv_tuser``
     - in
     - 1
     - Packet error, read on the last beat only
   * - ``s_rcv_tvalid``
     - in
     - 1
     - Beat valid
   * - ``s_rcv_tready``
     - out
     - 1
     - Low while the recovery input cannot take the beat (see `Recovered-packet input`_)
   * - ``s_axil_*``
     - both
     - 18-bit address, 32-bit data
     - AXI4-Lite slave without ``AxPROT``

Line ports are never backpressured. A frame that cannot be taken in whole is
dropped and counted. The recovered-packet input and the record output use
real backpressure, and the request output waits for ``m_req_tready``.

Reset
-----

While ``rst_n`` is low, every ``tready``, ``tvalid``, ``awready``,
``wready``, ``arready``, ``bvalid`` and ``rvalid`` of the block is low. In
the first cycle after ``rst_n`` rises, the line ports, the recovered-packet
input and the AXI4-Lite slave accept transfers.

Each of these outputs is gated with ``rst_n`` at the top level, after its
last register, and is not gated again inside the units. It is therefore low
from the moment ``rst_n`` falls, before the first clock edge of reset.

Reset clears all control state, even when ``rst_n`` is low for a single
cycle. It empties every FIFO and the reorder store, drops every packet and
record in flight, invalidates every match table entry, disables every feed,
sets every register to its reset value and clears the counters. RAM contents
are not reset, so you must load the microcode and the jump tables before you
enable a feed. Records that were not accepted at ``m_rec_tdata`` before
reset are lost.

A packet belongs to the side of the reset on which its first beat was
accepted. A frame or recovered packet whose first beat is accepted in the
first cycle after reset is an ordinary packet.

A line port carries no start-of-frame marker, so after reset the block cannot
tell the rest of a frame cut by the reset from a new frame. The beats that
the line delivers after reset, up to and including the one with ``tlast``,
are taken as a new frame. Its first beat samples ``ptp_tod``, and it goes
through the ingress filter checks in their order like any other frame. It is
therefore counted once on its line, as malformed or dropped according to the
first check it fails. If it passes every check, it is an ordinary packet.
The recovered-packet input takes its first beat after reset as a prefix
beat, so host software must abandon a recovered packet that the reset cut
and start the next one with its prefix beat. A recovery request that was
only partly sent when reset began is abandoned, and host software must
discard its beats.

The counters restart at zero and count only packets whose first beat came
after reset. Nothing of a feed's tracker survives a reset, so when you
enable the feed again the session and ``P`` are set as described under
Session change, and every unit below ``NEXT_SEQ`` is accounted for by
records issued after the reset.

Line input and ingress filter
-----------------------------

Each line frame is parsed as Ethernet II with up to two VLAN tags (type
``0x8100`` or ``0x88A8``), then IPv4, then UDP. The filter keeps a frame only
if it passes every check below. The first failing check decides how the
frame is counted.

.. list-table:: Filter checks, in order
   :header-rows: 1

   * - Check
     - Failing frame is counted as
   * - The frame holds the Ethernet header, its tags and 20 bytes of IPv4 header
     - malformed
   * - The Ethertype after the tags is ``0x0800`` and the IP version is 4
     - dropped
   * - IHL is at least 5 and the frame holds ``IHL * 4`` header bytes
     - malformed
   * - The ones' complement sum of the IPv4 header is ``0xFFFF``
     - malformed
   * - The total length is at least ``IHL * 4 + 8``
     - malformed
   * - MF is clear and the fragment offset is zero
     - dropped
   * - The protocol is 17 (UDP)
     - dropped
   * - The frame holds the 8 bytes of the UDP header
     - malformed
   * - The UDP length is at least 8 and at most the total length less ``IHL * 4``
     - malformed
   * - The match table holds (destination address, destination port)
     - dropped
   * - The line FIFO has room for the whole UDP payload (``UDP length - 8`` bytes)
     - dropped

A frame that ends before its UDP payload is complete, after the packet was
admitted, is cut short there, carries the frame-error flag and is counted as
malformed as well. Bytes after the IPv4 total length (Ethernet padding) are
ignored. The UDP
checksum is not checked. A frame with the frame-error flag on its last beat
that passes the checks is kept, and the flag travels with the packet.

The match table has 64 entries. An entry holds an IPv4 destination address,
a UDP destination port, a feed and a side (A or B). When several valid
entries match, the lowest index wins. The side is reported in status only,
and either line of a feed may carry either side.

A kept frame becomes a packet whose payload is the UDP payload. Its
ingress time is ``ptp_tod`` in the cycle its first beat was accepted. A
packet whose payload is empty is kept and later dropped as malformed.

Each line FIFO holds 4,096 payload bytes and at most 31 packets. A packet
needs ``8 * ceil(payload / 8)`` bytes of it, and is admitted only if that
much is free and fewer than 31 packets are held when its UDP header has been
parsed. The FIFO frees a packet's space
once its last verdict has been carried out.

A stalled record output stops the engines, the framers and then the reading
of the line FIFOs, so a long stall fills them. The line ports are still never
backpressured. A packet that finds no room is dropped at the filter and
counted once, in its line's dropped counter, and not in the line's packets
counter or in any feed counter. The tracker never sees it, so its units are
handled exactly as if the frame had been lost on the line. The other line's
copy fills them if that copy was admitted, and otherwise they form a gap
with the usual timers, requests and records. No record marks the drop
itself.

Recovered-packet input
----------------------

Host software returns recovered packets on ``s_rcv``. Each packet starts
with one prefix beat, whose bits 7:0 give the feed. The remaining bits are
reserved and must be zero. The beats after it hold the packet's UDP payload
exactly as it appeared on a line, application header included, with
``tlast`` and ``tkeep`` on its last beat. The payload must not exceed 2,048
bytes. The ingress time is ``ptp_tod`` in the cycle the prefix beat was
accepted. ``tuser`` on the last beat marks the packet as errored, and an
errored recovered packet is treated like a line frame with the frame-error
flag. A prefix naming a feed that does not exist in the build is dropped
with its packet and counted as malformed on the recovery input.

The input takes a prefix beat only while the recovery FIFO has room for
2,048 payload bytes and one more packet, and then takes every later beat of
the packet at once. After the last beat of a packet, ``s_rcv_tready`` is low
for two cycles, or for three when that beat was the prefix of an existing
feed, before the next prefix beat can be taken.

Recovery requests
-----------------

A recovery request is four 64-bit beats with ``m_req_tlast`` on the last.

.. list-table:: Recovery request
   :header-rows: 1

   * - Beat
     - Contents
   * - 0
     - Bits 63:56 ``0xA5``, bits 55:48 the feed, the rest zero
   * - 1
     - Session ID of the feed, 64 bits (a 32-bit session field is zero-extended)
   * - 2
     - First missing sequence, 64 bits
   * - 3
     - Number of missing sequences

Requests of different feeds may interleave only at request boundaries and
in any order. Requests of one feed leave in the order their gaps expired,
except the request that units given back into a full gap table repeat (see
`End of an emitted packet`_). Each feed queues up to four requests. The
request output takes a request from its queue when it starts to offer it,
so while ``m_req_tready`` is low a feed can hold four requests in its queue
and one more at ``m_req``. A gap that is filled or given up while its
request still waits for room sends no request. A
stalled request output delays recovery. Under publish-through it also
delays the gap record and the drain of a hold deadline, because that
deadline falls due only once the request queue has room (see `Gaps, timers
and policies`_).

Application header
------------------

Every payload starts with an application header of ``HDR_LEN`` bytes,
followed by the messages. Three header fields are described per feed: the
session ID, the sequence number and the message count. Each field has an
offset within the first 64 payload bytes, a width of 32 or 64 bits and a
byte order. The session field can be marked absent, in which case the
session ID is zero. Every field must lie inside the header.

A packet is malformed, and dropped with the malformed counters of its
source and feed incremented, when its payload is shorter than ``HDR_LEN``,
when a 64-bit count exceeds ``2^32 - 1``, or when the count times the feed's
minimum message length exceeds ``payload - HDR_LEN``. A malformed packet
never moves the tracker.

A 32-bit sequence is extended to 64 bits against the feed's next expected
sequence ``P``: the extended value is ``P + d``, where ``d`` is the 32-bit
difference ``seq - P[31:0]`` read as a signed number. The first packet of a
feed's first session is extended against ``FIRST_SEQ`` in the same way, or
zero-extended when ``FIRST_SEEN`` is set. The first packet of a later
session is extended against ``FIRST_SEQ`` when ``FIRST_SEEN`` is clear, and
against ``P`` of the old session when it is set. A 64-bit sequence is used
as it is. All sequence comparisons in this document are serial: ``a``
precedes ``b`` when bit 63 of ``a - b`` is set.

Per-message numbering
  The header sequence is the sequence of the packet's first message, and
  message ``i`` (counting from 0) has sequence ``seq + i``. A packet with a
  count of zero is a heartbeat. It is counted as a packet and discarded, and
  it does not set or change the session.

Per-packet numbering
  The header sequence numbers packets, and each packet is one unit of
  tracking. Every record of the packet carries the packet sequence and the
  message index. A packet with a count of zero still takes its sequence and
  produces no record.

In the rest of this document a *unit* is one message sequence under
per-message numbering and one packet sequence under per-packet numbering.
A packet covers units ``[first, first + n)``, where ``n`` is its count, or 1
under per-packet numbering.

Sequencing
----------

Each feed has a tracker with a next expected unit ``P``, a session, a mode
(direct or held) and a table of up to 16 gaps. The tracker decides the
packets of its feed one at a time.

Decision order
~~~~~~~~~~~~~~

A packet can be decided once its header is complete, that is once the
payload byte ``HDR_LEN - 1`` (or the last byte of a shorter payload) has been
accepted. Packets of one source are decided in the order they arrived, and a
packet is never decided while an earlier packet of the same source is still
undecided. Among sources, a feed's tracker takes packets in the order their
headers completed. When headers of several sources complete in the same
cycle, the lower line index goes first and the recovery input last. The
header of a recovered packet counts as complete only in the cycle its last
beat is accepted at ``s_rcv``, because the block learns the packet's length
there. A line packet whose header completes while a recovered packet of the
same feed is still arriving is therefore decided first.

Each source keeps the verdicts of at most four decided packets that have not
yet been carried out. A head whose source already holds four is decided only
once one of them has been carried out, and until then it holds back only the
later packets of its own source, as a deferred packet does. The recovery
input keeps one such queue for all feeds, so a recovered packet can wait
behind the verdict of another feed's packet that is emitted behind a drain,
for as long as that drain lasts, and the lines of its own feed must not wait
with it. While a head waits for
room in this way, the order between it and packets of other sources whose
headers completed later is free. A header that completed in the same cycle
at a higher line index counts as later here. A test that checks the order of two copies
of one unit must therefore keep the verdict queue of the earlier copy's
source below four entries.

A decision looks at the units the packet covers and accepts the lowest
contiguous run of useful units, that is units that are neither emitted, held
nor inside an abandoned range. A unit that precedes ``P`` and lies in no gap
counts as emitted. A run that fills a gap ends at the end of that
gap, even when useful units follow. If useful units remain beyond the run,
the packet is decided again for the next run, so one packet can contribute
several ranges. Messages outside every accepted range are dropped.

.. list-table:: Verdicts
   :header-rows: 1

   * - Verdict
     - When
     - Effect
   * - Duplicate
     - No useful unit, and the packet's session is current and its end is not due
     - Dropped, duplicates counted
   * - Late
     - No useful unit, and at least one of its units lies in a remembered abandoned range, or the packet belongs to the session closed last or to a session whose end is due
     - Dropped, late counted
   * - Emit
     - In direct mode the run starts at ``P``, or in any mode it starts at the start of the oldest gap that is not published
     - Emitted in cut-through, ``P`` or the gap advances. During a drain a fill of the oldest gap can be stored instead (see `Held mode and the reorder store`_)
   * - Store
     - The run is ahead of ``P``, the feed is held, or the run fills a gap that is not the oldest
     - Held until its run can be emitted in order
   * - Out-of-order emit
     - The run fills part of a published gap
     - Emitted with the out-of-order flag once its last byte has arrived, or stored and drained with that flag during a drain
   * - Defer
     - The run overlaps units of an emitted or drained packet that has not yet ended, and an in-order packet of the feed emitted in cut-through has not yet ended
     - Decided again when that packet ends

An in-order packet emitted in cut-through (an Emit verdict) is the only
kind that is decided before its last byte has arrived, so it is the only
one that can still end short on a frame error. A drained packet, taken from
the reorder store, and an out-of-order emit were complete and free of the
frame-error flag when they were decided. While no in-order cut-through
packet of the feed is in flight, a run is not deferred for overlapping the
others. Their units count as emitted, so a copy that holds nothing else is
a duplicate. This is needed because a held run can take thousands of cycles
to drain at full rate, far longer than a line FIFO can wait. The condition
covers every in-order cut-through packet of the feed in flight, so a copy
is also deferred when the only one in flight was emitted behind the drain.

Outside the deadline and last-byte waits described under `Gaps, timers and
policies`_, a deferred copy is decided again at most 64 cycles after the
packet it waits for has ended. A packet emitted behind a drain starts only
when the drain ahead of it has ended, and fewer than ``DRAIN_THRESHOLD``
blocks were left to drain when it was decided, unless it is a fill that did
not fit in the quota (see `Held mode and the reorder store`_). A copy
deferred behind it therefore waits at most until the records of those
blocks and of the packets in flight that hold its units have left, and then
for at most 64 cycles. Behind a fill that did not fit, the wait can last
for the whole drain.

A packet to be stored or emitted out of order is decided when its last byte
has arrived. If it carries the frame-error flag, it is treated as lost: it
is dropped and nothing about it changes. While it waits for its last byte it
keeps its place in header order, so no packet of the feed whose header
completed after its own is decided, from any source. A deferred packet, in
contrast, holds back only the later packets of its own source. A run that
starts beyond ``P`` opens a gap for the units between ``P`` and the run. The
recovered flag is set on every record of a packet taken from the recovery
input, and the out-of-order flag on every record emitted out of order.

Units are abandoned by every abandoned-gap record and by every gap record
that does not publish its gap. The tracker remembers the ranges named by the
last eight such records of the current session, and a session change clears
them. A copy whose units lie only in older abandoned ranges is therefore
counted as a duplicate.

Held mode and the reorder store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A stored packet occupies ``ceil((32 + payload) / 64)`` blocks of 64 bytes,
and a packet stored as more than one run takes that many for each run.
The store has 4,096 blocks in the large build and 512 in the small one.
Each feed may hold at most ``QUOTA`` blocks. The store keeps one block
ready for each feed's next stored packet, so the sum of the quotas must not
exceed the store less one block per feed. The feed is in direct mode while no gap is open or
requested and nothing is held, and in held mode otherwise. A published gap
does not hold the feed, so units beyond it are emitted in cut-through.

When the oldest gap closes, the held run behind it up to the next gap is
emitted in sequence order. An in-order packet below is one whose run starts
at ``P`` while no gap that is not published is open. Once the blocks left to
drain fall below ``DRAIN_THRESHOLD``, an in-order packet that is decided
before its last byte has arrived is emitted behind the drain, so the feed
returns to cut-through and to direct mode within a few packets. An in-order
packet that has fully arrived when it is decided is stored instead while any
block of the feed is held, unless it does not fit in the quota. This is the
case for a packet that first waited for its last byte to be stored. The
store writer empties it from the line FIFO at 16 bytes a cycle, whereas
behind the drain it would keep its FIFO space until the drain ended, and the
next frames of its line would find no room.

A fill of the oldest gap that is not published, and a fill of a published
gap, follow the same rule while a drain of the feed is under way. A drain
is under way from the step that queues held packets for emission (a store
of an in-order packet or of such a fill, a gap that closes or is declared
with a held run behind it, or the end of a session change) until the last
packet queued by the newest such step has ended, and also while a fill of
a published gap stored by this rule has not yet ended. A packet ends when
the tracker takes its end report (see `End of an emitted packet`_), so a
fill decided while the last records of a drain are still leaving can find
the drain under way or not. During a drain such a fill is handled as
follows:

- A fill that has fully arrived when it is decided and fits in the quota is
  stored and drained in the place where it would have been emitted, with
  the same records and flags. A fill of a published gap is drained alone,
  with the out-of-order flag. A fill to be stored that carries the
  frame-error flag is dropped as lost, as any packet to be stored is.
- A fill that reaches the end of the oldest gap closes that gap at its
  decision, and the held run behind the gap drains right behind the fill.
  A fill that covers only the start of the gap moves the gap's start, as
  an emitted fill does.
- A fill of the oldest gap that is decided before its last byte has
  arrived waits for that byte and is then stored, unless fewer than
  ``DRAIN_THRESHOLD`` blocks of the feed are held, in which case it is
  emitted behind the drain.
- A fill that does not fit in the quota is emitted behind the drain, as the
  verdict table says, and is never dropped for want of room.

Without a drain under way, a fill is emitted as the verdict table says.

A line FIFO carries out its verdicts in order, so a packet emitted behind
the drain also holds back the later packets of its line, stores included,
until the drain has ended and the packet has been read. While the record
output is stalled, that line FIFO therefore fills, and the next frames of
its line are dropped as described under `Line input and ingress filter`_,
even those that lie beyond every gap. Note that a stored fill that closes
the last gap that is not published makes the later packets of the feed
in-order packets from its decision on. The first of them that is decided
before its last byte, with fewer than ``DRAIN_THRESHOLD`` blocks left to
drain, is then emitted behind the drain and holds back its line in this way.

When a store decision leaves fewer than ``HIGH_WATER`` blocks of the
feed's quota free, a quota declaration falls due for the oldest gap that
has held data behind it. The gap gets a gap record of cause quota, and the
held run behind it drains, including the packet whose decision triggered
it when that packet lies behind the gap. The declaration acts as described
under `Waiting declarations`_, so during a drain it can act only when the
drain has ended, while the feed's other packets are decided as if it had
acted already. Each store decision that leaves fewer than ``HIGH_WATER``
blocks free makes a declaration of its own, so while earlier quota
declarations wait, the next one names the oldest gap behind the gaps they
name. If the oldest gap is being filled, the declaration names the
gap behind it, which becomes the oldest when the fill ends. A stored fill that closes the last
unpublished gap of the session leaves no gap to declare. Under the stall policy the declared gap is given up, as at its abandon
deadline, and under publish-through it becomes published. A packet that still does not fit
is dropped and counted as dropped on its feed, and its units stay missing as
if the packet had been lost.

Gaps, timers and policies
~~~~~~~~~~~~~~~~~~~~~~~~~

A gap opens when the packet beyond it is decided. It keeps two deadlines
measured from that decision: the hold deadline after ``HOLD`` cycles (425 to
425,000) and the abandon deadline after ``ABANDON`` cycles, which must be at
least ``HOLD``. A gap that is split by a fill keeps the state and the
deadlines of the gap it came from. A gap whose in-order fill has been
emitted but has not yet ended is marked as being filled. It closes when the
fill ends, so the held run behind it drains only then, and its deadlines
wait until then. The fill ends only after its last byte has been read, so a
fill of a published gap whose header completes at most 64 cycles before
that last byte arrives, or later but before the end, can be decided on
either side of the end. Its records then leave ahead of the held run or
behind it, and both orders are correct. Until the gap closes, its start takes the place of ``P`` when a
unit beyond the highest unit seen is compared, so a unit 2^63 or more past
that start precedes it and counts as emitted. Units given back by a packet that ended short form
a gap with fresh deadlines, except that they keep the deadlines of a gap
they rejoin (see `End of an emitted packet`_).

A deadline acts between 0 and 64 cycles after it falls due. This holds for
the hold and abandon deadlines and for the end of a session change. Under
the stall policy an abandon deadline falls due only once no gap lies in
front of its gap, and under publish-through a hold deadline falls due only
once no unpublished gap lies in front of its gap, because a gap record must
not pass a unit that is still missing. The recovery request of a hold
deadline is sent at the deadline itself, whatever lies in front. An action
that issues a gap record or moves ``P`` past a gap (every action but
a recovery request under the stall policy) may in addition wait until every
packet of the feed that was emitted or queued for draining before the
deadline fell due has ended (see `End of an emitted packet`_), and then acts
within 64 cycles. The abandon deadline of a published gap waits in the same
way while such an action that fell due before it still waits, so that its
abandoned-gap record follows the record of that action. The feed's records are the same as if the deadline had
acted when it fell due, because the packets decided meanwhile follow the
rules under `Waiting declarations`_. Unless it is deferred, waits as
described there, waits for the last byte of a packet to be stored (its own
or one whose header completed earlier), or waits for the give-back of a
packet of the feed that ended short, a decision follows the header
completion of its packet by at most 64 cycles, so a test must keep every
packet at least 128 cycles away from a deadline it wants to race.
Under publish-through a hold deadline also sends its recovery request, so it
falls due only once the request queue of four entries has room. A gap
published early by a quota declaration still sends its request at its own
hold deadline, and always before its abandoned-gap record. Under the stall
policy a gap likewise sends its request before its gap record, so its
abandon deadline falls due only once that request has been queued, and a
host that holds ``m_req_tready`` low also holds back the gap record.

On the hold deadline a recovery request for the gap's units is queued.
What follows depends on the feed's policy.

.. list-table:: Gap policies
   :header-rows: 1

   * - Event
     - Stall
     - Publish-through
   * - Hold deadline
     - Request sent, the feed keeps holding
     - Request sent, gap record (cause hold expiry) emitted, the held run behind the gap drains
   * - Fill before the abandon deadline
     - Emitted in order, or stored during a drain, and the held run drains when the oldest gap closes
     - Emitted with the out-of-order flag once its last byte has arrived, or stored and drained with that flag during a drain
   * - Abandon deadline
     - Gap record (cause abandon) for the units still missing, the held run drains
     - Abandoned-gap record (cause abandon) for each part still missing
   * - Copy after the abandon deadline
     - Dropped as late
     - Dropped as late

A 17th gap first declares the feed's oldest gap with cause gap table full.
A gap that was not yet published gets a gap record that gives its units up,
and a published gap gets an abandoned-gap record. The table entry of the
declared gap is freed once the declaration falls due, without waiting for
its gap record except in the cases listed under `Waiting declarations`_,
and the packet that needs the 17th gap is then decided again. The gap it
opens takes its deadlines from that decision. While the oldest gap is being filled, the
declaration waits for the fill to end. A fill that closes the gap frees its
entry, and then no gap is declared.

Waiting declarations
~~~~~~~~~~~~~~~~~~~~

A declaration is due from the cycle its rule is met: a hold or abandon
deadline falls due, a store decision leaves fewer than ``HIGH_WATER``
blocks free, a packet needs a 17th gap, or a session change ends. A
declaration that issues a gap record or moves ``P`` past a gap acts only
when no emitted unit of the feed is in flight (see `End of an emitted
packet`_). While a drain of the feed is under way, that is when the whole
drain has ended, which can take as long as draining the feed's quota. The
abandoned-gap record that a full gap table or a session end gives a
published oldest gap does not wait, and neither does a quota declaration
that finds no gap left to declare.

Until a due declaration acts, the feed's packets are decided as if it had
acted when it fell due:

- Some declarations give their gap up: a quota declaration under the
  stall policy, an abandon deadline, a full gap table, and the end of a
  session change, which gives up every gap of the old session. The units
  of such a gap count as abandoned from the cycle the declaration falls
  due. A copy whose only useful units lie there is dropped as late at its
  decision, and a packet with other useful units is decided for those. No
  packet fills, splits or closes the gap, and its hold deadline sends no
  request any more.
- While the end of a session change is due, every packet of the old session
  is dropped as late at its decision, as a packet of the session closed
  last is. This includes a copy that holds no useful unit.
- Stores go on. A packet beyond the highest unit seen and a fill of a gap
  that no declaration names are stored as usual. While the abandon deadline
  of a published gap waits behind a declaration, a packet of the current
  session that would be stored waits in header order instead, because as
  if both had acted its records would follow the abandoned-gap record.
- A fill whose records would be placed at its decision (a fill of the
  oldest gap that is not published, or of a published gap) and a fill of
  a gap that the declaration publishes (a hold deadline or a quota
  declaration under publish-through) wait in header order until the
  declaration has acted, because their records must follow the
  declaration's record. The feed's later packets wait with them, so
  during a drain this wait can last until the drain has ended.
- An in-order packet that would be emitted in cut-through or stored to
  drain at once waits in header order. This can happen only while no
  unpublished gap is open, and the declarations that can be due then do
  not wait for the flight window, so it waits at most 64 cycles.
- The packet that needs a 17th gap waits in header order, and the feed's
  later packets with it, until the oldest gap's table entry is freed. The
  entry is freed without waiting for the emitted units in flight, unless
  no other gap of the current session lies behind the oldest gap or the
  gap record of an earlier table-full declaration still waits. In those
  two cases, and while the oldest gap is being filled, the wait can last
  until a drain under way has ended.

A packet of the feed that ends short during the wait gives its units back
in front of the oldest gap, as described under `End of an emitted
packet`_. When the entry of a table-full declaration has already been
freed, the given-back units lie right in front of its gap and join it
instead. They count as abandoned from then on, and its gap record names
them together with the declared gap. Each other declaration that is still
due acts on the gap that its rule names at that time. When that is no
longer the gap it named before, that gap stays open with its deadlines, and
the copies of its units that were dropped as late meanwhile are not taken
back.

End of an emitted packet
~~~~~~~~~~~~~~~~~~~~~~~~

Every emitted or drained packet reports its end to the tracker once, and
the packet ends when the tracker takes that report. A packet whose walk
stops at a framing fault reports its end in the cycle its error record is
placed, unless a frame error record follows that record (see `Message
framing`_). The rest of its bytes are then read and dropped without a
record. Every other packet reports its end when its last byte is read,
together with its frame error or count mismatch record if it has one.

A packet that ends short has ended by the cycle in which its last record is
accepted at ``m_rec_tdata``, and so has a packet whose accepted range
reaches its last message. A packet whose accepted range ends before its last
message can end later, once its last byte has been read, because a frame
error on that byte would still add a record.

A packet that ends before its accepted run is complete (frame error, a
framing error, or a count that disagrees with the lengths) gives the rest
back:

1. Every packet already queued behind it for the same feed, emitted or
   drained, is discarded without records and gives its range back too.
   The tracker marks the end of the discarded stretch with one fence per
   short end, and the given-back reports of discarded packets add none.
   From the short end until the tracker takes the give-back at that
   fence, no packet of the feed is decided.
2. ``P`` returns to the first unit given back.
3. The given-back units are then treated like units that were never seen.
   A copy already waiting (deferred) or arriving later fills them in order,
   otherwise they form a gap of their own, in front of the oldest gap, with
   fresh deadlines. These start when the tracker takes the give-back. That
   happens once the rest of the short packet has been read, which lasts
   until its last byte has arrived for an emitted packet and up to 8 cycles
   a block for a drained one, and then up to 8 cycles for each block of
   the drained packets discarded behind it. If the oldest gap was being
   filled, the units join it instead and take its deadlines, so a gap whose
   fills keep ending short reaches its abandon deadline no later than
   ``ABANDON`` cycles after it first opened. When that gap's hold deadline
   has already passed, it acts at once on the joined gap, so the
   given-back units are requested.

When the gap table already holds 16 entries, counting the gaps of a pending
session, the given-back units cannot form a gap of their own. They join the
oldest gap of the current session that is not published, which keeps its
deadlines and becomes open again. If its hold deadline has already passed,
it falls due again at once, and the recovery request names the joined gap
from the first given-back unit to its end, including units that were
requested before. That request is queued when the tracker takes the
give-back, so it can leave after the requests of gaps that expired later.
Under the stall policy, if the abandon deadline has passed as well, the gap
is given up right after its request, and a copy that waits for the units is
dropped as late. If no gap of the current session is left unpublished, the
units are treated like units never seen. No gap is opened for them until
the next packet beyond them is decided, and that gap is a 17th gap, and a
session change that falls due before then ends without them.

A declaration that issues a gap record, or that moves ``P`` past a gap,
waits until no emitted unit of the feed is still in flight, so a later
give-back never reaches a unit that already has a gap record. The bound
under `Gaps, timers and policies`_ includes this wait, and `Waiting
declarations`_ gives the decisions made during it.

So a frame error on the leading line never publishes a gap when the other
line delivers the units within the hold time, unless a declaration is
waiting when the packet ends short (see `Waiting declarations`_).

A drained packet or an out-of-order emit can still end short through a
framing error. It then gives the rest back like any other packet, and the
packets queued behind it are discarded. A copy of those units that was
decided while only drained packets and out-of-order emits were in flight has
been dropped as a duplicate and is not taken back. The units are filled only
by a copy or a recovered packet that arrives after the give-back, and
otherwise form a gap with the usual request and records. A held packet that
ends short at its drain already has this outcome, because copies of held
units are duplicates from the moment the packet is stored. Both lines
normally carry the same payload, so the other line's copy of a packet with a
framing error fails in the same way.

A fill of the oldest gap that was stored during a drain closed its gap at
its decision, so when it ends short at its drain there is no gap being
filled for the given-back units to join. They, and the units of the held
run discarded behind the fill, form a gap of their own, or join a gap as
described above when the table already holds 16 entries.

Units that an out-of-order emit gives back, and those of an out-of-order
emit discarded behind it (a fill of a published gap stored during a drain
counts as an out-of-order emit here), return to their published gap with fresh
deadlines. The gap sends its recovery request at the new hold deadline and
its abandoned-gap record at the new abandon deadline, and no second gap
record is issued.

When the gap table already holds 16 entries, these units have no entry to
return to. They are then given up at once with an abandoned-gap record of
cause gap table full, whose body names exactly the units that the packet did
not release. Each out-of-order emit discarded behind it gets its own record
in the same way while the table stays full. No recovery request is sent for
these units, and their ranges count as abandoned, so a later copy is dropped
as late. The records are placed when the end of each packet is reported, so
they follow every record of the feed that was placed before, including gap
and abandoned-gap records of deadlines that acted while the packet was in
flight. They come one after another in the order of the packets, and no other
record of the feed is placed between them. Given-back units that find a free entry return to their
published gap as above, so the outcome of each packet depends on the table
count when its end report is taken.

Under per-packet numbering a packet is one unit, so a packet that ends short
after releasing at least one of its messages is not given back, because a
copy would release those messages again. Its remaining messages are lost,
and its error record tells the consumer so. A packet that ends short before
releasing any message is given back like any other unit.

A frame error can only be seen on the last beat. Records of messages that
were complete before the last beat of the frame's payload, that is whose
last byte lies within the first ``16 * floor((payload - 1) / 16)`` payload
bytes, have already been released and stand. An error record with cause
frame error follows them. Its body gives the first unit and the number of
units that were released from the errored frame, so a consumer can treat
them with suspicion. The rest of the packet is given back.

Session change
~~~~~~~~~~~~~~

After a feed is enabled, its first packet that is not a heartbeat sets its
session. ``P`` starts at ``FIRST_SEQ``, or at the first packet's sequence
when ``FIRST_SEEN`` is set, so a lost first packet is an ordinary gap.

A packet with a different session ID starts a session change. The old
session stays open for one ``HOLD`` time: its packets are still accepted and
its gaps keep their timers, while packets of the new session are stored
behind it. At the end of that time, or earlier once nothing of the old
session is missing, the remaining gaps of the old session are declared
with cause session, its held data drains, a session record is emitted and
the new session follows, starting at ``FIRST_SEQ`` or at its first packet's
sequence. From the cycle this end falls due, every packet of the old
session is dropped as late (see `Waiting declarations`_). If a store decision of the new session passes the high-water mark
(see `Held mode and the reorder store`_) while
nothing but the session boundary is left to declare, the old session ends
at once in the same way. A packet of the session closed last is dropped as
late. Only that session is remembered, so a packet of an older session
starts a session change. When the old session ends
early because nothing of it is missing, a loss at its very end on the
leading line is not yet visible, so the lagging line's copy of that unit is
later dropped as late with no gap record.
Only one session change can be pending. A packet of a third session
during it is dropped as late.

While the change is pending, a packet of the new session is decided against
the units of the new session in the same way as in a current session, with
the new session's first unit in place of ``P``. A unit
is held from the decision that stores it, so a copy from the other line whose
units are all held already, or lie before the new session's first unit, is
dropped and counted as a duplicate at its own decision. It takes no store
block, and ``HELD`` counts each held unit of the new session once. A copy
that also covers units not held yet is trimmed to those units and stored,
and a copy that fills a gap of the new session is stored as a fill.

Feed disable and enable
~~~~~~~~~~~~~~~~~~~~~~~

You stop a feed by writing ``FEED_CTRL`` with ``enable`` clear. The stop
takes effect in the cycle in which the write response is valid on
``s_axil_bvalid``, called the disable point below. From that cycle on, the
feed's work is thrown away rather than finished:

* No further record of the feed is taken into the record output. The records
  of the feed that leave after the disable point are the ones already in the
  output register and its skid entry, at most two, and they are the next
  records in the feed's order.
* Every packet the feed holds in the reorder store is discarded without a
  record, whether it waits behind a gap, belongs to a pending session or is
  part of a drain under way. Its blocks return to the free list through the
  store's drain reader at the rate of a normal drain, so ``HELD`` falls to
  zero and ``STORE_FREE`` rises by the same number of blocks.
* Packets committed for emission but not yet framed, and gap, session and
  error records that the tracker has queued, are discarded.
* Every gap is removed with its timers, and no gap or abandoned-gap record
  is issued for it. Recovery requests of the feed that are still queued are
  discarded. A request whose beat 0 is valid on ``m_req_tvalid`` at or before
  the disable point is sent in full, and no other request of the feed starts
  after the disable point.
* A packet of the feed that reaches the tracker while the feed is disabled,
  from a line or from the recovery input, is dropped. It is counted in its
  source's packets counter when it is admitted, as every packet is, and in
  no other counter. The same holds for a packet whose decision the disable
  cuts off, so it is not counted in the feed's packets counter.

Nothing discarded by a disable is counted. The held packets, the discarded
records and the removed gaps add nothing to the duplicates, gaps, late,
dropped or errors counters of the feed or of any source. The counters keep
their values across the disable and a later enable.

Bit 1 of ``STATE`` (``FLUSHING``) reads 1 from the disable point until the
flush is complete, that is until every held block is back on the free list
and no packet, record or request of the feed is left inside the block. From
then on ``HELD``, ``NEXT_SEQ``, ``SESSION`` and the open gap count of
``STATE`` read zero, and bit 0 of ``STATE`` reads 1. With ``m_rec_tready``
held high and no drain of another feed under way, ``FLUSHING`` clears within
8 cycles per block held at the disable point plus 1,000 cycles. The drain
reader is shared by all feeds, so a drain of another feed delays the flush.
A stalled record output can delay it too, because records of the feed that
are already inside the engines must be taken out behind records of other
feeds.

You must wait until ``FLUSHING`` reads 0 before you enable the feed again.
A ``FEED_CTRL`` write that sets ``enable`` while ``FLUSHING`` reads 1 is
refused with SLVERR. A write that leaves a disabled feed disabled starts no
new flush.

When the feed is enabled again it starts fresh, as after reset, except that
its counters keep their values. The session and ``P`` are set again as
described under `Application header`_ and `Session change`_. Nothing of the
earlier enable is remembered, so a copy of an old unit is decided as new
traffic. This holds as well for packets of the feed that were still waiting
in a line FIFO and for recovered packets that host software returns after
the enable. To start from a clean state, stop the feed's traffic and its
recovery before you enable it again.

Message framing
---------------

Messages follow the header back to back. The length of each message comes
from a length field inside the message.

.. list-table:: Length field
   :header-rows: 1

   * - ``LEN_WIDTH``
     - Message length
   * - 0
     - Fixed, ``LEN_ADJUST`` read as unsigned
   * - 1, 2, 3
     - The 1-, 2- or 4-byte field at ``LEN_OFFSET`` in the message, in the feed's length byte order, plus ``LEN_ADJUST`` read as signed

The framer walks every message of the packet from the header on and emits
those inside the accepted range. The walk stops with an error record at the
first of these faults.

.. list-table:: Framing errors
   :header-rows: 1

   * - Fault
     - Cause
     - Effect
   * - The length field or the message extends past the payload
     - length past end
     - Error record, rest of the range given back, next packet
   * - A message length of zero
     - zero length
     - Error record, rest of the range given back, next packet
   * - Fewer messages than the count, or bytes left after the counted messages when the accepted range ends at the last counted message
     - count mismatch
     - Error record, rest of the range given back, next packet
   * - A message longer than 128 bytes
     - oversize
     - Error record for that message only if it lies inside the accepted range, framing continues

An error record found before or inside the accepted range carries the
sequence of the message where the fault was found and the cause in its
index field, and its body gives the first unit and the count of the range
given back. A fault after the accepted range is complete is not reported,
except bytes left after the counted messages. Their error record follows the
record of the last counted message and carries that message's unit, and its
body gives the unit after the range and a count of zero, because nothing is
given back. When the last beat carries the frame-error flag, the frame error
record is emitted in its place. A message shorter than its own length field
(``LEN_OFFSET`` plus the field width) is a length past end, and a computed
length of zero or less is a zero length. The error record of an oversize
message gives that message's unit and a count of zero.

A frame error record carries the first unit that was not released, or the
unit after the range when everything was released. Under per-packet
numbering the counts in these bodies are 0 or 1, because the packet is one
unit.

A zero length is found where its length field lies. When the field lies
before the last beat of the payload, the zero length keeps its own error
record, and under the frame-error flag the frame error record follows it.
A zero length whose field reaches into the last beat gives, under the flag,
only the frame error record. A length past end and a count mismatch count as
found at the end of the payload, so under the frame-error flag they give no
record of their own. This includes a message shorter than its own length
field, which the walk meets earlier. A packet emitted without the
out-of-order flag places the error record of any of these faults at its
last beat, because only that beat tells whether the flag is set. A drained
packet or an out-of-order emit, which cannot carry the flag, places it at
once. A frame cut short at the filter is still framed against its
UDP length, so a message that runs past the cut shows only in the frame
error record.

Under per-packet numbering a packet with a count of zero is not walked and
ends complete with no record, even when bytes follow its header or its last
beat carries the frame-error flag.

Extraction engines
------------------

Each framed message goes to one engine. The engine looks up the message's
protocol slot (the feed's ``SLOT``) and the bank latched when the packet
started, reads the type byte at the slot's ``TYPE_OFFSET``, and starts the
program at the jump table entry for that byte. An invalid entry, or a type
offset at or beyond the message length, gives an error record with cause
unknown type.

Microword
~~~~~~~~~

A microword is 128 bits. Software writes it as four 32-bit words, bits 31:0
first.

.. list-table:: Microword fields
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 17:0, 35:18, 53:36, 71:54
     - extract slot 0 to 3
     - See the slot table
   * - 96:72
     - converter
     - See the converter table
   * - 98:97
     - ``SEQ_OP``
     - 0 next, 1 end of message, 2 branch, 3 jump
   * - 100:99
     - ``COND``
     - Branch: 0 equal, 1 not equal, 2 less than, 3 greater or equal, unsigned. Other ops: bit 99 writes ``IMM`` to the action code
   * - 102:101
     - ``CMP_SLOT``
     - Slot whose value a branch compares
   * - 110:103
     - ``IMM``
     - Compare value, zero-extended, or the action code
   * - 119:111
     - ``TARGET``
     - Branch or jump target within the slot's program
   * - 121:120
     - ``ADV_KIND``
     - 0 none, 1 bytes, 2 fields, 3 converted length
   * - 127:122
     - ``ADV_AMOUNT``
     - Advance amount

.. list-table:: Extract slot, bits relative to the slot
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 5:0
     - ``DEST``
     - Body byte the value is written to, 63 for none
   * - 8:6
     - ``WIDTH``
     - Width in bytes less one
   * - 9
     - ``BIG_ENDIAN``
     - Byte order of a byte-mode field
   * - 10
     - ``SIGN``
     - Sign-extend the value
   * - 11
     - ``FIELD_MODE``
     - 0 byte offset, 1 stop-bit field index
   * - 17:12
     - ``OFFSET``
     - Byte offset or field index from the cursor

.. list-table:: Converter slot, bits relative to bit 72
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 5:0
     - ``DEST``
     - Body byte of the 8-byte result, 63 for none
   * - 10:6
     - ``SCALE``
     - Decimals of a binary or varint source
   * - 15:11
     - ``LEN``
     - ASCII: most characters, 0 meaning 32. Binary: bits 2:0 width less one, bit 3 big-endian, bit 4 signed. Varint: bit 4 signed
   * - 21:16
     - ``OFFSET``
     - Byte offset or field index from the cursor
   * - 22
     - ``FIELD_MODE``
     - 0 byte offset, 1 stop-bit field index
   * - 24:23
     - ``OP``
     - 0 none, 1 ASCII decimal, 2 stop-bit varint, 3 binary

Execution
~~~~~~~~~

The engine runs one microword a cycle. It keeps a byte cursor ``C``, which
is 0 when the message starts, and the program counter within the slot's 512
microwords, which wraps. Every part of a microword reads the message with
the cursor as it stood when the microword started.

Byte mode
  The field is ``WIDTH + 1`` bytes at message byte ``C + OFFSET``, in the
  slot's byte order, zero- or sign-extended to 64 bits.

Field mode
  Stop-bit fields are counted from ``C``: field 0 starts at ``C``, and every
  byte with bit 7 set ends a field. The slot reads field ``OFFSET`` as a
  stop-bit integer: up to 9 bytes of 7 bits each, most significant group
  first, and when ``SIGN`` is set, bit 6 of the first byte is the sign of a
  two's complement number of ``7 * n`` bits.

A slot with ``DEST`` below 40 writes the low ``WIDTH + 1`` bytes of its
value, least significant first, at body byte ``DEST``, and bytes that would
fall beyond body byte 39 are not written. A slot reading past the message
end, or a stop-bit field without a stop bit within 9 bytes, has the value
zero and sets the field-error flag of the record. Its write still happens.
A slot that neither writes (``DEST`` 40 or more) nor is compared by a branch
is ignored and never sets the flag.

The converter finds its source the same way and produces a signed 64-bit
value at 1e-8, ``v * 10^(8 - d)``. A binary source in field mode is read as
bytes of its own width from the first byte of the field, not as a stop-bit
integer. For ASCII, ``d`` is the number of digits after the decimal point.
For binary and varint sources ``d`` is ``SCALE``. When ``d`` exceeds 8 the
value is truncated toward zero. A result outside the signed 64-bit range
saturates to the nearest limit and sets the field-error flag.

An ASCII field has optional leading spaces, an optional ``+`` or ``-``, then
digits with at most one decimal point, 18 digits at most. In byte mode it
ends at the first character that does not fit this form, after ``LEN``
characters or at the message end, and none of these is a fault. In field
mode it is the whole stop-bit field with bit 7 of the last character
cleared, and every character must fit. ``LEN`` is not used in field mode. No
digit, more than 18 digits, or a character that does not fit in field mode
sets the field-error flag with the value zero. The converted length is the
number of characters consumed in byte mode, the number of field bytes in
field mode, the number of varint bytes, or the binary width. A varint or a
field-mode string without a stop bit has a converted length of zero. Every
other fault keeps the length given above. A converter fault sets the
field-error flag even when the converter's ``DEST`` is 40 or more.

The converter's result is written after every slot write of the message,
so it wins where they overlap. Among slots, later microwords win over
earlier ones, and a higher slot number wins within one microword.

A branch compares the value of slot ``CMP_SLOT`` of the same microword with
``IMM``. Next, jump and end may also write ``IMM`` to the record's action
code. After the microword the cursor advances. Bytes add ``ADV_AMOUNT`` to
``C``. Fields move ``C`` to the start of field ``ADV_AMOUNT``, or to the end
of the message when there is no such field. Converted length adds the
converter's length plus ``ADV_AMOUNT``, and this one takes effect one
microword late. The microword right after it still sees the old cursor, and
the converted-length advance is added to that microword's own advance.

A message whose program does not reach an end microword within
``STEP_LIMIT`` microwords gives an error record with cause step limit. The
limit counts every microword that the message runs, its end microword
included. An end microword completes the message after its own slots. A
message that runs while ``STEP_LIMIT`` is written ends under either the old
or the new value.

Microcode banks
~~~~~~~~~~~~~~~

Each protocol slot has two banks of 512 microwords and a 256-entry jump
table each. Software writes the shadow bank, which is the bank that is not
active. A swap makes the shadow bank active for every packet whose first
message is framed after the swap's write response, and messages keep the
bank of their packet. The old bank is busy until its last message has
completed, and a write to a busy bank, or a swap of a slot whose shadow bank
is busy, is refused with SLVERR.

Records
-------

Every record is 64 bytes. Bytes 0 to 23 are the header, and bytes 24 to 63
are the body. Multi-byte fields are little-endian.

.. list-table:: Record header
   :header-rows: 1

   * - Byte
     - Field
     - Meaning
   * - 0
     - kind
     - 0 message, 1 gap, 2 abandoned gap, 3 session, 4 error
   * - 1
     - flags
     - Bit 0 recovered, bit 1 out of order, bit 2 field error, bit 3 frame error
   * - 2
     - feed, source
     - Bits 3:0 feed, bits 7:4 source line, ``0xE`` recovery input, ``0xF`` none
   * - 3
     - slot
     - Bits 2:0 protocol slot of the feed
   * - 4
     - type
     - Message type byte, or 0
   * - 5
     - action
     - Action code written by microcode, or 0
   * - 6, 7
     - index or cause
     - Message index in its packet, or the cause
   * - 8 to 15
     - sequence
     - 64-bit unit
   * - 16 to 23
     - time
     - Ingress time of the packet, or 0

.. list-table:: Record kinds
   :header-rows: 1

   * - Kind
     - Sequence
     - Body
   * - Message
     - The message's unit
     - Written by microcode, zero elsewhere
   * - Gap, abandoned gap
     - First missing unit
     - Bytes 24 to 31 first missing unit, 32 to 39 number of units
   * - Session
     - First unit of the new session
     - Bytes 24 to 31 old session ID, 32 to 39 new session ID
   * - Error
     - Unit of the faulty message
     - Bytes 24 to 31 first unit given back or released, 32 to 39 their number

Gap, abandoned-gap and session records have source ``0xF``, type, action
and time zero. Error records found by the framer carry the packet's source
and time, with type and action zero. Error records found by an engine carry
the message's header with action zero, the field-error flag clear and a
zero body. Only the error record of cause frame error sets the frame-error
flag.

.. list-table:: Causes
   :header-rows: 1

   * - Value
     - Cause
   * - 1
     - Hold expiry
   * - 2
     - Abandon deadline
   * - 3
     - Store quota
   * - 4
     - Gap table full
   * - 5
     - Session change
   * - 16
     - Length past end
   * - 17
     - Zero length
   * - 18
     - Count mismatch
   * - 19
     - Oversize message
   * - 20
     - Unknown type
   * - 21
     - Step limit
   * - 22
     - Frame error

Ordering
~~~~~~~~

The records of one feed leave in the order of the feed's decisions: message
records in unit order within each emitted run, inserted records where the
tracker or the framer placed them. Live units of a feed strictly increase
and each leaves at most once. Out-of-order records and records of a new
session are the only exceptions to increasing order, and they never repeat
a unit. Records of different feeds interleave in any order.

Latency
~~~~~~~

Latency is counted from the cycle the line port accepts the beat holding a
message's last byte to the first cycle its record is valid at
``m_rec_tvalid``, with ``m_rec_tready`` held high and no gap. It must not
exceed 40 cycles in either build at light load, which is one feed carrying
packets of 32-byte messages with at least 64 idle cycles between packets.
At full load (four feeds at 25 Gb/s on both lines with 32-byte messages on
average) the same target applies to packets of uniform 32-byte messages.

Registers
---------

The AXI4-Lite slave accepts one write and one read at a time. A write
address and its data may arrive in either order or together. Accesses must
be 32-bit and aligned. An access to an unmapped address, a write to a read-only
register, a refused write or a read of a write-only window returns SLVERR
(``2``) and changes nothing.
Writes and reads are handled in the order they were accepted on their own
channel, and the block does not order a read against a write that is in
progress on the other channel.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - ``0x00000``
     - ``ID``
     - RO
     - ``0x50464801``
   * - ``0x00004``
     - ``BUILD``
     - RO
     - 3:0 lines, 7:4 feeds, 11:8 engines, 31:16 store KiB
   * - ``0x0000C``
     - ``STEP_LIMIT``
     - RW
     - 7:0 microwords per message, 1 to 255, reset 64
   * - ``0x00010``
     - ``STORE_FREE``
     - RO
     - 12:0 free store blocks
   * - ``0x00020``
     - ``BANK_ACTIVE``
     - RO
     - Bit ``s`` active bank of slot ``s``, reset 0
   * - ``0x00024``
     - ``BANK_BUSY``
     - RO
     - Bit ``s`` shadow bank of slot ``s`` busy
   * - ``0x00028``
     - ``BANK_SWAP``
     - WO
     - Bit ``s`` swaps slot ``s``. Refused whole when any named slot is busy
   * - ``0x00100 + 8s``
     - ``SLOT_CFG``
     - RW
     - 6:0 type byte offset of slot ``s``
   * - ``0x01000 + 16i``
     - ``MATCH_GROUP``
     - RW
     - IPv4 destination address of entry ``i``, staged
   * - ``0x01004 + 16i``
     - ``MATCH_PORT``
     - RW
     - 15:0 UDP destination port, staged
   * - ``0x01008 + 16i``
     - ``MATCH_CTRL``
     - RW
     - 1:0 feed, 8 side B, 31 valid. Writing it commits the whole entry
   * - ``0x02000 + 256f``
     - ``FEED_CTRL``
     - RW
     - 0 enable, 1 publish-through policy, 2 per-packet numbering, 3 first seen
   * - ``+0x04``, ``+0x08``, ``+0x0C``
     - ``HDR_SESSION``, ``HDR_SEQ``, ``HDR_COUNT``
     - RW
     - 5:0 offset, 8 64-bit, 9 big-endian, 10 present (session only, the others are always present)
   * - ``+0x10``
     - ``FRAMING``
     - RW
     - 7:0 ``HDR_LEN``, 14:8 ``LEN_OFFSET``, 17:16 ``LEN_WIDTH``, 18 length big-endian, 31:24 ``LEN_ADJUST``
   * - ``+0x14``
     - ``MSG``
     - RW
     - 7:0 minimum message length, 10:8 ``SLOT``
   * - ``+0x18``
     - ``HOLD``
     - RW
     - 19:0 hold cycles
   * - ``+0x1C``
     - ``ABANDON``
     - RW
     - 23:0 abandon cycles
   * - ``+0x20``
     - ``QUOTA``
     - RW
     - 12:0 blocks, reset an equal share of the store less one block
   * - ``+0x24``
     - ``DRAIN_THRESHOLD``
     - RW
     - 12:0 blocks, reset 32
   * - ``+0x28``
     - ``HIGH_WATER``
     - RW
     - 12:0 blocks, reset 48
   * - ``+0x30``, ``+0x34``
     - ``FIRST_SEQ``
     - RW
     - 64-bit first unit of a session, low word first
   * - ``+0x40``, ``+0x44``
     - ``NEXT_SEQ``
     - RO
     - Lowest unit that is neither committed for emission nor inside a gap record (equal to ``P`` in direct mode). Reading the low word latches the high word
   * - ``+0x48``, ``+0x4C``
     - ``SESSION``
     - RO
     - Current session ID. Reading the low word latches the high word
   * - ``+0x50``
     - ``STATE``
     - RO
     - 0 direct mode, 1 ``FLUSHING``, 12:8 open gaps
   * - ``+0x54``
     - ``HELD``
     - RO
     - 12:0 blocks held by the feed
   * - ``0x04000 + 64s + 8k``
     - source counters
     - RO
     - Counter ``k`` of source ``s`` (lines 0 to 7, recovery input 8), low word then high word
   * - ``0x05000 + 64f + 8k``
     - feed counters
     - RO
     - Counter ``k`` of feed ``f``
   * - ``0x08000 + 1024s + 4t``
     - jump table window
     - WO
     - 9 valid, 8:0 start of type ``t`` in slot ``s``, shadow bank
   * - ``0x10000 + 8192s + 16p + 4w``
     - microcode window
     - WO
     - Word ``w`` of microword ``p`` in slot ``s``, shadow bank. Writing word 3 commits the microword

Byte strobes and address bits 1:0 are ignored. Each match entry stages
its address and port, reads of ``MATCH_GROUP`` and ``MATCH_PORT`` return the
staged words, and a write of ``MATCH_CTRL`` commits the whole entry. A valid
``MATCH_CTRL`` that names a feed the build lacks is refused. Microcode words
0 to 2 go to one staging register shared by every slot and microword, and
word 3 commits the staged words at its own address, so you must write the
four words of a microword in order without another microword in between.

One latch serves every low and high pair (``NEXT_SEQ``, ``SESSION`` and the
counters). Reading a low word latches the high word of the same pair, and a
read of a high word returns the latched value when the last low-word read was
of the same pair, and the live value otherwise.

Registers of a feed, source or slot that does not exist in the build are
unmapped. The feed registers from ``HDR_SESSION`` to ``FIRST_SEQ`` can be
written only while the feed is disabled, and a write while it is enabled is
refused. A ``FEED_CTRL`` write that sets ``enable`` while ``FLUSHING`` reads
1 is refused. Reset values not listed are zero.

Counters
~~~~~~~~

Every counter is 48 bits and counts from reset. Reading the low word
latches the whole value, and the next read of the high word of the same
counter returns the latched upper 16 bits. Events that coincide are all
counted, and a read includes exactly the events up to the cycle its address
is accepted.

.. list-table:: Counters
   :header-rows: 1

   * - ``k``
     - Name
     - Source counter counts
     - Feed counter counts
   * - 0
     - packets
     - Packets admitted to the FIFO
     - Packets whose decision the tracker completed while the feed was enabled, whatever the verdict, malformed ones included
   * - 1
     - duplicates
     - Packets dropped as duplicates
     - Packets dropped as duplicates
   * - 2
     - gaps
     - Not kept (reads 0)
     - Gap and abandoned-gap records
   * - 3
     - recovered
     - Not kept (reads 0)
     - Packets from the recovery input with a useful range
   * - 4
     - late
     - Packets dropped as late
     - Packets dropped as late
   * - 5
     - dropped
     - Frames dropped at the filter, other than malformed
     - Packets dropped for lack of store room
   * - 6
     - malformed
     - Frames dropped as malformed, and packets dropped as malformed by the tracker
     - Packets dropped as malformed by the tracker
   * - 7
     - errors
     - Not kept (reads 0)
     - Error records

Concurrent requests
-------------------

.. list-table:: Outcomes where requests meet
   :header-rows: 1

   * - Requests
     - Outcome
   * - Counter read and increment in the same cycle
     - The latched value includes exactly the increments before the read. No increment is lost
   * - Match entry commit and a lookup in the same cycle
     - The lookup sees the whole old or the whole new entry. Lookups of frames that start after the write response see the new entry
   * - Microcode or jump table write and a fetch
     - The write takes one fetch cycle from each engine. Fetches from the active bank are never affected
   * - Bank swap and a packet start
     - Packets whose first message is framed after the swap's write response use the new bank. For a packet starting during the swap's write, the order is free, but all its messages use one bank
   * - Feed register write and traffic
     - Refused while the feed is enabled
   * - ``SLOT_CFG`` write and traffic
     - Not refused, and the outcome for messages of the slot is not defined. You must write ``SLOT_CFG`` only while every feed that uses the slot is disabled
   * - Feed disable and traffic
     - The feed stops at the write response. At most two records of the feed leave after it, as described under `Feed disable and enable`_
   * - Reset and traffic
     - Everything in flight is lost, as described under Reset
   * - Both lines present one unit in the same cycle
     - The lower line index wins, the other copy is a duplicate

Operating envelope
------------------

An equal quota in the large build (1,023 blocks) holds about 20 us of one
feed at 25 Gb/s in 1,500-byte packets. The skew between the two lines of a
feed, plus the hold time, must stay inside that for loss to be repaired
without forced gap records. With one message per packet, a feed can have
more than 16 gaps open under heavy loss, and the 17th gap then declares the
oldest as described above.
