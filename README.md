# Koshiki-HB

Koshiki-HB is a radiation-tolerant hit buffer and trigger matcher for the end-of-column periphery of a hybrid pixel
readout chip. It takes 40-bit hit records from 16 pixel columns, holds up to 4,096 SECDED-protected records in four
banks for a programmable trigger latency of up to 500 bunch crossings, and sends the records of every triggered window
as one event on a 64-bit link that also carries register readback and upset reports on a second virtual channel. It
runs on one 320 MHz clock, eight cycles per 40 MHz bunch crossing. This is release 1.1, which adds the cluster
compressor to the hit buffer of release 1.0.

```
 column_valid/record[16] ──► ingress (16 x 4-entry FIFO, round robin) ──► admission
 column_credit[16]       ◄──┘                                              │ quota, reserve, pool, threshold
                                                                           ▼
 trigger ──► trigger queue (32) ──► crossing reader ◄── crossing index (512 slots) ◄── release
                   │                      │  ▲                                        │
                   │                      │  └── 4 banks (data 1024x47, link, free list) ◄── scrubber
                   ▼                      ▼
             event builder ◄──── event buffer (256 records, 128 runs)
                   │
 APB ──► registers ──► service ──► output (64 bit, event and service channels, 8 credits each)
```

## Features

- 16 column ports with four credits each. Admission reserves 64 entries per column and shares a pool of 3,072 under a
  threshold of 1/16 to 8 times the free pool and a quota per column. Refusals are counted per column, and a record
  that its decision will refuse is taken without waiting for a bank entry, so it holds back no other column. Usage
  counters and the shared count are held in two SECDED words each.
- Four single-port banks of 1,024 x 47 bits with SECDED data and link words and a coded free list. Each bank arbitrates
  its ports every cycle among append, read, release, prefetch and scrub. A crossing is released in O(1) by splicing its
  lists onto the free lists, and only once, because overlapping windows share one copy.
- Triplicated phase, crossing pointers and trigger-queue bindings, voted and rewritten every cycle, for a latency of 4
  to 500 crossings. A 512-slot crossing index, SECDED per codeword, on a fixed 8-cycle port frame.
- A 32-deep trigger queue with windows of 1 to 4 crossings. Events leave in trigger order with the tag in the header
  and the truncation bits and uncorrectable flag in the summary. The reader keeps the slot word of every run, so a
  copy that is not complete at its slot deadline outlives the slot: the crossing is held and its entries go back to
  the free lists once the copy ends. No copy is cut, whatever the latency, the banks of the records or the output.
- One 64-bit output with event and service virtual channels of 8 credits each, and at least one service word in eight
  when both are backlogged.
- A scrubber with its own walker for each data RAM, link RAM and the index, corrected write-back in idle slots, an
  audit of the usage counters and free counts, and bank quarantine with a whole-bank rebuild.
- APB registers for latency, window, quotas, threshold, scrub interval, readback, reports and counters, applied at a
  crossing boundary, with the C header `sw/khb_regs.h`.
- Build options `TRIPLICATE` (three copies or one) and `SCRUBBER`. Without the scrubber a quarantined bank stays out of
  service until reset.

## Cluster compressor

The cluster compressor `khb_cluster_top` is a block of its own that sits behind the hit buffer's output link, or any
sender of its link protocol and event format. It passes service words through and replaces the record words of every
event by cluster fields packed into 62-bit payloads. Its specification is `doc/cluster.rst`.

```
 in link (64 bit, 2 VC) ──► receiver (8 + 8 words, parity) ──► service words ───────────────┐
 in_ready ───────────────►      │                                                           ▼
                                ▼                                                     transmitter ──► out link
                           parser ──► finder (2 contexts, 64 seed keys each, store) ──► emitter ──► packer ──┘
                              │  └──────────── records past 64 ─────────────────────────┘
 APB ──► registers (control, status, counters)
```

- A credit-based receiver of 8 + 8 words that grants its credits only while the sender's `ready` is high, and a
  transmitter with the hit buffer's channel rules.
- Greedy clustering of the records of one event around the oldest seed whose 3 x 3 window holds them, one record per
  cycle against every seed in parallel, with two contexts so that one event is clustered while the previous is sent.
- Head, member, raw and empty fields with an error bit each, exactly one field per announced record whatever the input
  or a single upset did, and a bypass mode switched at an event boundary.
- Triplicated control state and output framing (word types and summary counts) in the default build, parity on the
  receiver buffers, the context store and the seed keys, and `TRIPLICATE=0` for single copies. The C header is `sw/khb_cluster_regs.h`.

## Repository

| folder | contents |
| --- | --- |
| `rtl/` | design sources, `khb.f` and `khb_cluster.f` (designs) and `khb_checkers.f` and `khb_cluster_checkers.f` (bound checkers), lint waivers and format flags |
| `dv/` | reference model, testbenches and tests, coverage, proofs, gate-level runner, mutants, and in `dv/cluster/` the compressor's model and tests |
| `syn/` | synthesis, timing and three-copy check, and in `syn/pnr/` the layout configuration, SDC and wrappers |
| `doc/` | specifications `interface.rst` and `cluster.rst`, review findings `design_review.rst`, verification and layout `verification.rst`, `cluster_verification.rst` and `cluster_formal.rst` |
| `sw/` | C register headers |

## Running

The tools are Verilator 5.052, slang, Verible, Yosys 0.69 with `read_slang`, SymbiYosys with yices, boolector and bitwuzla,
eqy, Icarus Verilog 13, OpenSTA and OpenROAD-flow-scripts with its ASAP7 platform (`FLOW_HOME`). `.ci/run` installs
cocotb 2.1.0, pytest 9.2.0 and pytest-xdist 3.8.0 with pip. The test command is `make test`.

| target | what it does | CI |
| --- | --- | --- |
| `make lint`, `make elab` | Verible format check, Verilator `-Wall` and slang, and Yosys structural checks, on both builds | yes |
| `make test` | unit tests, and top-level tests of both builds, instrumented for coverage (`COVERAGE=0` for plain builds) | yes |
| `make coverage-report` | line, branch and cover-point coverage of the last `make test` (`make coverage` runs both) | yes |
| `make formal` | SymbiYosys proofs and covers at 2 banks of 16 entries, and the compressor's proofs at contexts of 4 records | yes |
| `make mutants` | every mutant of `dv/mutants/mutants.tsv` against its test | yes |
| `make formal-entry` | bounded run of every entry ghost fact, about ten minutes | no |
| `make synth`, `make timing` | ASAP7 synthesis of both builds, three-copy check, OpenSTA before placement | no |
| `make gate` | default and lite netlists in Icarus from X, three cases each (`make gate-sim` reruns the simulations) | no |
| `make pnr` | OpenROAD layout unit by unit and its result table (`make pnr-report`) | no |
| `make pnr-top` | the whole block flat through global routing, slack at WC and BC and the worst paths across units (`make pnr-top-report`) | no |
| `make synth-cluster`, `make timing-cluster` | the same for the compressor | no |
| `make gate-cluster` | the compressor's netlists in Icarus from X, reset and traffic (`make gate-sim-cluster` reruns them) | no |
| `make pnr-cluster` | OpenROAD layout of the whole compressor | no |

Synthesis, timing, gate level and layout belong to the release sign-off and take from minutes to hours, so they stay
out of CI, and so does `make formal-entry`, which would add about ten minutes to CI. The block has 148,541 cells, so
`make pnr` lays it out unit by unit from one configuration and SDC, every unit whole and at full size with one bank
standing for the four, except the trigger matcher, which runs with a trigger queue of 8 instead of 32
(`KHB_LAYOUT_SIZE`, set only by the layout configuration). The unit layouts give the far side of every port one third
of the period, which does not bound the paths that cross several units without a register, so `make pnr-top` places
the whole block flat at full size and times it after global routing. The compressor has 50,113 cells, so `make
pnr-cluster` lays it out whole with contexts of 32 records instead of 64 (`KHB_CLUSTER_LAYOUT_SIZE`, set only by the
layout configuration). `doc/verification.rst` and `doc/cluster_verification.rst` give the detail of every result
below.

## Measured results

| target | measured | make target |
| --- | --- | --- |
| isolation | quiet columns lose nothing, hot-column drops and flags equal to the model | `make test` |
| loss, at most 0.1% | 0 of 82,124 records dropped over 20,000 crossings | `make test` |
| latency, 48 and 64 cycles | first event word after 12 cycles at most and service reply after 32 at most in the target cases | `make test` |
| upsets | 793 single flips, all 514 events and 2,083 records equal to the model | `make test` |
| double errors | every double error that reaches an event flagged and counted | `make test` |
| pointer copies | 1,024 wrong pointer-copy and 290 binding-copy values, output equal to the model | `make test` |
| coverage, 90% | lines 99.8%, branches 99.5%, every cover point hit | `make coverage` |
| formal | pointer copies, trigger order, matcher records, header bound, single flips, scrub write-back and the bank's shape and held words proved, entry path bounded to 84 cycles | `make formal` |
| entry ghost | every entry fact of both banks bounded to 30 cycles from reset | `make formal-entry` |
| mutants | 30 rows of the hit buffer, 28 killed, M19 waived, M33 equivalent (M01, M06 and M26 retired with their lines) | `make mutants` |
| three copies | 36 registers, 318 bits, 954 flip-flops, three per bit | `make synth` |
| clock, 320 MHz | setup slack +151.2 ps and hold +32.3 ps before placement | `make timing` |
| gate level | both netlists from X, control outputs known in every cycle after reset, APB reads with their one wait state and writes other than READBACK without one, overlapping windows with refusals, a data-word flip and 80 crossings of random traffic equal to the model | `make gate` |
| layout, 320 MHz | every unit routed with no DRC at WC and BC (the matcher with a queue of 8, and the matcher, release and scrubber at the RTL before held crossings), worst setup slack +21.1 ps (registers, WC) and worst hold slack +9.3 ps (bank, WC) | `make pnr` |
| layout of the whole block, 320 MHz | flat through global routing, 131,771 cells, setup +0.1 ps and hold +59.8 ps at WC and +547.8 / +25.5 ps at BC, the worst path across units from ingress to index, +65.4 ps on the APB port path from `paddr` to `pslverr` | `make pnr-top` |

The cluster compressor, with the targets of its specification:

| target | measured | make target |
| --- | --- | --- |
| throughput, 1 word per cycle | 1.000 input words per cycle for steady events of 1, 8, 32 and 64 records | `make test` |
| throughput of a mix, 0.5 | 0.524 input words per cycle for 64 and 1 records alternating | `make test` |
| latency, 8 cycles | header 6 to 7 cycles after the last announced record | `make test` |
| compression, half | 834 payload words for 1,768 record words (0.472) | `make test` |
| service wait, 64 cycles | 40 cycles at most (41 in the lite build) | `make test` |
| lossless and upsets | every event equal to the model and every record recovered, flips in every register copy, buffer, store word and seed key flagged where they change an event, and no flip of a held word type or summary count reaching the output | `make test` |
| coverage, 90% | lines 100% (868), branches 99.6% (283 of 284), every cover point hit | `make coverage` |
| formal | records once, field count, event order, output credits and a send bound proved by k-induction at contexts of 4 | `make formal` |
| mutants | 30 rows, 26 killed, 3 proved equivalent by eqy, M63 proved so before the finder's last two changes | `make mutants` |
| three copies | 23 registers, 369 bits, 1,107 flip-flops, three per bit | `make synth-cluster` |
| clock, 320 MHz | 50,113 cells, setup slack +664.7 ps and hold +12.6 ps before placement | `make timing-cluster` |
| gate level | both netlists from X, control outputs known after reset, clustered, raw and overflow traffic equal to the model | `make gate-cluster` |
| layout, 320 MHz | whole with contexts of 32, 37,199 cells, no DRC, setup +408.0 / hold +63.2 ps at WC and +706.6 / +34.4 ps at BC | `make pnr-cluster` |

## Known issues

- Command decoder: the triplicated command decoder with configuration scrubbing, a second block usable on its own
  like the cluster compressor, is not built yet.
- Audit paused by held crossings: the accounting audit trusts no index pass during which a crossing was held past
  its slot deadline, because a held crossing keeps usage and entries that no slot shows. While copies keep falling
  behind their deadlines (the output throttled near latency 500), usage lost to a double error in a slot's column
  counts is not restored, and the column can be refused below its reserve until a pass without a hold (design
  review HD-5).
- Entry invariant: the ghost owner of every bank entry is checked only to 30 cycles from reset (`make formal-entry`),
  because no run of its induction step decided within 18 minutes with any solver tried. The bank's shape and held link
  words are proved unbounded, the reuse of a spliced entry is only covered, and the path from admission to release is
  bounded to 84 cycles.
- Refused records that wait: a record that will be refused still waits for an entry like an admissible one within
  a cycle or two of a usage return or an audit reload, and in a few narrower cases that the specification lists
  (design review R3-7). Waiting holds back the other columns for up to 16 admission cycles.
- Refusal at the decision: a record taken without waiting is refused when no entry is unreserved, even if a QUOTA or
  THRESHOLD change at the boundary next to its take, or a bank returning to service, would admit it (design review
  R3-15).
- Isolation at the shortest latency: the target is measured at latency 150. At latency 4, with the quiet columns at
  0.25 records per crossing, a model of the take rule outside the suite left a quiet record late in about one run of
  100 crossings in four, from round robin over six admission cycles per crossing alone. `top_isolation` runs at 0.1.
- Banks out: each bank in service admits only about two records per crossing, because it refills its prefetch only
  after the appends that emptied it.
- Uncounted double errors: one in a free-list register of a bank already quarantined, or in a trigger-queue entry that
  holds no trigger, is not counted in UNCORRECTABLE. Neither affects a record, and no test deposits one.
- Unreached RTL: the default arms of the scrubber's rebuild and audit state machines, and the free-list head arm for a
  pop in flight on the tail while a splice writes its link, which only an upset that the code cannot detect reaches
  (asserted in simulation, its proof undecided). Release keeps the splices of a held return apart from those of a
  release, but no test has both waiting on one bank at once, because a bank accepts a splice before the next one
  comes with today's append timing. The common unit testbench is not measured for coverage.
- Macro timing: the fake macros have one typical liberty corner, used at WC and BC.
- Gate level: only a data word receives an upset in the netlists. Link, index and pointer-copy flips run at RTL only.
- Mutant M19: waived by reasoning and not proved by eqy, because every reset starts the relink sweep.
- Burst latency: later events of a burst of window-4 triggers wait for earlier ones, so `top_load::trigger_bursts`
  asserts the 48-cycle figure from the cycle the link is free.
- Unit layouts at the RTL that ships: the matcher, release and the scrubber changed with held crossings, and their
  unit layouts (`make pnr`) and the flat layout of the whole block (`make pnr-top`) were not run again. The matcher
  grew from 46,841 to 71,590 cells after synthesis, past what its layout with a queue of 8 was sized for. The index and
  admission were laid out again at the RTL that ships.

None of these issues loses or corrupts a delivered record, and none hangs the block. A record that is lost is counted in LATE or REFUSED, and a refused record also sets
its truncation bit.

Known issues of the cluster compressor:

- Unprotected data in flight: the data bits of the header and summary words held in a context, of the word and
  record in the parser's request, of the finder's compare and write stages with their valid bits, and of the entries
  of the emitter's field queue and the packer's word queue carry no parity. An upset there can send a wrong header or
  record, or lose a record as an empty field, without a flag. An upset of a field's kind or hit map changes its
  length, so a receiver misreads the later fields of that event, but it still finds the next event, because word
  types and summary counts are voted. The output word register, the STATUS bits and the counters are single
  registers.
- Lite build counts: the emitter's announced and sent counts are single registers, so an upset of them can end an
  event short or pad it with empty fields until the count wraps. The lite cases of `cluster_counts` that show it are
  expected failures.
- Records past the 64th: an upset in the receiver buffer that turns such a record word into a header or summary cuts
  its event after the summary has left, and the lost records become empty fields with their error bit clear, so only
  PARITY_ERRORS and FORMAT_ERRORS show it.
- Unreached RTL: the store wrapper's arm for a read of the address written in the same cycle, which does not occur
  because a context is read only after its last write.
- Chain test: the hit buffer feeding the compressor records no coverage.
- Mutant M63: its eqy proof ran on the finder before the seed keys were reset and the announced counts voted, and
  its rerun on the finder that ships did not finish in time. Neither change touches the loop it mutates.

Without upsets none of these issues corrupts a delivered record or hangs the compressor. An upset in a protected
register, buffer or store word is outvoted or flagged, and the upset tests saw no hang. An upset in a word in flight
can change one event without a flag. In the default build a single upset anywhere but in the output word register
leaves the framing of the output intact.
