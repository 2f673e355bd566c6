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
make lint test elab
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each build |
| `make test` | The model's self-check, both unit testbenches and the top-level tests of both builds |
| `make elab` | Yosys structural checks of each build (no latch, loop, undriven or multiply driven net) |
| `make model` | The Murphi protocol models (Debian package `rumur`), outside CI |
