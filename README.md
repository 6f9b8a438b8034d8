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
tests that cover them are in `doc/design_review.rst`.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | design sources, `khb.f` (design) and `khb_checkers.f` (bound assertion checkers), lint waivers |
| `dv/model/` | transaction-level reference model of the block |
| `dv/tb/`, `dv/tests/` | top-level cocotb testbench and tests |
| `dv/unit/` | unit testbenches of the common modules, bank, admission with the index, matcher, output and scrubber |
| `dv/formal/` | harness that builds the entry-holding units and the timebase at the proof size |
| `dv/mutants/` | mutant table, its draw script, its runner and the equivalence proof of a surviving mutant |
| `syn/` | Yosys synthesis script, SDC, OpenSTA script, cell report and three-copy check |
| `syn/pnr/` | layout flow configuration and SDC, flat-port wrappers of the units, result table script |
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
| `make mutants` | applies the mutants of the units in `dv/mutants/units.txt` to copies and runs their tests |
| `make synth` | maps both builds to the ASAP7 RVT slow-corner cells and the platform's fake RAM macros, reports cells per unit, and fails unless every triplicated register keeps three flip-flops per bit (one in the lite build) |
| `make timing` | OpenSTA times the default netlist at 3,125 ps, slow corner, data pins only with an ideal clock, and fails on negative setup slack |
| `make formal-elab` | reads the proof harness at 2 banks of 16 entries with Yosys |
| `make pnr` | lays out every unit with the OpenROAD flow, one after the other, and prints the table of their results (`make pnr UNITS="bank index"` runs a subset, `make pnr-report` prints the table again) |

The test command is `make test`. `make synth`, `make timing`, `make formal-elab` and `make pnr` run outside CI.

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

## Place and route

`make pnr` lays out the block with the stock OpenROAD flow for ASAP7, one unit at a time, and
`syn/pnr/pnr_report.py` then reads the reports of every run and prints one table. Every unit runs
from the same `syn/pnr/config.mk` and `syn/pnr/khb_pnr.sdc`, and the make variable `KHB_UNIT`
selects the unit. The full design has 108,707 cells after `make synth`, past the 40,000 cells that
one layout can take, so the block is laid out unit by unit. A unit whose ports are interfaces is
laid out through a wrapper in `syn/pnr/` (`khb_<unit>_flat`) that gives each interface signal its
own port, with the widths and parameters that the unit has in `khb_top`. The four banks are the
same module, so one bank stands for the four. The trigger matcher has 43,165 cells, so its four
sub-units (trigger queue, crossing reader, run table and event builder) are laid out instead, each
at full size with its own flat ports. The logic that the matcher keeps around them (the trigger
skid buffer, the event buffer and run descriptor RAMs and the release gate) is not laid out. Every
other unit is laid out whole and at full size. A run takes its results to `build/pnr/<unit>/` and
always starts from an empty folder.

The flow synthesizes with the slang front end and `-noabc`, maps the RAM wrappers to the
`fakeram_256x64` and `fakeregfile_128x64` macros (`KHB_FAKERAM`) and places the macros with a
halo of 2 um. Timing is checked at two corners, WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C),
on the parasitics extracted from the routed design. Note that the fake macros have one liberty
file, which is used at both corners.

A run passes when the router reports no DRC violation, every signal net with two or more pins has
a wire in the final database, and neither setup nor hold slack is negative at either corner. The
table script fails on a miss and on a report that is missing or cannot be parsed.

### Constraints

The clock is 3,125 ps (320 MHz). A clock uncertainty of 50 ps at setup covers the jitter of the
source and the skew that the flow's clock-tree estimate leaves out, and 10 ps remains at hold.

Every port of a unit meets a register of a neighbouring unit in `khb_top`, or a register outside
the block. The port budgets follow one rule for every unit and every port, with separate minimum
and maximum delays.

| delay | value | reason |
| --- | --- | --- |
| input and output, maximum | 1,040 ps | The neighbouring register, its logic and the route get one third of the period at the slow corner, as at the top level in `syn/khb.sdc`. A path between a port and a register of the unit keeps two thirds of the period and a path from port to port one third. |
| input, minimum | 30 ps | The fastest neighbouring register (DFFHQN at the fast corner) switches about 34 ps after the edge, and no wire delay is credited. |
| output, minimum | -10 ps | A neighbouring register holds for less than 10 ps at the fast corner, and no wire delay is credited. |

Port delays count from the clock edge at one register of the unit (the first that OpenSTA lists),
not from the clock port. The neighbouring registers hang on the same balanced clock tree in
`khb_top`, so their edge arrives with about the same insertion delay. Counted from the clock port,
the insertion delay would be charged to every hold check on an input, which asks for a chain of
hold buffers on every input path, and credited to every setup check on an input. There is no
timing exception in the SDC.

### Results

`make pnr` gave the following, with cells counted after the flow's synthesis (macros included),
the area of the placed instances, and slack in ps.

| unit | size | cells | area (um2) | WC setup | WC hold | BC setup | BC hold | DRC | unrouted | result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| bank | one of four, 8 macros | 4,271 | 6,282 | 226.5 | 17.9 | 646.3 | 13.9 | 0 | 0 | pass |
| timebase | whole | 512 | 86 | 1,455.1 | 56.8 | 1,769.0 | 38.0 | 0 | 0 | pass |
| output | whole | 473 | 80 | 716.6 | 87.1 | 871.3 | 39.0 | 0 | 0 | pass |
| service | whole | 1,128 | 170 | 912.4 | 41.0 | 957.7 | 30.8 | 0 | 0 | pass |
| release | whole | 1,502 | 233 | 382.2 | 35.6 | 725.5 | 28.3 | 0 | 0 | pass |

The admission run was stopped in detailed routing for lack of time. After global routing its worst
slack at WC was 9.9 ps for setup and 6.9 ps for hold, on estimated wires, and its setup path runs
from `audit_reload_column` through the usage reload into the coded register of the shared pool
register. The crossing index, ingress, registers, scrubber and the four matcher sub-units have not
been laid out yet. The bank took 56 minutes on four cores, most of it in detailed routing around
its eight macros, and each of the other units took 6 to 9 minutes.

## Known issues

| item | state |
| --- | --- |
| formal proofs | Not written. `make formal-elab` shows that the harness builds at 2 banks of 16 entries, but the SymbiYosys proofs of the entry and pointer-copy invariants do not exist yet. The same properties run as concurrent assertions in simulation only. |
| coverage | `make coverage` does not exist yet. |
| layout coverage | `make pnr` has laid out the bank, timebase, output, service and release. The admission run did not finish, and the crossing index, ingress, registers, scrubber and the four matcher sub-units have not been run. |
| matcher layout | The logic of the trigger matcher around its four sub-units (trigger skid buffer, event buffer and run descriptor RAMs, release gate) is in no layout. |
| paths through a unit | A unit's port budgets leave one third of the period for a path from an input to an output, and each neighbour may spend two thirds on its side, so passing unit layouts do not prove such a path in `khb_top`. The bank has one (`splice_list` to `scrub_corrected`, its worst setup path at WC). `make timing` times these paths across units, without wires. |
| timing | Measured before placement only, with an ideal clock and no wire delays. The fake macros' liberty files have one typical corner, so macro paths in the slow-corner figure use typical macro timing. The index read-slot register drives 140 fF with a 1 ns slew before buffering. |
| RAM read during write | The 1R1W wrapper's simulation model returns the old word on a read of the address written in the same cycle. The platform's macro files do not define this behaviour. |
| shared count upset | A double error in the shared pool count is never repaired, so decisions above the reserve use a wrong pool count until reset. Reloading it at the end of a trusted audit pass is the intended fix (design review S-4). |
| prefetched link word | A double error in the link word of an entry that is already in a bank's prefetch quarantines the bank, although the word is never read again (design review S-5). |
| walker pace | The data and link walkers of a bank share one scrub request, so their passes take about twice the plan's 1,200 and 1,700 cycles, and the expected number of two flips meeting in one word is 0.45 per 20,000-crossing run instead of about 0.25 (design review S-6). |
| one bank left | Admission with three banks out of service, when six records below the reserve in one crossing can outrun the last bank's prefetch, is neither specified nor tested (design review S-7). |
| quarantine test stimulus | `top_quarantine::quarantine_rebuild` picks the list to break by reading the index list word in the design, and takes the number of records lost behind the break from its count. The model itself only requires that the lost records are a subset with their columns flagged. |
| model of unused slots | The model still places a double error in an index slot that holds no crossing in the next crossing that uses the slot, although the walker rewrites such a slot as zeros. `top_upsets::idle_slot_double_error` deposits far enough ahead for the walker to come first and opens only the UNCORRECTABLE[8] range in the model itself. |
| mutant M19 | Waived as equivalent by reasoning, not proved by eqy: the reset value of the bank's `head_pending` is never observed because every reset starts the relink sweep (`dv/mutants/waived.tsv`). |
| burst latency | In bursts of back-to-back triggers of window 4, later events wait for earlier ones on the link. `top_load::trigger_bursts` asserts the 48-cycle figure from the cycle the link is free of earlier events and reports the raw figure from the window's close. |
| CI time | `.ci/run` takes longer than the ten-minute aim, most of it in the mutant runs and the two 20,000-crossing upset runs. |
