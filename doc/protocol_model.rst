Protocol models
===============

The line arbitration, the gaps, recovery and the held list form the
block's ordering and replay protocol. Two Murphi models check it at the
smallest sizes where requests collide. You run them with ``make model``,
which needs the Debian package ``rumur`` and compiles each generated
verifier with ``-O2 -mcx16``. They are not part of CI. Once compiled, the
message model finishes in about 2 seconds and the pipeline model in about
20.

.. list-table:: Models
   :header-rows: 1

   * - Model
     - Scope
     - States (``make model``)
   * - ``model/pfh_messages.m``
     - One feed, line A with one unit a packet, line B with two, the
       recovery input, both policies, two gap entries, a store of four
       blocks with a high-water margin of one, a 16-value sequence space
       that wraps, and a session change with packets parked behind the
       boundary. Lines and the recovery server may lose any packet, and a
       packet of line B or of the recovery input may end short. Hold,
       abandon and session deadlines fire at any time.
     - 20,643
   * - ``model/pfh_pipeline.m``
     - Two lines of two-unit packets with FIFOs read in order, decisions of
       line heads only, one decision or end report per tracker slot, a
       command queue of four of which decisions and deadlines leave two
       entries to end reports, a framer that emits one unit a step
       concurrently with the tracker, a frame error on one packet, copies
       deferred while a cut-through packet is in flight, end reports with
       give-back behind a fence, one gap with the
       being-filled mark, a give-up that waits until no emitted unit is in
       flight, drains of the held run that report the end of every unit
       and leave the queue after the last, and heads decided in header
       order with verdict queues that fill and empty at any time.
     - 921,400

Both models check that a unit leaves at most once, that live units leave in
increasing order, and that every unit below the tracker's tail is emitted,
committed, held, in an unresolved gap or in exactly one gap record. The
message model also checks that held plus free blocks equal the total,
that no held data is left when everything is resolved, that a unit named by
a gap record is later emitted, still in a gap or named by an abandoned-gap
record, and that a pending session holds each unit once. The pipeline model
also checks that a gap record is issued only when no line delivered a good
copy, because the hold time covers the line skew. A dropped packet leaves
its FIFO only once its tail has arrived, so a copy dropped at its header
still counts as delivered. A state from which no
rule leads anywhere counts as a deadlock, and both models restart once all
traffic is resolved.

Findings
--------

Each finding below was a counterexample of a first version of a model. The
specification carries the resulting rule, and the test plan lists the
directed test that repeats it at the top level.

.. list-table:: Counterexamples
   :header-rows: 1

   * - Counterexample
     - Rule taken into the specification
   * - A store decision reaches the high-water mark, the oldest gap is
       declared and drains, but the packet just stored lies beyond the drain
       end and stays held with no gap in front of it.
     - The tail moves before the declaration, so the drain includes the
       triggering packet.
   * - Under publish-through, a packet arrives in order behind a published
       gap and is stored, and nothing ever drains it.
     - A published gap does not hold the feed. Units beyond it are emitted
       in cut-through.
   * - A recovered unit splits a published gap, the upper part starts over
       as an open gap, and its hold deadline issues a second gap record.
     - A split gap keeps the state and the deadlines of its parent.
   * - Under publish-through, a copy fills the oldest open gap behind an
       older published gap, is stored instead of emitted, and is never
       drained.
     - The in-order fill rule applies to the oldest gap that is not
       published.
   * - The given-back report of a discarded packet is taken as a new short
       end. No fence is pushed for the real short end, the framer keeps
       discarding, and the other line's good copy ends in a gap record.
     - The tracker pushes one fence per short end and none for given-back
       reports of discarded packets.
   * - A drain of several packets stays at the head of the command queue
       until its last packet ends, and packets emitted behind it fill the
       queue. The end report of the drain's first packet then waits for
       the room a decision needs, and the framer waits for the report.
     - An end report needs room only when it pushes a fence or a drain.
       Decisions and declarations leave two entries free for such reports.
   * - Under publish-through, a recovered unit splits a published gap, which
       fills the table, and the packet ends short. Its unit had no table
       entry to return to and left with no record, and a later copy was
       dropped as a duplicate.
     - With a full table the units are given up at once with an
       abandoned-gap record of cause gap table full, and a later copy is
       late.
   * - During a session change, the other line's copy of a unit that the
       new session already held was kept as well, so the unit was held
       twice until the change completed.
     - A copy of a held unit of the pending session is a duplicate at its
       own decision, and only its units not held yet are stored.
   * - With a command queue of three, a decision waits for an empty queue,
       so no decision meets an emitted packet in flight and a copy that is
       never deferred goes unreported.
     - None. The queue holds four, so that a decision can meet one command
       in flight.

Planted faults
--------------

To show that the checks can fail, each model was run on copies with one
deliberate fault. These copies are not kept. In the message model, filling a
non-oldest gap in order, a split gap that restarts as open, a published gap
that holds the feed, a run ahead of the tail that opens no gap, and
dropping the emitted check of a useful unit were each reported. In the
pipeline model, dropping instead of deferring a copy, a missing fence,
deciding a packet behind a deferred head (the line FIFO deadlock), a gap
without the being-filled mark and an end report that waits for the room of
a decision were each reported. A copy of the message model that drops the
abandoned-gap record of a give-back into a full table, and one that parks a
whole copy of a pending session's packet, were each reported. Letting a
deferred head hold back the other line in the pipeline model was not
reported, because no reachable state of the model loses progress through
it.

What the models leave out
-------------------------

Drained packets never end short in the pipeline model, because framing is
out of scope, and its rules never queue a drain behind a cut-through packet
still in flight. The model therefore shows that dropping copies of drained
units loses nothing in the cases it reaches, but it does not exercise the
give-back of a drained packet.

The pipeline model returns a feed to cut-through only once nothing is held,
so it never emits a packet behind a drain under ``DRAIN_THRESHOLD``. Copies
deferred behind such a packet, and the rule that stores an in-order packet
that has fully arrived while blocks are held, are exercised only by the
top-level skew and drain tests.

A packet that ends short in the message model releases none of its units,
and only an out-of-order emit returns them, because any other short packet
leaves its units as if it had been lost. The pipeline model has no recovery
input, so the 12-cycle hold of a recovered head is checked only by the
assertion ``a_line_lag`` in simulation. Its verdict queues fill and empty
independently of the framer, so it does not show how long a head waits for
room.

The models use unit indices and a 16-value sequence space, so the 64-bit
extension of 32-bit sequences is not modeled. Message framing, the engines,
records other than gap records, counters and the record sequencer are out
of scope. The pipeline model lets each unit of a drain stand for one stored
packet, so a run of several packets fits in four units. The message model treats a decision and its output as one atomic
step, and the pipeline model has one gap entry, the stall policy only, no
recovery input and no session change. Timers are nondeterministic, so the
models say nothing about latency. Quota declaration only affects how long
data waits, so the models check that it loses nothing but not that it
happens. Block counts are one block a unit.
