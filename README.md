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
  threshold of 1/16 to 8 times the free pool and a quota per column. Refusals are counted per column, and a refusal
  never stalls another column while every bank is in service (see the known issues for the exceptions). The usage
  counters and the shared count are held in two SECDED-coded words each, so a double error in one word loses nothing,
  and the shared count is recounted exactly within 17 cycles of an uncorrectable counter word.
- Four single-port banks of 1,024 x 47 bits, each with SECDED data and link words and a coded free list. A bank grants
  its ports every cycle among append, read, release, prefetch and scrub, and scrubs take only idle slots. A crossing is
  released in O(1) by splicing its lists onto the free lists, and only once, as overlapping windows share one copy.
- Triplicated phase, crossing pointers and trigger-queue bindings, voted per bit and rewritten every cycle, for a
  latency of 4 to 500 crossings. A 512-slot crossing index, SECDED per codeword, on a fixed 8-cycle port frame.
- A 32-deep trigger queue with windows of 1 to 4 crossings. Events leave in trigger order with the tag in the header
  and the truncation bits and uncorrectable flag in the summary.
- A 64-bit output with event and service virtual channels of 8 credits each, and at least one service word in eight
  when both channels are backlogged.
- A scrubber with a walker and port of its own for each data RAM, link RAM and the index, corrected write-back in idle
  slots, an audit of the usage counters and free counts against the index, and bank quarantine with a whole-bank
  rebuild once no list can refer to the bank. Admission keeps working with one to four banks out of service.
- APB registers for latency, window, quotas, threshold, scrub interval, readback, reports and counters, in force from a
  crossing boundary, with the C header `sw/khb_regs.h`.
- Build options `TRIPLICATE` (three copies or one) and `SCRUBBER`. Without the scrubber a quarantined bank stays out of
  service until reset.

## Repository

| folder | contents |
| --- | --- |
| `rtl/` | design sources, `khb.f` (design) and `khb_checkers.f` (bound checkers), lint waivers and format flags |
| `dv/` | reference model, top-level and unit testbenches and tests, coverage, proofs, gate-level runner, mutants |
| `syn/`, `syn/pnr/` | synthesis, timing and three-copy check, layout configuration, SDC and flat wrappers |
| `doc/` | specification `interface.rst`, review findings `design_review.rst`, tests, proofs and layout `verification.rst` |
| `sw/` | C register header |

## Running

The tools are Verilator 5.052, slang, Verible (`verible-verilog-format`), Yosys 0.69 with `read_slang`, SymbiYosys with
yices and boolector, eqy, Icarus Verilog 13, OpenSTA and OpenROAD-flow-scripts with its ASAP7 platform (`FLOW_HOME`).
`.ci/run` installs cocotb 2.1.0, pytest and pytest-xdist for Python 3.11 with pip at fixed versions. cocotb 2.1, which
the requirements name, is served as 2.1.0, and no package is replaced by another. The test command is `make test`.

| target | what it does | CI |
| --- | --- | --- |
| `make lint` | Verible format check, Verilator `-Wall` and slang on both builds | yes |
| `make elab` | Yosys reads both builds, no latch, loop, undriven or multiply driven net | yes |
| `make test` | unit and top-level tests of both builds, instrumented for coverage (`COVERAGE=0` for plain builds) | yes |
| `make coverage-report` | line, branch and cover-point coverage of the last `make test` | yes |
| `make coverage` | `make test`, then `make coverage-report` | no |
| `make formal` | SymbiYosys proofs at 2 banks of 16 entries | yes |
| `make mutants` | every mutant of `dv/mutants/mutants.tsv` against its test | yes |
| `make synth`, `make timing` | ASAP7 synthesis of both builds, three-copy check, OpenSTA before placement | no |
| `make gate`, `make gate-sim` | default netlist in Icarus from X | no |
| `make pnr`, `make pnr-report` | OpenROAD layout unit by unit, and its result table | no |
| `make formal-elab` | Yosys reads the proof harness | no |

Synthesis, timing, gate level and layout belong to the release sign-off and take from minutes to hours, so they stay
out of CI. CI runs the two steps of `make coverage` itself, and `make formal` reads the harness of `make formal-elab`.
The block is past the 40,000 cells of one layout, so `make pnr` lays it out unit by unit from one configuration and
SDC. Every unit runs whole and at full size, one bank standing for the four, except the trigger matcher, whose four
sub-units are laid out instead. The port budgets give the neighbouring register one third of the period (1,040 ps),
with minimum delays of 30 ps at inputs and -10 ps at outputs for hold.

## Measured results

| target | measured | make target | detail in `doc/verification.rst` |
| --- | --- | --- | --- |
| isolation | quiet columns dropped 0, hot-column drops and flags equal to the model | `make test` | Targets |
| loss, at most 0.1% | 0 of 82,124 records dropped over 20,000 crossings | `make test` | Targets |
| event latency, 48 cycles | 12 cycles at most, service channel saturated | `make test` | Targets |
| service latency, 64 cycles | 32 cycles at most, event channel saturated | `make test` | Targets |
| upsets | 793 single flips, all 514 events and 2,083 records equal to the model | `make test` | Targets |
| double errors | every double error that reaches an event flagged and counted | `make test` | Targets |
| pointer copies | 1,024 wrong pointer-copy and 290 binding-copy values, output equal to the model | `make test` | Targets |
| coverage, 90% | lines 99.8%, branches 99.4%, every cover point hit | `make coverage` | Coverage |
| formal | pointer copies, trigger order, matcher records and scrub write-back proved, entry invariant bounded | `make formal` | Formal proofs |
| mutants | 33 rows, 31 killed, M19 waived, M33 equivalent | `make mutants` | Mutants |
| three copies | 36 registers, 318 bits, 954 flip-flops, three per bit | `make synth` | Synthesis and timing |
| clock, 320 MHz | setup slack +206.3 ps and hold slack +32.3 ps before placement | `make timing` | Synthesis and timing |
| gate level | from X, control outputs known in all 1,539 cycles after reset, traffic case equal to the model | `make gate` | Gate level |
| layout | passes for index, admission, release, timebase, output and service, and for the bank at an earlier RTL | `make pnr` | Place and route |

## Known issues

- Layout: ingress, registers, scrubber, the trigger matcher and the bank at its current RTL have not been laid out yet,
  and admission was laid out before its per-word upset count.
- Entry invariant: `make formal` bounds it to 84 cycles from reset with one-entry lists, so entry reuse and the rebuild
  are not proved.
- Refused records that wait: a record that will be refused can hold back other columns for up to 16 admission cycles,
  so a record behind it can be refused as late with no truncation bit (design review R3-7).
- Refusal at the decision: a record taken without waiting is refused when no entry is unreserved, even if a quota
  change or audit reload in force at its decision would admit it (design review R3-15).
- Banks out: each bank in service admits only about two records per crossing in `make test`, because it refills its
  prefetch only after the appends that emptied it.
- Quarantined free-list registers: a double error there is not counted in UNCORRECTABLE[11]. No record is affected,
  because the bank takes no records and is rebuilt, and no test deposits one.
- Unreached RTL: the default arms of the scrubber's rebuild state machine, which uses every state code, and of its audit
  state machine, reached only after an upset of its state. The common unit testbench does not take the coverage switch,
  so its runs are not measured.
- Macro timing: the fake macros have one typical liberty corner, so macro paths are timed typical at WC and BC.
- Gate level: the traffic case is small (one window, no refusals, no upsets), and the lite netlist is not simulated.
- Mutant M19: waived by reasoning and not proved by eqy, because every reset starts the relink sweep.
- Burst latency: later events of a burst of window-4 triggers wait for earlier ones on the link, so
  `top_load::trigger_bursts` asserts the 48-cycle figure from the cycle the link is free.

Release 1.0 is not reached yet, because units remain to be laid out and the entry invariant is proved only to a bounded
depth that stops short of the reuse of an entry and leaves out the rebuild.
