# Pigeonhole-FH

Pigeonhole-FH is a multi-feed market-data normalizer for a low-latency
network ASIC. It takes eight redundant 25 GbE lines carrying four A/B feed
pairs, keeps the first copy of every message sequence, holds packets that
arrive ahead of sequence in a 256 KiB reorder store, asks host software for
missing packets and splices them back in, and turns every message into a
64-byte normalized record with microcoded field-extraction engines. It runs
on one 425 MHz clock and targets ASAP7.

```
 line 0..7 ──► ingress filter ──► line FIFO ───────────────────────────┐
                 match table        └─ header decoder ─┐               │ payload
 recovery in ──► recovery FIFO ─── header decoder ─────┤ descriptors   │
                                                       ▼               ▼
                        per feed: tracker + gap controller ──► feed scheduler ──► framer
                              │ verdicts, links             ▲ drains      │ messages, tickets
                              ▼                             │             ▼
 recovery requests ◄── gap ctl   reorder store (banked SRAM) ┘     engine dispatch ──► engines
                                                                                        │
 AXI4-Lite ──► CSR (match table, feeds, microcode, counters)    record sequencer ◄──────┘
                                                                        │
                                                               512-bit record stream
```

## Builds

| Build | Lines | Feeds | Engines | Reorder store |
| --- | --- | --- | --- | --- |
| Large (`rtl/pfh_large.f`) | 8 | 4 | 4 | 256 KiB |
| Small (`rtl/pfh_small.f`) | 2 | 1 | 1 | 32 KiB |

Both builds are the same RTL (`pfh_top`) with different parameters.

## Layout

| Path | Contents |
| --- | --- |
| `rtl/` | The RTL, one module per file, with the file lists `pfh.f`, `pfh_large.f`, `pfh_small.f` and the checker list `chk.f` |
| `rtl/chk/` | Bound checker modules with the concurrent assertions |
| `sw/pfh_regs.h` | Register, microword and record definitions for software |
| `dv/model/` | Transaction-level reference model in C++ |
| `dv/harness/`, `dv/tests/` | Verilator top-level harness, tests and the pcap case generator |
| `dv/unit/` | Unit testbenches of the engine and the reorder store |
| `dv/models/` | Simulation models of the ASAP7 memory macros, with no read data outside the cycle after a read |
| `dv/mutants/` | Mutant table and its scripts |
| `dv/formal/` | SymbiYosys proof files and the wrappers that set each unit's small size and environment |
| `model/` | Murphi models of the ordering protocol |
| `doc/` | Specification, test plan, design review, protocol models |
| `syn/` | Synthesis and layout configuration |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, g++,
Python 3 with scapy, tshark, SymbiYosys 0.68 with bitwuzla and `yosys-abc`,
and eqy and ccache for the mutants. The test command is:

```
make lint test elab formal mutants coverage
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each build |
| `make test` | The model's self-check, both unit testbenches and the top-level tests of both builds, with the RTL built for coverage |
| `make coverage` | `make test`, then the merged line and branch coverage of the shipped RTL and the test plan's cover points |
| `make elab` | Yosys structural checks of each build, with the hierarchy kept as synthesis keeps it and then flattened (no latch, loop, undriven net, or net driven by two instances) |
| `make formal` | SymbiYosys proofs of the store free list and links, the line FIFO, the record sequencer and the round-robin arbiter at small sizes (see the test plan) |
| `make mutants` | Every row of the mutant table, each fault on its own copy of the tree against its named tests, or proved equivalent with eqy (see the test plan) |
| `make model` | The Murphi protocol models (Debian package `rumur`), outside CI |
| `make synth`, `make pnr` | ASAP7 synthesis of the top and layout of every unit, whole or as its parts (see `syn/README.rst`), outside CI |

`make test` runs every suite side by side and ends with one line that adds
up their results. A test on a suite's known-issue list still runs and is
counted, but its failure does not fail the run. The lists are
`dv/tests/known_issues.txt`, `dv/unit/fx/known_issues.txt` and
`dv/unit/store/known_issues.txt`. The CI script `.ci/run` installs tshark,
ccache and scapy, checks that the proof tools are present, then runs the
test command above.

### Coverage

`make coverage` runs `make test`, whose unit and top-level testbenches are
built with Verilator's line and user coverage, and then `dv/coverage/run.sh`.
The script merges the data file of every test with `verilator_coverage`
into `build/test/coverage` (`merged.dat`, the lcov file `merged.info` and
annotated sources in `annotated/`). It prints the lines and branch arms
reached in each unit, the files with the most unreached lines and arms, and
a `PASS` or `FAIL` line for each figure and for each cover point of the test
plan. What is counted, the exclusions and the known misses are described in
the test plan under Code coverage.

## Features

These work today and are exercised by the tests named in the test plan:

- Ethernet with up to two VLAN tags, IPv4 with options and the header
  checksum, UDP, and the 64-entry match table, cross-checked against
  tshark's decode of the same pcaps.
- First copy wins on either line, trimming at message granularity, one
  decision per useful range, duplicates dropped before the store, and a
  32-bit sequence wrap.
- Gaps with hold and abandon timers under the stall and publish-through
  policies, recovery requests and recovered packets, the 17th gap, the
  store quota with early declaration, and a session change. Held mode under
  loss at full line rate drops no frame with no skew, at half the hold
  window and just under it, and a lagging line drops none while its fills
  arrive during a long drain, because such a fill is stored rather than
  held in its line FIFO. Deadlines act within the bound the
  specification gives, which `drain_deadline` and `short_fills` check
  behind a long drain and against fills that keep ending short.
- The reorder store with per-feed quotas, held-list links and drains at
  16 bytes a cycle.
- Message framing with the framing faults, the count check and the
  frame-error rule.
- Microcoded extraction with the full microword: byte and stop-bit field
  slots, ASCII, varint and binary conversion with rescaling to 1e-8,
  branches, the step limit, and double-banked microcode with bank swaps
  between packets.
- Per-feed record order by ticket on the 512-bit output, with backpressure.
- Feed disable as a clean stop. The feed's held packets, gaps, queued
  commands, records and recovery requests are discarded without being
  counted, its store blocks go back through the drain reader, and
  `FLUSHING` in `STATE` tells you when the feed may be enabled again.
- Three team wire formats with their microcode (see the test plan), and a
  generator of random formats with matching microcode and messages.

## Results

Every figure comes from the run named beside it. The top-level figures are
printed by the tests themselves in `make test`.

| Figure | Large | Small | Target | Measured by |
| --- | --- | --- | --- | --- |
| Worst latency at light load | 27 cycles | 21 cycles | 40 | `make test` (`latency`) |
| Worst latency, uniform 32-byte messages on every feed | 30 cycles | 21 cycles | 40 | `make test` (`full_load_latency`) |
| Worst and mean latency at full line rate, mixed sizes averaging 32 bytes | 36 / 25.2 cycles | 28 / 25.1 cycles | 40 | `make test` (`full_rate`) |
| Records a cycle at full line rate, no frame dropped | 0.859 | 0.086 | four feeds at 25 GbE (large), one pair at 10 GbE (small) | `make test` (`full_rate`) |
| Engines' busy fraction at full line rate, from the model's microword count | 0.349 | 0.171 | | `make test` (`full_rate`) |
| Other feeds' worst latency while one catches up | 36 cycles | | 40 | `make test` (`catch_up`) |
| Skew and 1% loss per line, no gap record on delivered units (skew 0, half and just under the hold window) | passes at all three | passes at all three | all three | `make test` (`skew_loss_none`, `skew_loss_half`, `skew_loss_edge`) |
| Skew of 100 cycles and 1% loss per line at full line rate, with long drains after losses on both lines, no line drop and no gap record on delivered units | passes under both policies | passes under both policies | both | `make test` (`skew_drain_stall`, `skew_drain_publish`, `lag_drain_loss`) |
| Random formats agreeing with the model | 40 of 40 | 200 of 200 | 95% | `make test` (`random_formats`) |
| Engine, three microwords a message | 3.0 cycles a message | | 4.6 | `make test-unit-fx` (`performance`) |
| Engine latency, isolated message and at full load | 10 and 12 cycles | | 12 | `make test-unit-fx` (`performance`) |
| Store writer and reader | 16 bytes a cycle each | 16 bytes a cycle each | 16 | `make test-unit-store` (`throughput`) |
| Microwords a message (formats 1, 2, 3) | 1.35, 1.27, 2.00 | | 3 | `make test` (`microcode`) |
| Cells of the whole large top after synthesis, netlist whole, on the revision before the held-byte header completion, the 64-bit gap compares and the line FIFO's held beat | 1,957,467 | | 1,000,000 | `make synth` (synthesis step) |
| Cells of the whole small top after synthesis, netlist whole | | 525,319 | 300,000 | `make synth SYN_BUILD=small` |
| Small top after the floorplan step, WC setup slack (all paths / register to register), before the recovery input registered its port beat | | −575 ps / +116 ps | ≥ 0 | `make synth SYN_BUILD=small` |
| Ingress filter after routing, WC setup / BC hold slack, before its split | +216 ps / +20 ps | | ≥ 0 | `make pnr-pfh_ingress_filter` |
| Request output after routing, WC setup / BC hold slack | +235 ps / +22 ps | | ≥ 0 | `make pnr-pfh_req_out` |
| Message framer after routing, WC setup / BC hold slack, on the revision before its registered input ready (two port paths fail, register to register +659 ps) | −370 ps / +41 ps | | ≥ 0 | `make pnr-pfh_msg_framer` |
| Feed flush after routing, WC setup / BC hold slack | +631 ps / +31 ps | | ≥ 0 | `make pnr-pfh_feed_flush` |
| Protocol model states (messages, pipeline) | 20,643, 921,400 | | no error | `make model` |
| Formal proofs, thirteen tasks, eleven unbounded or by k-induction, the line FIFO order at depth 9 and the store links at depth 16 | 13 passed | | no failure or undecided result | `make formal` |
| Mutant rows killed, proved equivalent and waived (top-level rows on the small build) | | 31, 1 and 2 of 34 | every row, at most two waived | `make mutants` |
| Whole mutant run from an empty compiler cache, on 8 cores | | 9 min 15 s (4 min 41 s of reference runs) | | `make mutants` |
| Whole CI command from a clean clone with an empty HOME, on 8 cores, both builds | 19 min 30 s | 19 min 30 s | about half an hour | `.ci/run` |

The synthesis figures of units and the top are in `syn/README.rst`.

Coverage merges both builds and both unit testbenches, so it has one
figure for each count.

| Figure | Measured | Target | Measured by |
| --- | --- | --- | --- |
| Lines of the shipped RTL reached | 98.8% (4,295 of 4,349) | 90% | `make coverage` |
| Branch arms of the shipped RTL reached | 96.9% (1,757 of 1,813) | 90% | `make coverage` |
| Test plan cover points reached | 50 of 50 | all | `make coverage` |

The least covered unit is `rtl/seq`, the tracker and gap controller (98.2% of
its lines and 94.5% of its arms). Most of its unreached lines are in the
tracker's commit stages, `pfh_seq_commit.sv` and `pfh_seq_packet.sv`, and
the next largest holes are in `pfh_rcv_ingress.sv`, `pfh_csr_feeds.sv` and
`pfh_ingress_filter.sv`.
`make coverage` lists their unreached lines and arms.

## Known issues

`declare_pub_hold`, `declare_published_fill` and
`declare_table_after_hold` in both builds, and
`loss_random` seeds 4, 42 and 53, `quota_drain_declare_pub`,
`quota_drain_fill_pub`, `session_first_seq`, `declare_head_other_emit`
and `fill_emit_stalled` in the large build are the only tests on the
known-issue list of the top-level suite. Each row
names the kinds of failure it excuses (records or requests of a named feed, register reads,
an assertion, an abort), and a listed test that fails in any other way
fails the run. The known-issue lists of both unit testbenches are empty.

Faults that other listed tests show:

- The first packet of a new session can be extended against the old
  session's `P` instead of `FIRST_SEQ` when `FIRST_SEEN` is clear. In the
  large build `session_first_seq` shows it when A's packet starts 22, 21
  or 2 cycles before the gap record of the old session's last gap leaves. A's
  units are then taken as 2^32 + 100 to 2^32 + 102, B's copy gives 100 to
  102, and the session goes on 2^32 units off behind a gap record of
  nearly 2^32 units. No trial of the small build has shown it, with A's
  packet started from 58 cycles before that gap record to 14 cycles after
  it.

Order that the `loss_random` seeds leave to the block:

- A copy of a unit can be decided after a younger copy of the same unit on
  the other line, so the other line's copy is emitted and the lines'
  duplicate counters differ by one. A probe of the order stage on every
  such large seed showed the older copy deferred behind its own line's
  packet in flight, or its source holding four verdicts not yet carried
  out. The specification leaves the order free in both cases. The
  reference model takes the block's order where the records show that the
  older copy could still be waiting and the younger packet had already
  started at its port, which covers copies whose headers complete close
  together and also a recovered run taken ahead of a line packet at `P`
  (large 3, where line 4's packet was decided 41 cycles after its header
  and the records show that line 4 could hold four verdicts). Copies
  several hundred cycles
  apart, whose younger copy starts after the older one is decided, are
  still compared in header order, so such a case would fail, although no
  seed of the suite shows one now. Copies of a new session's packets are
  taken the same way where the older copy's source could hold four
  verdicts (large 42, where line 6's verdict queue was full from cycle
  5811 to 5849 while line 7's copy was decided).
- The fill of the oldest gap ends when its last byte has been read, so an
  out-of-order fill whose header completes shortly before that can leave
  ahead of the held run behind the gap or behind it (large 10). The
  reference model takes the block's order there.
- A deadline can act in the block while a packet waits in header order
  behind another packet's last byte (large 54), while the fill of the
  oldest gap has not yet ended (large 59), or while a quota declaration
  waits for a drain (large 53). Its record then leaves ahead of that
  packet, of the held run behind the fill or of the quota gap record. The
  reference model takes the block's order there.

Large seeds 42, 46, 53, 54 and 59 of `loss_random` are in the suite. The
other seeds from 41 to 60 in the large build and 41 to 50 in the small build
are not, and passed in a run of `dv/run_tests.sh` on an earlier revision of
the tracker. Two large seeds fail against the model at this revision and are
on the known-issue list:

| Seed | First difference |
| --- | --- |
| 42 | Feed 3 counts two of line 7's copies late where the model counts them as duplicates, outside any session-end window, so reads of the duplicates and late counters of feed 3 and line 7 differ from the model (first at cycle 16207). The records and the sums of both counters agree. The cause is not placed. |
| 53 | Feed 1 places a gap record of cause quota for units 4294966658 to 4294966660 (record 848 after the reset) where the model places the abandoned-gap record of units 4294966278 to 4294966288 first. The seed passed against a revision that stored fills behind a waiting declaration, and the cause on this revision is not placed. |

Faults that the drain tests under publish-through show:

- A fill that must follow the record of a declaration waiting for a drain
  waits in header order, and the feed's later packets wait with it, as the
  specification states. Both lines then drop frames for lack of FIFO room,
  so units that a line delivered are lost, which misses the skew and loss
  target. In `quota_drain_declare_pub` B's copy of a gap that a quota
  declaration publishes waits for the second drain, and each line drops
  more than 110 frames. `quota_drain_fill_pub` shows the same for a frame
  that A alone loses just before the long drain behind the second gap
  begins, where each line drops more than 110 frames and 318 units that
  line A sent are never emitted. `declare_pub_hold` and
  `declare_published_fill` show the same for a fill of a gap that a hold
  deadline publishes and of a gap published before it, with the drain held
  still by the record output. `declare_head_other`, a fill of the oldest unpublished gap while
  the abandoned-gap record of a published gap is due, passes, and `HELD`
  shows that fill stored. The reference model decides such a fill in
  header order too. `quota_drain_declare_pub` places the
  dropped frames from the line counters, and the model then agrees with
  every record. The tests on a stalled drain do not place them, so their
  records part from the model's after the first drop.

Tests that expect more than the specification promises:

- In the large build, `declare_head_other_emit` and `fill_emit_stalled`
  expect every frame that line A sends during the stall to be stored, which
  the specification does not promise. A's frame 46 is decided before B's
  fill of frame 44 and waits for its last byte, so the fill is stored and
  closes the last unpublished gap. A's frame 48 is then an in-order packet
  decided before its last byte while fewer than `DRAIN_THRESHOLD` blocks
  are held, so it is emitted behind the stalled drain, and line A's FIFO
  stores nothing more until the output is released and drops 7 frames. No
  declaration is due in `fill_emit_stalled`. The small build holds 28
  blocks when the fill is sent and 33 once the fill is stored, which is not
  below `DRAIN_THRESHOLD`, so A's in-order frames are stored and the tests
  pass.

Faults found by reasoning or by a test that still passes:

- A packet whose accepted range ends before its last message reports its
  end only when its last byte is read, because a frame error on that byte
  still adds a record. Its units stay in flight until then, so a deferred
  copy, the drain behind a fill or a declaration can wait past the
  departure of its last record, for as long as the rest of the packet takes
  to arrive. No test measures this wait.
- A packet emitted without the out-of-order flag that holds a zero length
  or a message shorter than its own length field places its error record,
  and ends, only at its last beat, because a frame error there follows the
  zero-length record and replaces the other. A packet of the feed decided
  before then is queued behind it and discarded, so the other line's first
  copy of its units loses to a later copy, as the specification allows.
  `short_end_cut_other` and `short_end_cut_zero` start the next header after
  that record has left, which is then after the last beat, so no test
  decides a packet inside this window.
- From a short end until the tracker takes the give-back, no packet of the
  feed is decided. When an emitted packet stops at a framing fault in its
  first message, this wait lasts until its last byte arrives, about 280
  cycles for a 2,048-byte payload at 25 Gb/s, and the other line's FIFO
  holds what arrives meanwhile. No test fills a line FIFO this way.
- The pipeline protocol model ends a packet only after its last unit, so
  the end that a framing fault reports before the rest of its packet has
  been read is not model-checked.
- When a packet ends short while a declaration waits, the given-back units
  open a gap in front of the oldest one, and the declaration then acts on
  the gap its rule names at that time. A declaration that gives its gap up
  (a quota declaration under the stall policy, for example) therefore gives
  up the given-back units, and the other line's copy of them is dropped as
  late, so units that a line delivered are lost. Copies of the gap it named
  before that were dropped as late are not taken back, and that gap stays
  open with its deadlines. A table-full declaration whose entry was already
  freed acts on the gap it named, and the given-back units join that gap
  and are given up with it, so the other line's copy of them is lost in
  the same way. Keeping them open would place the declaration's gap
  record behind a gap that is still missing, so the declaration would have
  to wait until that gap is filled, and a fill of the oldest gap is held
  back while a declaration is due. `declare_give_back` drives this with a
  quota declaration, and the block and the reference model both pass it.
  The model takes from the block only the store at which the blocks of the
  stalled drain crossed `HIGH_WATER`, because how far that drain has been
  read out is not seen at the ports.
- The table entry of a table-full declaration is freed at once only when
  another gap of the current session lies behind the oldest gap and no
  earlier table-full declaration still waits. Otherwise the packet that
  needs the 17th gap still waits in header order until the declaration has
  acted, which behind a drain is when the drain has ended, and a second
  17th gap during one drain waits in this way. No test drives either case.
- A store of the new session that leaves fewer than `HIGH_WATER` blocks
  free while earlier quota declarations wait, and finds every gap left
  already named by them, does not end the old session at once as the
  specification states. The old session then ends at its own time.
- The abandon deadline of a published gap waits while any declaration
  that waits for the flight window is due, and every store of the current
  session waits with it in header order, so the line FIFOs can fill during
  a long drain. A declaration that falls due after that deadline, while an
  earlier one still waits, acts ahead of it, and its record leaves before
  the abandoned-gap record. No test drives either case.
- When a quota declaration and a hold or abandon deadline of the oldest
  gap are due together, the deadline acts first on that gap, whichever
  fell due first, and the quota declaration then acts on the gap behind
  it.
- A table-full declaration or a session end that falls due while an
  earlier declaration of the oldest gap waits for the flight window acts
  first, and gives that gap a gap record of its own cause. Under
  publish-through the gap's hold expiry record and its published state are
  lost, and under the stall policy an earlier abandon or quota declaration
  of the oldest gap is overtaken the same way, so the table-full
  declaration gives up that gap and leaves the one behind it open
  (`declare_table_after_hold`).
- While a table-full declaration is parked, `NEXT_SEQ` and the open gap
  count of `STATE` already read past the parked gap, and a published gap's
  abandon wait holds the packet that needs the 17th gap until the drain
  has ended. A fill that closes the gap being filled, taken a few cycles
  before a table-full declaration meant for a published oldest gap acts,
  withdraws that declaration. These were found by reading, and no test
  drives them.
- With a full gap table, given-back units can join the oldest gap and make
  it longer than 2^63 units. The gap search then misses units in its upper
  part, and `a_pointer_forward` fails when the gap is declared. This needs
  a gap of 2^63 units and is not tested.
- A fill that does not fit in the quota is emitted behind the drain, so a
  copy deferred behind it can wait for the whole drain, as the
  specification states. `wait_quota` checks that the fill is emitted, not
  the copy's wait.
- A fill of the oldest gap stored behind a drain that ends short at its
  drain through a framing error gives back the held run behind it too, as
  the specification states (`more_short_count` and `more_short_length`).
  The reference model takes the block's choice between storing and
  emitting such a fill from the first packet of the held run, which has no
  record only when the fill was stored.
- The reference model does not predict on its own whether a fill behind a
  drain was stored. It takes the block's choice where the ports show it
  and checks the bound: a fill with the frame-error flag, a fill of the
  oldest gap that ends short at its drain, the quota
  declaration of a stored fill that crosses `HIGH_WATER` (followed only
  where the block issued that gap record), and a fill that waits for its
  last byte across its own deadline (followed only where a request or gap
  record shows the deadline acting). The ports show only the latest cycle
  at which a drain has ended (the departure of its last record), never the
  earliest, and not the blocks it has yet to read out, so these choices
  cannot be predicted from the ports alone.
- The assertion on the count of stored fills of published gaps catches a
  count that never returns to zero only after 31 such fills, because it
  checks only that the count does not wrap.
- The store's drain readers share one lookup port for the completion marks,
  and every drained packet needs one lookup. When all four feeds drain runs
  of 32-byte one-block packets at once, each drains 8.26 bytes a cycle,
  where the store with one lookup per reader drained 8.98 to 9.48 (store
  unit test `short_runs`, run on both). A reader asks for a mark only from
  its own registers, so the lookup of the next packet waits a cycle after
  its packet link returns, and the first lookup of a drain a cycle after
  the start. One feed alone drains 13.13 bytes a cycle of such packets in
  the small build, where it drained 16 before the lookup was registered. A
  packet longer than 64 bytes takes at least five output beats, its next
  lookup overlaps its later blocks, and four feeds then ask for fewer than
  one lookup a cycle together. That case was not measured.
- The store writes one block a cycle into its banks. Writers that finish
  blocks in the same cycle wait in turn, and a writer holds two finished
  blocks, so sources that store one-beat packets together can see `wr`
  ready drop for several cycles.

- An in-order packet decided before its last byte, with fewer than
  `DRAIN_THRESHOLD` blocks left to drain, is still emitted behind the drain
  and keeps its line FIFO space until the drain and the packet have left.
  Whether the next frames of its line find room then depends on the output
  capacity the other feeds leave. The skew tests pass at full line rate, but
  no test drives a feed whose output share is smaller while it catches up.
- A copy deferred behind such a packet waits for the records of the blocks
  left to drain and then at most 64 cycles, as the specification bounds it
  (`defer_drain` checks the edge). The wait is therefore no pure cycle
  figure, and it depends on the output capacity the other feeds leave.
- A drained packet that ends short in a framing error turns the units of
  the packets queued behind it into a gap, because their copies were
  already dropped as duplicates. The specification states this outcome,
  because both lines normally carry the same payload, and
  `drained_framing` and `drained_framing_packet` check it.
- The testbench loads only the jump table entries that a program defines,
  and the entry of a type that a case sends with no program (0x7A in
  `framing`). The RAM is not reset, so every other entry keeps the
  simulator's random initial value, and a message of such a type could
  start a program where the model reports an unknown type. The tests send
  no such type. Writing all 256 entries at every load was tried, and it
  moves the configuration by about 2,300 cycles, which takes `defer_drain`
  out of the timing its scenario needs.
- How far a drain has got is not seen at the ports, so the reference model
  cannot tell alone whether the block stores an in-order packet during a
  drain or emits it behind the drain. The two differ only when that packet
  carries a frame error, and there the model follows the block's choice,
  which the records show, within the bound that the records of the drain
  give.
- The empty last beat of a recovered packet of exactly 2,048 bytes,
  admitted with only 2,048 bytes free, finds no free word in the recovery
  FIFO. The line FIFO takes it because its packet has sent every byte it
  was admitted with, which the proof `line_fifo/space` covers.
  `recovery_full` drives bursts of 2,048-byte recovered packets into a
  stalled block and passes, but the ports do not show how much of the
  recovery FIFO is free, so no top-level test drives the exact case.
- When the gap table holds 16 entries and no gap of the current session
  is left unpublished, units given back by an in-order packet that ends
  short get no gap, as the specification says, and wait like units never
  seen. They are requested only once a later packet of the feed opens a gap
  for them through the 17th-gap rule, and never when the feed goes quiet.
  When the gaps of a pending session fill the table, the session change can
  then end without them, so they are given up without any record and a
  later copy is dropped as late. The specification states this outcome,
  but it leaves a consumer unaware of the loss. The reference model keeps a
  pending session's gaps out of its table and opens a fresh gap instead.
  This was found by reading the RTL and is not tested.
- A published gap that still owes its recovery request keeps its
  abandoned-gap record until the request queue has room, so a host that
  holds `m_req_tready` low also holds back that record.
- Gap deadlines are 32-bit cycle stamps compared serially, so a deadline
  that has waited 2^31 cycles (about 5 s) reads as not due for the next
  2^31 cycles. A gap that owes its request while the host holds
  `m_req_tready` low that long can then wait up to another 2^31 cycles
  after the host lets go. This was found by reading the RTL and is not
  tested.
- Under the stall policy, a 17th gap, a quota declaration or a session end
  gives up the oldest gap even while its request still waits for room in
  the request queue, so the host gets no request for those units. This was
  found by reading the RTL and is not tested.
- Where the specification leaves open when a short packet's end reaches
  the tracker or when drained blocks cross the quota mark, the reference
  model takes the moment from the block's records: a fill's end from the
  packet records placed between the fill and its drain, and a quota
  declaration from the packet record placed last before its gap record.
  Gap records placed by deadlines in those windows are not used, so a
  block order that only they explain still fails against the model.
- The simulation models of the memory macros drive unknown read data in
  every cycle without a read. Verilator turns each such value into one
  random value for the whole run, so a unit that relied on held read data
  would see a constant wrong value rather than a new one each cycle.
- The reference model does not see when a source's verdict queue is full
  or a copy is deferred. Where the block's records show that it took the
  younger of two copies of one unit, the model checks from the departure
  cycles of the records that the older copy could still have been waiting,
  and only then takes the block's order. A line whose packets are mostly
  duplicates leaves few records, so the check seldom fails there, and the
  order of other packets of two sources is still taken in header order.
- The reference model follows the block's order of a gap record against a
  decision only within 64 cycles of decision slack, narrowed by the gap's
  request. The specification allows more in three places: a deadline
  that waits for room in the request queue (a hold deadline under
  publish-through or an abandon deadline under the stall policy), a gap of
  given-back units whose deadlines start when the tracker takes the
  give-back, and a deferred copy decided again after its packet has ended
  in the block. An order that only these allow still fails against the
  model.
- The testbench's once-only check keys records by unit and message index in
  both numbering modes, so under per-message numbering it misses a repeated
  unit that carries a higher index, as the planted fault of
  `dv/faults/run.sh` shows. The bound output checker and the model
  comparison catch that case.
- A head whose source has no room in its verdict queue holds back no
  younger head of another source, so a younger packet of the feed can be
  decided first. The specification states this exception, because the
  recovery input shares one verdict queue among all feeds, and
  `a_header_order` leaves such heads out. A head in its first shown cycle
  is checked, together with `a_line_lag`, which asserts that no line head
  is shown more than the 12 cycles after its stamp for which a recovered
  head is held back.
- The tracker keeps the end of the newest drain in order (`drain_top`) and
  compares it serially with the flight window. It moves with every drain,
  but not with in-order packets emitted in cut-through, so after 2^63 units
  emitted in direct mode with no drain between them it would read as ahead
  of the window. The checker `a_drain_top_emitted` would then fail, and
  fills would be stored as if a drain were under way. No test reaches it,
  because it needs 2^63 units of in-order traffic. The end
  of the newest cut-through packet follows the window instead whenever no
  such packet is in flight.
- The model comparison fails on a record that the model expects and the
  block never emits only in the last epoch of a test. In an earlier epoch,
  one that a reset ends, such records are noted as in flight at the reset
  and do not fail the test, however long the block was quiet before it.
  Tests that work out their records themselves, such as `seq64_span`,
  catch such a loss.

Open design work:

- Latency at full line rate is set by the tracker. Both lines of a pair
  deliver every packet together, so every copy on line B is deferred behind
  line A's packet in flight and decided again, as a duplicate, when that
  packet ends. Its header is older than line A's next packet, so that
  decision comes first. A trace of the worst record of `full_rate` (large)
  found every stage after the tracker at its usual delay and the whole
  excess in the wait for a decision, which reached 12 cycles. Part of it was
  the hold-back of a head for four cycles after each pop, ties included,
  behind the popped head. The hold-back now lasts the two cycles in which
  the age matrix still holds the popped head, and it uses the age of the
  packet behind it, which every decoder now shows. The worst record went
  from 39 to 35 cycles, and to 36 cycles once line headers complete from
  the bytes the ingress path holds. What remains at the worst record is the end report
  and the deferred copy's second decision, three cycles each, ahead of the
  next packet.
- A verdict reaches the line FIFO 6 cycles after its header completes,
  against 4 in the latency budget, although the end-to-end latency meets
  its target. The tracker takes 5 of them.
- The small build's whole top has 525,319 cells, 61,436 flops and 97
  macros, every unit instance whole (`make synth SYN_BUILD=small`). After
  the floorplan step its worst setup slack at the WC corner was −575 ps, on
  the one failing endpoint, `s_rcv_tkeep` through the recovery ingress to
  `s_rcv_tready`, a path that the recovery ingress no longer has since it
  registers its port beat. The small top has not been synthesized since
  that change. Its worst register-to-register path has +116 ps, from the
  gap table into the framer's walker, 424 endpoints have less than the 10%
  margin, and the BC hold slack with the clock still ideal is −6 ps.
- The unit port budgets now split the period between a driver and its
  receiver (see `syn/README.rst`). Against them, the tracker with its gap
  controller misses by up to 209 ps (the feed settings into the first-block
  take, `cfg_feed` to `store_handle_take`), the gap controller's
  `req_valid` misses by 23 ps on a gate between two registered ports, and
  several parts of the split units miss on ports that pass straight to an
  output. These misses are listed with
  their figures in `syn/README.rst`. The large build's whole-top timing at
  425 MHz is not measured.
- The reorder store's parts meet their port budgets after synthesis
  (writer +371 ps, reader +340, banks +337, links +350, free list +365),
  and the free list passes `make pnr-pfh_store_free_list`. The banks'
  layout stopped in detailed placement with the former 2 um macro halo and
  has not been run with the wider halo that `syn/config.mk` now gives it.
  The links' detailed routing was killed at 11.8 GB before it ended, the
  reader has not been laid out, and the writer has not been laid out against
  the current constraint file, so the large store is not yet shown to pass
  `make pnr`. The small build's whole store has not been
  laid out either.
- The large build's whole top synthesizes to a netlist that the netlist
  check finds whole: 1,957,467 cells, 205,433 flops and 410 macros on the
  revision before the changes above (the synthesis step of `make synth`,
  then `syn/netlist_check.py`). The flow's metrics step was stopped both
  times it ran, so the large top has no slack figure, and its floorplan
  step was not run.
- The block misses its cell budget: 1,957,467 cells for the large top
  against 1,000,000, and 525,319 for the small top against 300,000. Ten
  units stay above their budgets in `syn/README.rst`, and the engine, the
  tracker with its gap controller, the store and the dispatch stay above
  the 60,000 cells of a unit laid out whole, so `make pnr` lays them out
  as their parts.
- The engine dispatch is 63,888 cells in the large build (synthesized alone,
  see `syn/README.rst`), above the 60,000-cell limit of a unit that
  `make pnr` lays out whole, and has no submodules, so `make pnr` lays it
  out with the small build's sizes only. Its skid entries and
  engine registers hold 9,616 flops, and no cut has been made.
- The control block was last synthesized before the framers' counter input
  was removed, at 59,857 cells with submodules kept, and its timing after
  that change has not been run.

- The tracker with its gap controller has 171,711 cells in the large build
  (`synth-report` of `pfh_seq_tracker` with the hierarchy kept, by the
  commands in `syn/README.rst`), against the budget of 60,000 for a unit
  that `make pnr` lays out whole. The 64-bit
  gap compares added about 8,400 cells. The gap table keeps 16 entries of
  64-bit first and stop sequences and 32-bit deadlines in flops, because
  the tracker reads every entry in parallel.
- The header decoder misses its budget by 3 ps after synthesis, on the
  port path from `in_held_valid` through the count multiplier into
  `y_needed` (`synth-report` and `paths.tcl` of `pfh_hdr_decoder`, see
  `syn/README.rst`), and it keeps +7 ps after the floorplan step, less than
  the 10% margin. Its layout on the current RTL
  (`make pnr-pfh_hdr_decoder`) has not run to the end, so its routed
  setup and hold slack are not known.
- The tracker's order stage takes each head's feed and the recovered
  head's lag from registers set a cycle earlier, for the head and for the
  packet the decoder shows behind it. When another feed pops a source whose
  next packet was not yet shown, the new head keeps the popped head's terms
  for one cycle, so it waits one cycle longer than before. Its header has
  just completed, so no older head of the feed is passed. The lag relies on
  the cycle count stepping by one every cycle, as the gap deadlines do.
- The field-extraction engine is 118,995 cells in the large build, above
  the 60,000 cells of a unit laid out whole. `make pnr` lays it out as its
  parts (see `syn/README.rst`), and about 39,000 cells of its gathers,
  finders and own logic are laid out by no target. After synthesis its
  microcode macro address pins keep +186 ps, under the 10% margin, because
  one gate drives 44 macro pins without a buffer, and the microcode store
  alone misses its split budget by 528 ps on the same gate, +169 ps once
  the floorplan step has buffered it.
  After synthesis every other engine part meets its split budgets (see
  `syn/README.rst`). `make pnr-pfh_fx_ucode_store` stops in clock tree
  synthesis, because the clock reaches its 44 macros late while its port
  delays count from the ideal clock (setup −843 ps at
  `fetch_data`, hold −662 ps at the macro addresses, hold repair at its
  buffer limit). `make pnr-pfh_fx_msg_buffers` stops there too, on hold
  from its inputs into flops and the jump table macros (−294 ps left when
  the repair reached its buffer limit). The other engine parts have not
  been laid out.

Not built or not run yet: the gate-level test of a synthesized netlist,
the reset check from X, layout of any unit but the ingress filter, the
request output, the message framer (on the revision before its registered
input ready) and the feed flush, a layout target for the combinational submodules and own
logic of the split units (about 39,000 cells of the engine, 65,605 of the
tracker and 26,417 of the store in the large build), and a proof of the
second invariant on the tracker and gap controller.

The formal proofs of the line FIFO's word order and of the store's block
and packet links are bounded (depth 9 and 16). The store proof leaves out
packets of three or more blocks: a run at depth 22 outside `make formal`,
on the store before its grants were registered, found no failure through
step 17 and timed out in step 18 (see the test plan).
