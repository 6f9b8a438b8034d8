# Koshiki-HB

Koshiki-HB is a radiation-tolerant hit buffer and trigger matcher for the end-of-column periphery of a hybrid pixel
readout chip. It takes 40-bit hit records from 16 pixel columns, holds up to 4,096 SECDED-protected records in four
banks for a programmable trigger latency of up to 500 bunch crossings, and sends the records of every triggered window
as one event on a 64-bit link that also carries register readback and upset reports on a second virtual channel. It
runs on one 320 MHz clock, eight cycles per 40 MHz bunch crossing.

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
  threshold of 1/16 to 8 times the free pool, with a quota per column. A refusal never stalls another column.
- Four banks of 1,024 records with SECDED data and link words, a coded free list per bank and O(1) release of a
  crossing by splicing its lists onto the free lists.
- A 512-slot crossing index, SECDED per codeword, on a fixed 8-cycle port frame.
- Triplicated phase, crossing pointers and trigger-queue bindings, read through one majority gate per bit and rewritten
  every cycle.
- A 32-deep trigger queue, windows of 1 to 4 crossings, and read-once crossing runs shared by overlapping windows.
- One 64-bit output with event and service virtual channels, credit flow control, and at least one service word in
  eight under load.
- A scrubber with one walker per bank data RAM, per bank link RAM and for the index, corrected write-back in idle
  slots, an audit of the usage counters and free counts against the index, and bank quarantine with a whole-bank
  rebuild once no list can refer to the bank.
- APB registers for latency, window, quotas, threshold, scrub interval, readback, reports and counters. Software sees
  the block through `sw/khb_regs.h`.
- Build options `TRIPLICATE` (three copies or one) and `SCRUBBER`. Without the scrubber a quarantined bank stays out
  of service until reset.

The interface, register map and error behaviour are specified in `doc/interface.rst`. The review findings and the
tests that cover them are in `doc/design_review.rst`, and the coverage measure and cover points in `doc/verification.rst`.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | design sources, `khb.f` (design) and `khb_checkers.f` (bound assertion checkers), lint waivers |
| `dv/model/` | transaction-level reference model of the block |
| `dv/tb/`, `dv/tests/` | top-level cocotb testbench and tests |
| `dv/unit/` | unit testbenches of the common modules, bank, admission with the index, ingress, matcher, output, registers, scrubber and timebase |
| `dv/coverage/` | coverage switch of the simulation builds, coverage report and its exclusions |
| `dv/formal/` | harness that builds the entry-holding units and the timebase at the proof size |
| `dv/mutants/` | mutant table, its draw script, its runner and the equivalence proof of a surviving mutant |
| `syn/` | Yosys synthesis script, SDC, OpenSTA script, cell report and three-copy check |
| `doc/` | specification and design review |
| `sw/` | C register header |

## Running

The tools are Verilator 5.052, slang, Yosys 0.69 with `read_slang`, eqy, OpenSTA, the ASAP7 platform of
OpenROAD-flow-scripts (`FLOW_HOME`), Python 3.11 with cocotb 2.1.0, pytest and pytest-xdist. `.ci/run` installs the
Python packages.

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default build and the build with `TRIPLICATE=0 SCRUBBER=0` |
| `make elab` | Yosys reads both builds and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | every unit and top-level test, both builds, fixed seeds, random initial state, assertions on |
| `make coverage` | runs every test with instrumented builds (`KHB_COVERAGE=1`) and reports line, branch and cover-point coverage of the design, failing below 90% of lines or branches, on a cover point never hit or on missing data |
| `make coverage-report` | the same report from the data of an earlier `make test KHB_COVERAGE=1` |
| `make mutants` | applies the mutants of the units in `dv/mutants/units.txt` to copies and runs their tests |
| `make synth` | maps both builds to the ASAP7 RVT slow-corner cells and the platform's fake RAM macros, reports cells per unit, and fails unless every triplicated register keeps three flip-flops per bit (one in the lite build) |
| `make timing` | OpenSTA times the default netlist at 3,125 ps, slow corner, data pins only with an ideal clock, and fails on negative setup slack |
| `make formal-elab` | reads the proof harness at 2 banks of 16 entries with Yosys |

The test command is `make test`. `make synth`, `make timing` and `make formal-elab` run outside CI.

## Measured results

Simulation figures come from `make test` (cocotb on Verilator, fixed seeds), in the default build unless the line says
otherwise. The lite build (`TRIPLICATE=0 SCRUBBER=0`) runs the same tests except those that need the scrubber or three
copies.

| target | requirement | measured | test |
| --- | --- | --- | --- |
| isolation | 15 quiet columns lose nothing, the hot column's drops equal the model's and are flagged | quiet columns dropped 0; hot column refused 1,470 of 2,022, equal to the model, and flagged in 188 of 270 events, equal to the model (lite: 1,469, 194 of 261) | `top_targets::isolation` |
| loss | at most 0.1% dropped over 20,000 crossings | 0 of 82,124 records dropped (lite: 0 of 81,309) | `top_targets::loss` |
| event latency | first event word within 48 cycles, service channel saturated | 12 cycles at most over 48 events | `top_targets::event_latency` |
| service latency | reply within 64 cycles, event channel saturated | 32 cycles at most, PREADY held up to 4 cycles | `top_targets::service_latency` |
| admission capacity | six records per crossing with every column backlogged | 6.00 records per crossing | `top_load::all_columns_saturated` |
| upsets | one flip every 200 cycles in buffer words, index entries or one pointer copy changes no delivered record | 793 single flips over 20,000 crossings of the loss traffic (data 220, link 219, index 284, pointer copies 70): all 514 events and 2,083 records equal to the model, no event flagged, UNCORRECTABLE 0, no two flips met in one word (0.45 expected per run) | `top_upset_target::upset_target` |
| double errors | every injected double error is flagged | data, link, list, column-count and drop-mask double errors in both builds: every one that reaches an event is flagged in its record word or summary and counted, none is delivered as a clean wrong record | `top_upset_target::double_errors` |
| pointer copies | one corrupted pointer copy never changes the output | 1,024 wrong values in one copy of the phase and the three pointers (402 in phase 7) and 290 in trigger-queue binding copies: output equal to the model, POINTER_DISAGREEMENTS 1,024 and CORRECTED[10] 290, as specified | `top_pointers::pointer_copies` |
| clock | 320 MHz in ASAP7 | worst setup slack +224 ps at 3,125 ps, slow corner, before placement with an ideal clock and no wires (path `paddr` to `prdata`); every unit met | `make timing` |
| three copies | three surviving copies of every triplicated register | 36 registers, 318 bits, 954 flip-flops, three per bit (lite: one per bit) | `make synth` |
| coverage | 90% of lines and of branches of the design, every cover point hit | lines 1,534 of 1,538 (99.7%), branches 653 of 657 (99.4%), both builds and the unit tests merged; 27 of 35 cover points hit, 8 never hit (see known issues) | `make coverage` |

The lite build runs the same loss traffic with 807 single flips in memories only (`top_upset_target::upset_target_lite`).
Without a scrubber a flip stays in its word until the word is read and rewritten, so flips accumulate in words that
are never read again. The run shows that every delivered record still equals the model, that the two flips that met in
one word were rewritten by appends before any read, and that at the end the memories hold exactly the flips the test
left in them (10 single flips).

Synthesis (`make synth`) gives 108,132 cells with 15,233 flip-flops and 63 macros (32 `fakeram_256x64`, 31
`fakeregfile_128x64`) in the default build, and 99,768 cells with 13,753 flip-flops in the lite build. The trigger
matcher is the largest unit with 43,238 cells.

Walker passes at SCRUB_INTERVAL 0 under the loss traffic take 2,490 cycles (data), 3,478 cycles (link) and 1,404 cycles
(index), measured by `top_upset_target::upset_target`.

`make mutants` applies the one-line faults of `dv/mutants/mutants.tsv` (deliberate test bugs) to copies of the tree. The
first 30 were drawn by `dv/mutants/draw.py` from the seed `koshiki-first-draw` before the scrubber existed, and M31 to
M34 from the scrubber's files with the seed `koshiki-scrubber-draw`. M32 survived its first test
(`audit_repairs_usage`) and is killed by `top_load::quota_change_pool_full`, which is now its test. M33 is proved
equivalent to the original by eqy (`dv/mutants/equivalence/prove.sh M33`), because its extra loop pass writes only an
index that does not exist. M19 is waived (see below). Every other mutant is killed by its test.

## Known issues

| item | state |
| --- | --- |
| formal proofs | Not written. `make formal-elab` shows that the harness builds at 2 banks of 16 entries, but the SymbiYosys proofs of the entry and pointer-copy invariants do not exist yet. The same properties run as concurrent assertions in simulation only. |
| layout | `make pnr` does not exist yet. The default build has 108,132 cells, past 40,000, so layout must run at reduced sizes or unit by unit. |
| cover points | `make coverage` fails because 1 of its 35 cover points is never hit: the quarantine cause of a free-count difference at the audit. Seven points that the last `make coverage` run missed are now hit by new cases in their own instrumented runs, and `make coverage` has not been run again. `doc/verification.rst` says what the last one lacks. |
| miscorrected list count | `top_quarantine::audit_miscorrected_list_count` fails as expected: a three-bit upset of a list codeword that decodes as a single error trips the index checker's `list_matches_writes` assertion at the first read of the word, before the audit can find the free-count difference. |
| free-list registers in one cycle | `top_quarantine::free_list_registers_same_cycle` fails as expected in both builds: double errors in the free-list head, tail and count registers of three banks, deposited in one cycle, quarantine all three banks, but UNCORRECTABLE[11] counts one word instead of three. |
| undetected free count | `top_quarantine::audit_free_count_difference` fails as expected: a valid codeword of a lower count written into a bank's free-count register trips the bank checker's `entries_conserved` assertion in the next cycle, before the audit can find the free-count difference. |
| protocol error count | `dv/unit/ingress::protocol_error_flood` fails as expected: with more than 255 records sent without a credit waiting for their pulse, the rest are not counted, so PROTOCOL_ERRORS ends below the number of records sent. |
| unreached RTL | The default arm of the scrubber's rebuild state machine can never be taken, the default arm of the audit state machine only after an upset of its state, and a bank's free-list pop on the tail entry one cycle after its issue while a splice writes that entry is reached by no test. The common unit testbench does not take the coverage switch, so its runs are not measured. |
| timing | Measured before placement only, with an ideal clock and no wire delays. The fake macros' liberty files have one typical corner, so macro paths in the slow-corner figure use typical macro timing. The index read-slot register drives 140 fF with a 1 ns slew before buffering. |
| RAM read during write | The 1R1W wrapper's simulation model returns the old word on a read of the address written in the same cycle. The platform's macro files do not define this behaviour. |
| usage counter upset | A double error in a usage counter is counted and the shared count is recounted to follow the stored value, but the column keeps the wrong usage until the next trusted audit pass (until reset in the lite build). No test deposits one, and the audit checker's assertion that no reload happens without lost column counts would fail on that reload. |
| prefetched link word | A double error in the link word of an entry that is already in a bank's prefetch quarantines the bank, although the word is never read again (design review S-5). |
| walker pace | The data and link walkers of a bank share one scrub request, so their passes take about twice the plan's 1,200 and 1,700 cycles, and the expected number of two flips meeting in one word is 0.45 per 20,000-crossing run instead of about 0.25 (design review S-6). |
| admission pace with banks out | A bank refills its two-entry prefetch only after the appends that emptied it, so with every column backlogged admission takes about two records per crossing for each bank in service (2.02 with one bank, 4.00 with two, measured by `dv/unit/admission::banks_out_full_rate`). The other records wait in the column FIFOs. |
| mutant M19 | Waived as equivalent by reasoning, not proved by eqy: the reset value of the bank's `head_pending` is never observed because every reset starts the relink sweep (`dv/mutants/waived.tsv`). |
| burst latency | In bursts of back-to-back triggers of window 4, later events wait for earlier ones on the link. `top_load::trigger_bursts` asserts the 48-cycle figure from the cycle the link is free of earlier events and reports the raw figure from the window's close. |
| CI time | `.ci/run` takes longer than the ten-minute aim, most of it in the mutant runs and the two 20,000-crossing upset runs. |
