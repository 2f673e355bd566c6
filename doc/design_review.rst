Design review
=============

The architecture was reviewed before design work by reviewers who had no
part in it and worked concrete cases through it. A second set of cases came
from a later reading of the plan, and the protocol models added their own
(see the protocol model document). Each row gives the failing case, its
severity, the fix or the reason for none, and the test or run that covers
it. Where a test is not written yet, the README lists it among the known
issues.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Stall policy, both lines lose a range, recovery outlasts the quota
       fill time. The next store decision waited for blocks while holding
       the decision slot, so recovery and the abandon deadline never ran
       and the shared recovery FIFO blocked every feed.
     - Critical
     - No decision waits for blocks. A head-gap fill is emitted without
       blocks, nearing the quota declares the oldest gap with held data in
       any state, and a packet that still does not fit is dropped and
       counted.
     - ``model/pfh_messages.m`` (quota) and the top-level test
       ``over_quota_stall``. Another feed's recovery during the stall is
       not exercised yet.
   * - A header claims 0x7FFFFFFF messages and holds 10, on both lines. The
       pointer jumped past 2^31 and every later packet was a duplicate.
     - Critical
     - A count that cannot fit the payload at the feed's minimum message
       length is malformed. Copies overlapping an emitted packet in flight
       are deferred, and a short end gives the rest back.
     - Top-level test ``malformed``.
   * - Session change: the lagging line's old-session packet was dropped
       as previous session, a lost first packet of the new session put the
       other line's copy below the pointer, and an old gap was declared
       although the other line's copy was due.
     - Critical
     - The old session stays open for one hold time behind a boundary
       entry while the new session's packets are held. The new session
       starts at the configured first sequence, or at the first packet seen
       if so configured.
     - ``model/pfh_messages.m`` (session change) and the top-level test
       ``session_change``. Cases A, B and C one by one, and the change
       with packets held under both policies, are not written yet.
   * - Direct mode, A's 100 to 109 emitted, B's copy dropped as a duplicate,
       then A's last beat carries the frame error. In held mode a stored
       copy with the flag lost all ten messages.
     - Major
     - A packet to be stored is decided at its tail, so a bad frame is
       never stored. Copies of an emitted packet in flight are deferred,
       and a short end gives the rest back behind a fence.
     - ``model/pfh_pipeline.m`` and the top-level test
       ``frame_error_leading`` (direct mode). The held-mode case is not
       written yet.
   * - A packs two messages a packet and loses 102 to 103 and 106 to 107,
       B delivers 100 to 109. Only 102 to 103 was accepted.
     - Major
     - A packet is decided once per useful range, and its FIFO keeps it and
       is read once per decision.
     - ``model/pfh_messages.m`` (line B packs two units) and the top-level
       test ``two_ranges``.
   * - After one gap each stored packet is handed back only after its copy
       and drain while the next is already appended, so the feed never
       leaves held mode and every message misses the latency budget.
     - Critical
     - The feed is held only while a gap is open or requested or the run
       left exceeds a threshold. Below it the tracker fixes the drain's end
       and emits in-order packets behind the drain.
     - Top-level test ``return_to_direct``.
   * - A 32-byte stop-bit message with six integers and an ASCII price took
       seven microwords, 0.57 messages a cycle against 0.87 needed.
     - Critical
     - Stop-bit boundaries are marked on load, extract slots address
       fields, and the byte-cursor loop is off the field path. Each team
       format must average at most three microwords for a 32-byte message.
     - Engine unit testbench (``performance``: 3.0 cycles a message for
       three microwords) and the top-level tests ``stopbit_pair``,
       ``le32_pair`` and ``in_order`` for the three team formats. The
       full-load throughput test per format is not written yet.
   * - At full load a feed catching up at 16 bytes a cycle offered 1.15
       records a cycle in all, and other feeds' latency reached about 49
       cycles.
     - Major
     - Dispatch serves direct-mode feeds without backlog first, and
       catch-up and drains use the capacity left over.
     - Top-level test ``catch_up`` (large build): the other feeds' worst
       latency while one feed catches up after a loss.
   * - Packets of 30 messages of 16 bytes then 15 of 64 bytes average 32
       bytes but offer 1.5 records a cycle for about 65 cycles on three
       feeds, and latency reaches about 62 cycles.
     - Major
     - None in the design, because the output width is fixed by the
       requirements. The specification states the traffic mixes the
       latency target is measured with, and any miss is listed with its
       figure.
     - Top-level tests ``latency`` (light load) and ``full_load_latency``
       (uniform 32-byte messages on every feed), both builds. The mixes of
       16-byte and 64-byte messages are not written yet.
   * - An equal quota holds about 20 us of one feed in 1,500-byte packets,
       so longer skew forces gap records, and with one message a packet a
       17th gap occurs under heavy loss.
     - Minor
     - None beyond stating the envelope in the specification.
     - Top-level tests ``loss_skew`` inside the envelope and
       ``gap_table_stall`` and ``gap_table_publish`` for the 17th gap. The
       skew at and past the envelope edge is not written yet.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A deferred copy B1 heads line B's FIFO while B2 behind it is decided
       and emitted. After A1's short end B1 becomes an emit queued behind
       B2, the scheduler waits for B2 at the head of line B, and the feed
       stops.
     - Critical
     - Packets of one source are decided in FIFO order, and a packet is
       never decided while an earlier packet of the same source is
       undecided.
     - ``model/pfh_pipeline.m`` (planted fault reported as the head
       mismatch) and the top-level test ``defer_head``.
   * - One shared inserted-record queue lets a drained feed's gap record
       block another feed's error record, whose feed then blocks every
       engine output queue.
     - Critical
     - The record sequencer keeps one inserted-record queue per feed.
     - Top-level tests ``inserted_backpressure``, ``backpressure`` and
       ``overload`` (several feeds with output backpressure). The exact
       burst of the case is not written yet.
   * - A frame error on a packet behind which the next packet was already
       accepted published a gap although line B delivered the message in
       time.
     - Major
     - A short end discards every packet queued behind it up to a fence,
       returns the pointer to the first unit given back, and lets a later
       copy fill it in order or opens an ordinary gap with fresh timers.
     - ``model/pfh_pipeline.m`` (no gap record while a line delivered the
       unit) and the top-level test ``frame_error_leading``.
   * - A new session with a long hold time and a full quota dropped healthy
       traffic for the rest of the hold time.
     - Major
     - When the new session's data reaches the high-water mark and only the
       session boundary is left to declare, the old session ends at once.
     - Top-level tests ``session_change`` (short hold time) and
       ``session_high_water`` (long hold time with a small quota).
   * - Records released from an errored frame leave with no sign of the
       error, and the other line's good copy is dropped.
     - Major
     - An error record with cause frame error follows the released
       records and gives the first unit and the number released.
     - Top-level test ``frame_error_leading``.
   * - A price with more than eight decimals needs a factor below one,
       which an integer multiplier cannot apply, and the rounding was not
       stated.
     - Major
     - Values with more than eight decimals are truncated toward zero,
       implemented with an exact reciprocal multiply or by dropping digits
       during ASCII accumulation, never a divide.
     - Engine unit testbench (``ascii`` with more than eight decimals and
       ``binary`` with a scale above 8).

Findings from testing
---------------------

These faults were found by the top-level tests and the random formats after
the block was whole. The changes they brought to the sequencing core were
checked again in the pipeline model.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A drain of several packets holds the head of the scheduler until its
       last packet ends, while in-order packets emitted behind it fill the
       tracker's command queue. The tracker then refuses end reports for
       lack of room, the framer waits for its report, and the feed stops
       with units below ``NEXT_SEQ`` neither emitted nor declared.
     - Critical
     - The command queue holds eight entries, decisions and deadline
       actions leave two of them to end reports, and a report that pushes
       nothing is always taken.
     - ``model/pfh_pipeline.m`` (drains that report every packet), the
       bound assertion ``a_end_taken``, and the top-level tests
       ``loss_skew`` and ``overload``.
   * - A declaration waits until no emitted unit is in flight, so behind a
       long drain a deadline acted far later than 64 cycles, and a fill
       that kept ending short restarted its gap's abandon time.
     - Major
     - The specification bounds every deadline. While a declaration is
       due the tracker emits nothing new for the feed, and a fill that ends
       short rejoins its gap with the gap's deadlines.
     - The bound assertion ``a_declare_bound`` and the top-level tests
       ``drain_deadline`` and ``short_fills``.
   * - Every instance that received a shared interface through an output
       modport drove the whole array, so synthesis of the top saw 1,938
       nets with conflicting drivers and removed most of the logic.
     - Major
     - Each instance drives a link interface of its own, gathered in the
       top, and ``make elab`` checks every module with the hierarchy kept
       and fails on a conflicting driver.
     - ``make elab`` (fails on the old structure) and ``make synth`` with
       its per-instance netlist check.
   * - A count smaller than the packet's messages went unreported when the
       accepted range ended at the last counted message.
     - Major
     - Bytes left after the last counted message give an error record of
       cause count mismatch.
     - Top-level test ``malformed``.
   * - A per-packet unit with count 0 and no message gave a count-mismatch
       error record and was given back, so the other line's copy gave the
       same record.
     - Major
     - An empty unit ends complete with no record.
     - Top-level test ``random_formats``.
   * - Every in-order packet stored behind a long drain queued a drain
       command of its own, which filled the command queues while the drain
       was limited by the output, so decisions stopped for up to 2,000
       cycles and the line FIFOs dropped frames at full line rate.
     - Major
     - An in-order store extends the newest queued drain instead of
       queueing its own.
     - Top-level tests ``skew_loss_edge`` and ``store_envelope`` (large),
       which no longer stop deciding but still fail on one dropped frame
       and on one counter.
   * - A lagging line whose packet was deferred behind a long drain filled
       its 16-entry descriptor queue and dropped frames while its FIFO still
       had room.
     - Major
     - The descriptor queue holds 32 entries, and the FIFO admits at most
       31 packets, as the specification states.
     - Top-level test ``start_gap``.
   * - The lagging copy of an in-order packet stored by the other line is
       deferred until that packet drains and ends, about 2,700 cycles at
       full rate, against about 350 cycles of line FIFO slack.
     - Major
     - A copy is deferred only while an in-order cut-through packet of its
       feed is in flight, as only that kind is decided before its frame is
       checked. Units of drained packets count as emitted, so the copy is a
       duplicate. The tracker keeps the end of the newest such packet in a
       register and compares it with the flight window in the compare
       stage.
     - Top-level test ``skew_loss_none`` (large), which no longer drops a
       frame, the bound assertion ``a_duplicate_drained_only`` and
       ``model/pfh_pipeline.m``.
   * - Under publish-through a recovered packet that fills the published
       gap is emitted at its header, queued behind the drain of the held
       run, and with the rule above still defers every copy of a packet
       stored after it for up to 1,200 cycles. Line 5 of
       ``skew_loss_none`` then dropped 7 frames.
     - Major
     - An out-of-order emit is decided once its last byte has arrived, and
       a frame error makes it a lost packet, as for a store. It never
       defers a copy.
     - Top-level tests ``skew_loss_none`` (large) and
       ``recovery_publish``.
   * - A drained packet or an out-of-order emit ends short in a framing
       error after the copies of its units, and of the packets queued
       behind it, were dropped as duplicates.
     - Minor
     - None. The units form a gap with its request and records, the
       outcome a held packet that ends short at its drain already has. The
       other line's copy of the same packet carries the same fault.
     - Top-level tests ``drained_framing`` and ``drained_framing_packet``
       (both builds). The pipeline model has no framing faults.
   * - Publish-through, units lost on both lines and published. Line A's
       late copy is emitted out of order and ends short in a framing error
       at its third message, and line B's good copy follows. The end
       report of an out-of-order emit lay outside the in-order flight
       window, so the unreleased units were not given back. B's copy was
       dropped as a duplicate, and units that nothing refilled got no
       request and no abandoned-gap record.
     - Major
     - The unreleased units go back into the gap table as a published gap
       with fresh deadlines, and a request-owed bit sends their recovery
       request at the new hold deadline. With the table full (16 entries)
       they are still lost, which the specification does not cover.
     - Top-level test ``ooo_framing`` (both builds).
   * - A recovered packet's last beat is accepted a few cycles after a line
       header of the same feed completes. A line head reaches the tracker
       several cycles after its completion stamp, while the recovery
       decoder shows its head in the cycle it stamps it, so the recovered
       run was decided first, against header order.
     - Minor
     - The specification takes a recovered header as complete at its last
       beat. The tracker holds a recovered head back for 12 cycles after its
       stamp, so a line header that completed first is seen first, and
       every younger head waits behind it meanwhile. Without that second
       rule a younger line packet overtook the waiting recovered head, which
       the checker's ``a_header_order`` assertion caught in eight tests. No
       assertion checks that 12 cycles cover the line path.
     - Top-level tests ``recovered_tail_order``, ``ooo_header_order`` and
       ``loss_random`` (both builds).
   * - A feed catching up after a gap gets only the output capacity left by
       the other feeds. An in-order packet that waited for its last byte as
       a store was emitted behind the drain once the held run fell below
       ``DRAIN_THRESHOLD``, with its whole frame already in the FIFO. It
       and the next packet kept 2,792 bytes of the leading line's FIFO
       until the drain ended, and the frame after them found no room.
     - Major
     - While any block of the feed is held, an in-order packet that has
       fully arrived when it is decided is stored, so the store writer
       empties it from the FIFO at 16 bytes a cycle. Only a packet decided
       before its last byte is emitted behind the drain.
     - Top-level test ``skew_loss_edge`` (large), which no longer drops a
       frame.
   * - Stall policy with the lagging line a quarter past the quota fill
       time. Quota declarations give up two ranges before the lagging
       copy of the first arrives, and the tracker kept only the newest
       abandoned range, so that copy was counted as a duplicate instead of
       late.
     - Minor
     - The tracker keeps the last eight abandoned ranges of the session in
       registers and compares each with the packet. The specification
       states the bound and that a copy whose units lie only in older
       ranges is a duplicate.
     - Top-level test ``store_envelope`` (large).
   * - Per-packet numbering, the leading line's packet ahead of
       ``NEXT_SEQ`` waits for its last byte, which carries the frame-error
       flag, while the lagging line's copy of the missing packet arrives.
       The tracker decided that younger copy first, so at its tail the
       errored packet was at ``NEXT_SEQ``, was emitted, and lost every
       message after its first beats although the other line held a good
       copy.
     - Major
     - A packet waiting for its tail holds back every head of the feed
       whose header completed after its own, so it is still ahead at its
       tail and is dropped as lost. The specification states the rule.
     - Random-format case 188 (small) and the bound assertion
       ``a_tail_wait_order``.
   * - No skew, a deferred duplicate on one line is decided again and
       popped while both lines hold the next packet. For four cycles after
       a pop the popped source is not eligible, so the other line's
       younger copy was taken first.
     - Minor
     - For the two cycles in which the age matrix still holds the popped
       head, a head is held back behind the packet behind it when that
       packet's header was complete at the commit and it is older.
       Otherwise the popped head is the bound, and it holds back only heads
       stamped strictly later, as a source's next head is stamped strictly
       after the popped one.
     - Top-level test ``skew_loss_none`` (large), which passes.
   * - Full line rate, both lines in step. Every copy on line B is deferred
       behind line A's packet and decided again when it ends, ahead of line
       A's next packet. With the hold-back above at four cycles and on ties,
       the next packet waited up to 12 cycles for its decision, and the
       worst record took 39 cycles against the target of 40.
     - Minor
     - The hold-back lasts two cycles and uses the age of the packet behind
       the popped head, which every decoder now shows, and a deferred copy
       is released to the pick in the end report's commit. The worst record
       takes 35 cycles.
     - Top-level test ``full_rate`` (large), which measures it, and the
       bound assertion ``a_header_order``, which fails ``loss_skew``
       (large) when the hold-back behind the packet behind a popped head is
       left out.
   * - Both lines deliver the same packet with different beat pacing. The
       decoder stamped a header when the realigned payload beat holding
       its last byte reached the FIFO, which is one port beat late when
       that byte lies in the low part of the beat, so the lines were
       ordered differently from the port.
     - Minor
     - The realigner passes the port cycles of both beats that a payload
       beat was cut from, and the decoder stamps the cycle of the beat that
       held the last header byte.
     - Top-level test ``skew_loss_none`` (large), which passes.
   * - A deferred copy turns eligible again in the cycle its emitted packet
       ends, while the registered pick of the other line's younger head
       starts. The younger head was decided first, ahead of the deferred
       copy and of the packet behind it.
     - Minor
     - A registered pick does not start while an eligible head is older
       than it, so the next cycle picks the older head.
     - Top-level test ``skew_loss_none`` (large), which passes.
   * - A feed is disabled in held mode while a drain of its held run is
       under way and the record output is stalled. The drain went on, 131
       records of the feed left after the disable, and blocks stayed held
       once the feed was idle, so the store could not be given back.
     - Major
     - The specification defines the disable point at the write response.
       From then on the feed's held packets drain through the store's
       reader with no record, its queued commands, records and requests
       are discarded uncounted, and ``FLUSHING`` in ``STATE`` reads 1 until
       the feed holds nothing. An enable is refused while it reads 1.
     - Top-level test ``feed_disable`` (both builds).

Record sequencer queue depths
-----------------------------

Each engine result queue of the record sequencer keeps three entries and each
inserted-record queue two, down from four, to bring the unit within its cell
budget. The change was reviewed before it was built, with this finding.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A result queue of depth 3 after three pushes without a pop holds
       equal pointers and a count of 3. The proof wrapper read entries and
       checked pointers modulo 4, so its invariant failed in the base case,
       and at depth 2 it read an entry past the end of the queue.
     - Major
     - The proof wrapper takes both depths as parameters, passes them to the
       sequencer, and reads entries and checks pointers modulo each queue's
       own depth, with equal pointers for a full queue.
     - ``record_seq/order`` and ``record_seq/progress`` at depths 3 and 2,
       which pass.

Reorder store area review
-------------------------

Two changes to the reorder store were reviewed before they were built: one
shared lookup port for the completion marks in place of one per drain
reader, and one block write a cycle into the data banks in place of one per
bank.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A run of one-block packets. The reader moves to the next packet in
       the cycle its packet link returns, and the mark lookup for that
       packet, asked in the same cycle, answered a cycle later into the
       flag of the next packet. The flag of the current packet stayed low,
       no set of the mark came again, and the drain stopped.
     - Critical
     - A lookup answer is taken in the cycle of its grant, for the block
       it names, so no answer is ever in flight. On the move the reader
       takes the next packet's flag together with that cycle's answer or
       set.
     - Store unit test ``short_runs`` (both sizes), checker assertion
       ``a_first_read_whole``.
   * - A lookup for the current packet waits for its grant while a set of
       its mark arrives, and the packet link then returns the next packet.
       A late answer for the current packet would have marked the next one
       as whole while its writer was still writing.
     - Major
     - The reader asks for the current packet first and for the next one
       only while the current flag is set, and every answer and set is
       compared with the block it names.
     - Store unit tests ``short_runs`` and ``early_drain`` (both sizes),
       ``a_first_read_whole``.
   * - Four feeds drain runs of one-block packets at once. Every packet
       needs one lookup, and one port serves one a cycle.
     - Minor
     - None. Each reader asks for the next packet from its own registers,
       one cycle after its link returns. Four feeds draining 32-byte
       one-block packets at once reach 8.26 bytes a cycle each, where one
       lookup per reader reached 8.98 to 9.48. One feed alone drains 13.13
       bytes a cycle.
     - Store unit test ``short_runs``, which prints the rates. README,
       Known issues.
   * - The writer arbiter only froze its mask while the chosen writer
       waited for its bank, so a writer that started asking in between
       took the pick and started its own wait.
     - Minor
     - The write is now chosen one cycle ahead, away from any bank where a
       write kept a reader waiting, and it always takes its bank in the
       next cycle, so no chosen writer waits.
     - Store unit tests ``bank_conflict`` and ``throughput`` (both sizes).
   * - Five sources store one-beat packets at once, as in a catch-up after
       a gap on every feed. The writers share one write a cycle and each
       holds only two finished blocks, so their ``wr`` ready drops and the
       line FIFO's verdicts queued behind the stored packet wait.
     - Minor
     - None. The stored traffic of four leading lines and the recovery
       input stays below one block a cycle.
     - Top-level tests ``overload``, ``backpressure``, ``full_rate`` and
       ``catch_up``.

Held-mode review
----------------

These cases concern held mode and the decision order. The first five were
open questions of the specification or faults found by reading the RTL. The
last two came from reviews of the changes before they were built.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Publish-through, the gap table holds 16 entries and an out-of-order
       emit ends short in a framing error. Its unreleased units had no
       entry to return to and were dropped from the tracker with no
       record, and a later copy was counted as a duplicate.
     - Major
     - The units are given up at once with an abandoned-gap record of
       cause gap table full and remembered as abandoned, so a later copy
       is late. The fence already takes the report's queue entry, so the
       record is pushed by a job of its own, and the next out-of-order
       short end waits for it.
     - ``model/pfh_messages.m``. No top-level test fills the table before
       such a give-back yet.
   * - During a session change, the other line's copy of a unit that the
       pending session already holds had no verdict in the specification.
       The block dropped it and the reference model kept it.
     - Minor
     - The copy is a duplicate at its own decision and takes no block, as
       the block already did.
     - ``model/pfh_messages.m`` and the top-level tests
       ``session_change`` and ``reset_session``, which do not read
       ``HELD`` during the change yet.
   * - A recovered head waits 12 cycles after its stamp so that older line
       heads are seen first, and a head in its first shown cycle was left
       out of ``a_header_order``. Nothing showed that the line path is
       never longer.
     - Minor
     - ``a_line_lag`` asserts that every line head is shown at most 12
       cycles after its stamp, and ``a_header_order`` now counts heads in
       their first shown cycle.
     - Both assertions held in every top-level test named in the README.
   * - Cause 6 (short packet in the store) was listed but no case in the
       block produces it, because a stored packet is complete and free of
       the frame-error flag, and its framing faults have causes of their
       own.
     - Minor
     - The cause left the specification, the register header and the
       cover points.
     - Not applicable.
   * - A recovered packet of 2,048 bytes is admitted with 2,048 bytes free
       and ends with a beat that carries no byte (``tkeep`` zero, or bytes
       past the limit). The line FIFO offered no room for that beat, so
       ``s_rcv_tready`` stayed low until an earlier packet was released.
     - Minor
     - The line FIFO takes a beat without bytes once its packet has sent
       every byte it was admitted with, since that beat writes no word.
     - ``line_fifo/space`` proves ``a_beat_ready`` for such a beat. No
       top-level test drives the exact case.
   * - A deadline acts while an out-of-order emit is in flight with a full
       table, and the emit then ends short. The deadline's gap record came
       between the short packet's records and its abandoned-gap record,
       against the first wording of the rule.
     - Major
     - The specification places these records at the end report, after
       every record placed before it.
     - Not covered by a test yet.
   * - A recovered head of one feed waits for room in the recovery input's
       verdict queue, which all feeds share, behind another feed's
       out-of-order emit queued behind a long drain. Making it hold back
       its own feed's younger line heads, for strict header order, would
       fill both of that feed's line FIFOs in about 560 cycles and drop
       frames.
     - Critical
     - Not built. A head that waits for verdict-queue room holds back only
       its own source, the specification says that the order is free
       there, and ``a_header_order`` keeps that exclusion.
     - Not covered by a test yet.

Gap table summary at compare
----------------------------

The tracker's commit stage reads the gap table summary (head, second head,
last entry, counts) and the packet's gap hits as registered in the compare
cycle, and the gap controller registers its due flags a cycle ahead. This
change was reviewed before it was built, with the cases below.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A flush is active and an end report is loaded. ``flush_done``
       clears the table at the end of the compare cycle. The encode of the
       empty table gives ``last_index`` 15 and ``head2_index`` 1, so a
       summary reset to zero would differ from the table that the commit
       sees.
     - Minor
     - The registered summary takes the encode of the empty table on a
       clear and on reset.
     - The assertion ``a_commit_summary`` in every commit cycle, and the
       top-level test ``feed_disable``.
   * - Once the hits are formed before the compare register, the registers
       of ``g0_lt_b`` and ``a_lt_g1`` have no reader, which lint reports and
       which leaves 32 dead flops a feed.
     - Minor
     - Both registers are removed. The checker forms the hits from the
       table in the commit cycle.
     - ``make lint`` and the assertion ``a_commit_summary``.
   * - The place of an out-of-order emit's given-back range (``rep_index``)
       and the insert index of a new gap ahead of a pending session read
       the live encode of ``is_current`` and the live entry count, on the
       same path from the table into its shift selects.
     - Minor
     - ``rep_index`` and the entry count come from the registered summary.
     - The assertion ``a_commit_summary``, and the top-level tests
       ``ooo_framing`` and ``give_back_fill``.

Header completion from held bytes
---------------------------------

The realigner shows the payload bytes that it holds for a later FIFO beat
(the carry of the last port beat, or the final beat kept until the frame
ends), and a line decoder completes the header from them. A line head is
then shown 4 cycles after the port cycle of the byte that completes its
header, or 5 cycles when that byte lies in the decision beat, whatever the
line does after that byte. This change was reviewed before it was built,
with the cases below.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The first frame on a line after reset reaches its decision beat with
       a payload that ends in that beat, or with decision-beat bytes that
       cover the header length of the stale feed. Its held bytes are shown
       before the frame is admitted, and the decoder, whose header flag
       left reset clear, would complete a header for no packet or
       complete the first entry twice.
     - Major
     - The header flag leaves reset set, so an idle decoder counts as done
       and held bytes complete only the header of a started packet, which
       the decoder checker asserts (``a_held_in_packet``).
     - The assertion in every top-level test, including ``reset_traffic``.
       No test sends an empty payload as the first frame after a reset
       yet.
   * - The unit wrappers of the decoder and the filter left the header
       stamps and the held bytes unconnected, so unit synthesis did not
       time the new paths. Taking the held byte index from the taken beat
       would also put the line FIFO's ready on the decoder's worst path,
       through the count select into the multiplier.
     - Minor
     - Both wrappers carry the stamps, the split and the held bytes as
       ports, and the held byte index follows ``beat_valid`` alone, since
       a line beat is never refused.
     - Unit synthesis and floorplan of ``pfh_hdr_decoder`` (large build)
       timed by ``paths.tcl``. The worst setup slack at WC is +165 ps, on
       the path from ``in_start_valid`` into ``y_needed``, and 37
       endpoints have less than 235 ps.

Line FIFO read hold
-------------------

The line FIFO keeps the payload beat that it has read for as long as the beat
waits, because the macros give valid read data only in the cycle after a
read. The change was reviewed before it was built, with these findings.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The recovery FIFO (``u_rcv_fifo``) is the same module, so a recovered
       packet that is stored or fed while ``m_rec_tready`` is low waits on
       the same read port. The change reaches 9 FIFOs in the large build and
       3 in the small build, not 8.
     - Minor
     - None in the RTL, since the recovery FIFO takes the same change. Its
       stalled beats are among the runs.
     - The top-level tests ``recovery_stall`` and ``recovery_publish``
       against the macro models.
   * - ASAP7 has no enable flop, so a held copy loaded only in the cycle
       after a read puts a second 128-bit mux in front of its flops, and the
       read flag drives 256 select pins.
     - Minor
     - The held copy reloads from the FIFO's own output in every cycle, so
       the one output mux also holds it.
     - The line FIFO checker's ``a_read_stable`` in the top-level tests with
       output stalls, and ``line_fifo/order``.
   * - The line FIFO proofs build the banks from the wrapper's flops, which
       hold their read data, so they pass without the held copy as well.
     - Minor
     - The proofs use a RAM model whose read data is free in every cycle
       that does not follow a read.
     - ``line_fifo/order``, which fails ``a_word_data`` without the held
       copy, and ``line_fifo/space``.

Give-back into a full gap table
-------------------------------

Units given back into a full gap table now reopen the gap they join, so a
hold deadline that has passed requests them at once. The change was reviewed
after it was built by working cases through the RTL, with these findings.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Stall policy, the old session has no gap, and 16 gaps of a pending
       session fill the table while an in-order packet of the old session
       is in flight. The packet ends short, no current-session gap is left
       to join, so the units get no gap, the session change ends at once,
       and the units are given up without a record.
     - Major
     - None yet. The specification now says that a pending session's gaps
       count toward the 16 entries, and the README lists the loss.
     - Not covered. Worked through the RTL only.
   * - The repeated request names the joined gap from the first given-back
       unit to its end, including units requested before, and it leaves
       behind requests of gaps that expired later. The specification said
       neither.
     - Minor
     - The specification states the range and the exception to the
       request order.
     - ``table_give_back_requested`` checks the range in both builds.
   * - Stall policy, the joined gap's abandon deadline has passed too. The
       gap is requested and then given up at once, so a copy that waits for
       the units is dropped as late. With the request queue full, the gap
       was given up without the request.
     - Minor
     - The specification states the first outcome. The abandon deadline
       of an open gap now waits until its request has been queued.
     - Not covered. Worked through the RTL only.

Fills behind a drain
--------------------

A fill of the oldest gap, or of a published gap, that would wait behind a
drain of its feed is now stored and drained in its place, as an in-order
packet is. The rule was reviewed before it was built by working cases
through the specification, and the change was reviewed again after it was
built by working cases through the RTL, with these findings.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Stall policy, the record output held low during a drain, a fill of
       the oldest gap stored behind it crosses ``HIGH_WATER``. If the filled
       gap stayed in the table as being filled, the quota declaration would
       pick it and issue a gap record for units that the stored fill then
       emits.
     - Major
     - A stored fill that reaches the end of the oldest gap closes the gap
       at its decision, and the held run behind it drains right behind the
       fill. A stored fill that closes the last unpublished gap declares
       nothing. The specification says both.
     - ``wait_split`` and ``wait_arrived`` in both builds check the closing
       fill, and ``more_quota_last`` and ``more_quota_behind`` in both
       builds the crossing of ``HIGH_WATER`` with and without a gap left to
       declare.
   * - A fill stored during a drain ends short through a framing error at
       its drain. The gap it filled is gone, so the given-back units and
       the held run discarded behind the fill form a gap of their own with
       fresh deadlines, where an emitted fill would have kept the run held
       behind the gap.
     - Minor
     - None. This is the outcome the specification already gives for a
       drained packet that ends short, and it now states the case.
     - ``more_short_count`` and ``more_short_length`` in both builds.
   * - A fill that does not fit in the quota is still emitted behind the
       drain, so a copy deferred behind it can wait for the whole drain.
     - Minor
     - None. A fill is never dropped for want of room. The specification
       states the longer wait.
     - ``wait_quota`` in both builds checks that the fill is emitted.
   * - A new gap sentence said that a stored fill's given-back units always
       form a gap with fresh deadlines. With 16 entries in the table they
       join a gap instead.
     - Minor
     - The specification refers to the full-table rule.
     - Not covered. Worked through the RTL only.

Declarations during a drain
---------------------------

A declaration that falls due while a drain of its feed is under way still
waits for the drain to end, but the feed's packets are now decided meanwhile
as if it had acted. The gaps that it gives up count as abandoned, stores go
on, and fills whose records must follow its record wait in header order. The change
was worked through the RTL by cases, with these findings.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Stall policy, a quota declaration falls due while the oldest gap is
       being filled by an in-order fill. The fill then closes the gap, and
       the declaration acts on the gap behind it only after the drain that
       follows. A fill of that gap stored in between would change the gap
       the declaration gives up.
     - Minor
     - The quota declaration names the gap behind the one being filled, so
       its units count as abandoned from the start.
     - Not covered. Worked through the RTL only.
   * - Stall policy, a gap under a due quota declaration reaches its hold
       deadline while the drain runs. The gap was requested although, as
       if the declaration had acted, it was already given up.
     - Minor
     - A gap that a due declaration gives up sends no request.
     - ``quota_drain_declare`` and ``declare_quota`` in the large build
       count the requests against the model.
   * - A quota declaration that finds no unpublished gap left, and the
       abandoned-gap record that a full table or a session end gives a
       published oldest gap, waited for the drain although they move no
       pointer. An in-order packet decided meanwhile waited with them in
       header order.
     - Minor
     - They act without waiting for the flight window, so an in-order
       packet waits at most 64 cycles behind a due declaration.
     - Not covered. Worked through the RTL only.
   * - Publish-through, a fill of the gap that a due hold deadline or
       quota declaration publishes. As if the declaration had acted, it is
       an out-of-order emit whose records follow the gap record, so it
       cannot be decided before the declaration acts. Deferring it, so that
       only its own source waits, let other sources' packets pass it, which
       the reference model does not allow (five ``loss_random`` seeds of
       the large build failed), and a deferral behind a declaration that
       acts with no packet in flight had no packet end to release it.
     - Major
     - The fill waits in header order, as before the change, so the feed
       can still wait for the whole drain under publish-through. Storing
       the fill at once and queuing its drain behind the gap record is
       not built, and the README lists the wait.
     - ``declare_hold_publish`` in both builds checks that the fill leaves
       after the gap record with the out-of-order flag. No test checks
       line flow during this wait.
   * - A packet ends short while a declaration waits. The given-back units
       open a gap in front of the one the declaration named, and the
       declaration then names another gap or none. The copies of the first
       gap that were dropped as late are not taken back.
     - Minor
     - None for most declarations. The specification states the outcome,
       and the README lists it. A table-full declaration whose entry was
       already freed takes the given-back units into its own gap record.
     - ``declare_give_back`` in both builds, with a quota declaration
       under the stall policy. The block and the reference model both pass
       it.
   * - The packet that needs a 17th gap still waits in header order for
       the table-full declaration, and so for the drain, because no entry
       can be freed before the declaration acts.
     - Major
     - The oldest gap's entry is freed when the declaration falls due. A
       register of the feed keeps the declared range and the start of the
       held run behind it, and the gap record and the drain follow once no
       emitted unit is in flight. The entry is freed this way only when
       another gap of the session lies behind the oldest gap and no other
       table-full declaration waits, and the README lists the rest.
     - ``declare_table_full`` and ``declare_table_disable`` in both builds.
   * - The oldest gap is being filled when a packet needs a 17th gap. The
       fill closes the gap and frees its entry, but the table-full
       declaration stayed due and then gave up the next gap, which the
       table no longer needed to free.
     - Minor
     - A fill that closes the oldest gap withdraws a waiting table-full
       declaration.
     - Not covered. Worked through the RTL only.
   * - A packet ends short while a table-full declaration is parked. The
       given-back units lie in front of the parked gap, whose record must
       not pass them, and the table may have no entry for them.
     - Minor
     - They join the parked gap and are given up with it. The README lists
       the loss of the other line's copy.
     - Not covered. Worked through the RTL only.
   * - A session end waits for the flight window, and a copy of old-session
       units that holds no useful unit is decided meanwhile. It was
       counted as a duplicate, where a session closed when the end fell due
       counts it as late.
     - Minor
     - While the end is due, every packet of the old session is dropped as
       late at its decision, as a packet of the session closed last is.
     - ``session_end_wait_dup`` in both builds.
   * - A second store leaves fewer than ``HIGH_WATER`` blocks free while a
       quota declaration waits. It was merged into the waiting one, so a
       single gap record of cause quota left where two were due.
     - Minor
     - The tracker counts the due quota declarations in ``quota_count``,
       and each names the next gap that is neither published nor being
       filled. A store counts the gap that it opens or closes itself. A
       store of the new session that finds every gap named does not end
       the old session early, and the README lists it.
     - ``quota_two_crossings`` in both builds.
   * - A published gap reaches its abandon deadline while a declaration
       that fell due before it waits for the flight window. Its
       abandoned-gap record left ahead of that declaration's gap record.
     - Minor
     - The abandoned-gap record of a published gap waits while a
       declaration that waits for the flight window is due, and stores of
       the current session wait with it, because the waiting drain would
       otherwise carry them ahead of the record. A declaration that falls
       due after it meanwhile still acts first, and the README lists it.
     - ``abandon_published_order`` in both builds.

Framing faults and the end of a packet
--------------------------------------

A packet whose walk stops at a framing fault now reports its end with its
error record, and its remaining bytes are read and dropped without a
second report. The change was read against the store reader, the feed
scheduler, the flush and per-packet numbering, with these findings.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A drained packet ends short on a length past end in its first
       beat. The end report reached the tracker only at the last beat, so
       a packet of the feed decided after the error record left was queued
       behind it and discarded, and a later copy won.
     - Major
     - The end is reported in the cycle the error record is placed, and
       ``end_sent`` stops a second report for the rest of the packet.
     - ``short_end_behind``, ``short_end_behind_late`` and
       ``short_end_long`` in both builds, and ``a_end_once``,
       ``a_fault_end`` and ``a_short_end_taken`` in the framer checker.
   * - The store frees a drained packet's blocks as its reader reads them.
       An early end report must not let a block be reused before the rest
       of the packet has been read.
     - Minor
     - None needed. The framer still reads every beat, and the end report
       frees no block.
     - ``short_end_long`` in both builds with the store checker bound.
   * - A zero-length message found before the last beat of a cut-through
       packet ends the packet at once, so a frame error on the last beat
       adds no record of its own, and the units released from the errored
       frame are not marked.
     - Minor
     - A packet emitted in direct mode holds a zero length until its last
       beat. Under the frame-error flag the zero-length record is placed,
       and the frame error record follows it with the end report.
     - ``short_end_zero_error`` in both builds, and ``a_fault_end`` and
       ``a_fault_then_frame`` in the framer checker.

Units half the sequence range past P
------------------------------------

A packet that reaches ``P + 2^63`` or further keeps its useful run up to
``P + 2^63``, and the gap and abandoned-range searches accept ranges of up
to 2^63 units. The change was read against the run computation, the
highest unit seen, the pending session's base and ``a_pointer_forward``,
with these findings.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - While the oldest gap's in-order fill is in flight, the half-range
       limit is taken from ``P``, which is then the end of that gap, where
       the specification takes the gap's start. A far packet in that
       window can be stored where the specification calls it a duplicate.
     - Minor
     - The start of the gap is kept in ``fill_first`` when its fill is
       emitted, and it is the base while any gap is being filled.
     - ``seq64_half_inflight`` in both builds.
   * - With a full gap table, given-back units can join the oldest gap and
       make it longer than 2^63 units, which the gap search cannot hold.
     - Minor
     - None. It needs a gap of 2^63 units, and the README lists it.
     - Not covered.
   * - ``P`` moves by exactly 2^63 units when a gap of 2^63 - 1 units is
       given up and the one unit behind it drains.
     - Minor
     - None needed. ``a_pointer_forward`` accepts a move of exactly 2^63,
       which the serial order allows, and the output checker takes such a
       unit as following the last one.
     - ``seq64_half_one`` in both builds.

Parked table-full declaration, quota count and published-gap abandon wait
-------------------------------------------------------------------------

The parked table-full declaration, the count of due quota declarations, the
half-range base of a gap being filled, the late count of old-session copies
while a session end waits, the abandon wait of a published gap and the
session start of a recovered packet's change were read against the
specification by cases. One further change, which stored a fill of a gap
that a waiting declaration publishes at the end of the held run that the
declaration drains, was reviewed and then taken back before it reached the
release, because the review found cases where it emitted a gap's units
twice or gave up units whose copy it then emitted. The findings below apply
to the revision as it stands.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Publish-through, the oldest gap's hold deadline falls due and waits
       for the flight window, and then a packet needs a 17th gap. The
       table-full declaration acts first and gives that gap a gap record of
       cause gap table full, where the specification, as if each
       declaration had acted when it fell due, publishes it and then gives
       it an abandoned-gap record. A session end, and under the stall
       policy an abandon or quota declaration, are overtaken the same way.
     - Major
     - None yet. The README lists it.
     - ``declare_table_after_hold`` in both builds, a listed known issue.
   * - While the stores of the current session wait behind a published
       gap's abandoned-gap record, which itself waits for another
       declaration, the line FIFOs can fill during a long drain.
     - Major
     - None yet. Only stores that the waiting drain would carry ahead of
       the record need to wait. The README lists it.
     - Not covered.
   * - While a table-full declaration is parked, ``NEXT_SEQ`` and the open
       gap count of ``STATE`` already read past the parked gap.
     - Minor
     - None yet.
     - Not covered. ``check_next_seq_coverage`` runs only at the end of a
       test.
   * - A fill that closes the gap being filled can withdraw a table-full
       declaration meant for a published oldest gap, in a window of a few
       cycles.
     - Minor
     - None yet.
     - Not covered. Worked through the RTL only.
   * - No cover point shows the parked state, the parked event with its
       drain, a give-back while parked, the abandon wait or two counted
       quota declarations, so ``a_parked_at_pointer`` and the narrowed
       ``a_store_not_held`` are not shown to be reached.
     - Minor
     - None yet.
     - ``declare_table_full``, ``abandon_published_order`` and
       ``quota_two_crossings`` reach these states by their records, but no
       cover point counts them.
   * - The abandoned-gap record of a published gap also waits behind a
       declaration that fell due one or two cycles after it.
     - Minor
     - None. The wait lies inside the 64-cycle action bound.
     - Not covered.
   * - While a table-full declaration is parked, a published gap's abandon
       wait holds the packet that needs the 17th gap for the whole drain
       again.
     - Minor
     - None yet.
     - Not covered.
   * - The reference model gives a gap being filled no table entry and
       takes the oldest gap as the first created, where the specification
       and the block take the lowest in sequence.
     - Minor
     - None yet. Both differ only after a short end in front of older gaps
       or while the oldest gap is being filled.
     - Not covered.

Registered recovery input and line FIFO ports
---------------------------------------------

The recovery input registers every beat of ``s_rcv`` before the recovery
FIFO and decoder see it, and the line FIFO drives its ready and its read
port from registers only, so that no input of either unit reaches one of its
outputs within the cycle. The cases below were worked through the RTL while
the change was built.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A prefix waits in the register for FIFO room while the port has
       already taken the last beat of its packet behind it. That beat then
       reaches the decoder several cycles after the port took it, so the
       header is stamped late and can be decided after a line packet whose
       header completed later.
     - Major
     - The port takes a prefix only when the room seen in the cycle before
       still holds two cycles later, that is, with no beat, start or empty
       beat of the input in flight and none taken in that cycle. Every beat
       then leaves the register in the cycle after the port took it, and the
       recovery decoder stamps the header one cycle back, with the port
       cycle.
     - ``a_beat_no_wait`` and ``a_skid_empty`` in every top-level test,
       with ``ooo_header_order`` and ``recovered_tail_order``.
   * - A prefix taken right behind a packet of one payload beat sees room
       counts that do not yet hold that packet's start and word, so it could
       be admitted without room.
     - Major
     - The same rule. The port admits only once those have been counted.
     - ``a_beat_no_wait``, which fails if the prefix must wait for room as
       it leaves the register, and ``recovery_full``.
   * - A line FIFO ready that cannot look at the beat's byte count must
       still take the empty last beat of a recovered packet of 2,048 bytes
       admitted with 2,048 bytes free. A ready kept up for every open packet
       would take a beat with bytes into a full FIFO from a source that sends
       more than it was admitted with.
     - Major
     - Ready stays up with no free word only once the open packet has sent
       every byte it was admitted with (its length, or the bytes free at its
       start). The checker asserts that no source sends more
       (``a_beat_in_limit``).
     - ``line_fifo/space`` proves ``a_beat_ready`` for every beat within a
       packet's limit, and ``a_beat_in_limit`` holds in the top-level tests.
   * - The read port shows the destination and metadata of the queued
       verdict only. A beat shown in the cycle its verdict arrives would
       carry those of another packet.
     - Minor
     - None needed. A beat is issued at the earliest in the cycle its
       verdict arrives and shown in the next, when that verdict is queued.
     - ``a_beat_verdict_queued`` and ``a_read_stable`` in the top-level
       tests, and ``line_fifo/order``.
   * - A registered admission flag that leaves reset clear would refuse a
       prefix in the first cycle after reset.
     - Minor
     - The flag leaves reset set, since every FIFO is then empty.
     - ``first_cycle`` and ``reset_traffic``.
