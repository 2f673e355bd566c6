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
| `dv/models/` | Simulation models of the ASAP7 memory macros |
| `dv/mutants/` | Mutant table and its scripts |
| `model/` | Murphi models of the ordering protocol |
| `doc/` | Specification, test plan, design review, protocol models |
| `syn/` | Synthesis and layout configuration |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, g++,
Python 3 with scapy, and tshark. The test command is:

```
make lint test elab mutants
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each build |
| `make test` | The model's self-check, both unit testbenches and the top-level tests of both builds |
| `make elab` | Yosys structural checks of each build, with the hierarchy kept as synthesis keeps it and then flattened (no latch, loop, undriven net, or net driven by two instances) |
| `make mutants` | The mutants of the table whose unit's own tests pass (today the engine's), each against its test |
| `make model` | The Murphi protocol models (Debian package `rumur`), outside CI |
| `make synth`, `make pnr` | ASAP7 synthesis of the top and layout unit by unit (see `syn/README.rst`), outside CI |

`make test` runs every suite side by side and ends with one line that adds
up their results. A test on a suite's known-issue list still runs and is
counted, but its failure does not fail the run. The lists are
`dv/tests/known_issues.txt`, `dv/unit/fx/known_issues.txt` and
`dv/unit/store/known_issues.txt`. The CI script `.ci/run` installs tshark
and scapy, then runs the test command above.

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
  loss at full line rate still drops frames in the large build (see the
  known issues). Deadlines act
  within the bound the specification gives, which `drain_deadline` and
  `short_fills` check behind a long drain and against fills that keep
  ending short.
- The reorder store with per-feed quotas, held-list links and drains at
  16 bytes a cycle.
- Message framing with the framing faults, the count check and the
  frame-error rule.
- Microcoded extraction with the full microword: byte and stop-bit field
  slots, ASCII, varint and binary conversion with rescaling to 1e-8,
  branches, the step limit, and double-banked microcode with bank swaps
  between packets.
- Per-feed record order by ticket on the 512-bit output, with backpressure.
- Three team wire formats with their microcode (see the test plan), and a
  generator of random formats with matching microcode and messages.

## Results

Every figure comes from the run named beside it. The top-level figures are
printed by the tests themselves in `make test`.

| Figure | Large | Small | Target | Measured by |
| --- | --- | --- | --- | --- |
| Worst latency at light load | 28 cycles | 22 cycles | 40 | `make test` (`latency`) |
| Worst latency, uniform 32-byte messages on every feed | 31 cycles | 22 cycles | 40 | `make test` (`full_load_latency`) |
| Worst and mean latency at full line rate, mixed sizes averaging 32 bytes | 35 / 26.1 cycles | 29 / 26.1 cycles | 40 | `make test` (`full_rate`) |
| Records a cycle at full line rate, no frame dropped | 0.859 | 0.086 | four feeds at 25 GbE (large), one pair at 10 GbE (small) | `make test` (`full_rate`) |
| Engines' busy fraction at full line rate, from the model's microword count | 0.349 | 0.171 | | `make test` (`full_rate`) |
| Other feeds' worst latency while one catches up | 38 cycles | | 40 | `make test` (`catch_up`) |
| Skew and 1% loss per line, no gap record on delivered units (skew 0, half and just under the hold window) | passes at half the window, fails with no skew and just under the window | passes at all three | all three | `make test` (`skew_loss_none`, `skew_loss_half`, `skew_loss_edge`) |
| Random formats agreeing with the model | 40 of 40 | 199 of 200 | 95% | `make test` (`random_formats`) |
| Engine, three microwords a message | 3.0 cycles a message | | 4.6 | `make test-unit-fx` (`performance`) |
| Engine latency, isolated message and at full load | 10 and 12 cycles | | 12 | `make test-unit-fx` (`performance`) |
| Store writer and reader | 16 bytes a cycle each | 16 bytes a cycle each | 16 | `make test-unit-store` (`throughput`) |
| Microwords a message (formats 1, 2, 3) | 1.35, 1.27, 2.00 | | 3 | `make test` (`microcode`) |
| Ingress filter after routing, WC setup / BC hold slack, before its split | +216 ps / +20 ps | | ≥ 0 | `make pnr-pfh_ingress_filter` |
| Protocol model states (messages, pipeline) | 20,035, 41,479 | | no error | `make model` |

The synthesis figures of units and the top are in `syn/README.rst`.

## Known issues

Failing tests, each kept in its suite with this reason (the lists are the
reference):

- `skew_loss_none` (large): at full line rate with loss and no skew, the
  lagging line's copy of each in-order packet that the leading line stored
  is deferred until that packet drains and ends, so the lagging line's FIFO
  overflows and drops 14 frames although the record output is always ready.
- `store_envelope` (large): no frame is dropped and every record agrees,
  but on two feeds one lagging copy is counted as a duplicate where the
  model counts it as late.
- `skew_loss_edge` (large): line 6 drops one frame for lack of FIFO room
  although the record output is always ready, so two counters differ from
  the model by one. Every delivered unit is emitted once with no gap record.

Faults found by reasoning or by a test that still passes:

- In `random_formats` (small, case 188, per-packet numbering) a packet
  ahead of `NEXT_SEQ` whose last beat carries the frame-error flag is
  emitted from its own line when the other line fills the gap before its
  last byte, where the specification drops it as a lost packet. The run
  still passes its 95% target and prints the miss.
- After a loss on one line with no skew, the block takes the next packet
  from the other line where the model, from the beat cycles, has the first
  header complete on the line that lost (seen in `skew_loss_none`).
- The time a lagging copy stays deferred behind a drain has no bound, so a
  long held run can overflow the lagging line's FIFO (the cause of the
  `skew_loss_none` failure). The specification states no envelope for it.
- The bound output checker keys records by unit and message index, so
  under per-message numbering it misses a repeated unit that carries a
  higher index. The harness checks that case.

Open design work:

- A verdict reaches the line FIFO 6 cycles after its header completes,
  against 4 in the latency budget, although the end-to-end latency meets
  its target. The tracker takes 5 of them.
- Records of held data drained after a feed is disabled still leave.
- The small build's whole top missed 425 MHz after synthesis by up to 65 ps
  on 580 paths from the gap table through the tracker's decision and commit
  (`make synth SYN_BUILD=small`, see `syn/README.rst`). The RTL of those
  paths has been changed since and not synthesized again, and the large top
  has not been synthesized to the end.
- `pfh_seq_tracker.sv` and `pfh_seq_commit.sv` are longer than the
  600-line guide.

Not built or not run yet: the coverage and formal targets, the gate-level
test of a synthesized netlist, layout of any unit but the ingress filter,
and the mutants of units other than the engine in CI. The table has their
rows, but each top-level mutant rebuilds the top-level testbench and runs
its tests, which does not fit CI's time, and in a trial run by hand row 11
(the framer's frame-error trigger) survived every passing top-level test.
Rows 21 to 30 wait for their units' own tests.
