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
  threshold of 1/16 to 8 times the free pool, with a quota per column. A refusal never stalls another column while
  every bank is in service (see the known issues for the exceptions).
- Four banks of 1,024 records with SECDED data and link words, a coded free list per bank and O(1) release of a
  crossing by splicing its lists onto the free lists.
- A 512-slot crossing index, SECDED per codeword, on a fixed 8-cycle port frame.
- Triplicated phase, crossing pointers and trigger-queue bindings, read through one majority gate per bit and rewritten
  every cycle.
- Usage counters and shared count held in two SECDED-coded words each, so a double error in one word loses nothing,
  and an exact recount of the shared count within 17 cycles of an uncorrectable counter word.
- A 32-deep trigger queue, windows of 1 to 4 crossings, and read-once crossing runs shared by overlapping windows.
- One 64-bit output with event and service virtual channels, credit flow control, and at least one service word in
  eight under load.
- A scrubber with one walker per bank data RAM, per bank link RAM and for the index, each with its own port, corrected
  write-back in idle slots, an audit of the usage counters and free counts against the index, and bank quarantine with
  a whole-bank rebuild once no list can refer to the bank. Admission keeps working with one to four banks out of
  service.
- APB registers for latency, window, quotas, threshold, scrub interval, readback, reports and counters. Software sees
  the block through `sw/khb_regs.h`.
- Build options `TRIPLICATE` (three copies or one) and `SCRUBBER`. Without the scrubber a quarantined bank stays out
  of service until reset.

The interface, register map and error behaviour are specified in `doc/interface.rst`. The review findings and the
tests that cover them are in `doc/design_review.rst`, and the coverage measure, the cover points and the formal proofs
in `doc/verification.rst`.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | design sources, `khb.f` (design) and `khb_checkers.f` (bound assertion checkers), lint waivers and format flags |
| `dv/model/` | transaction-level reference model of the block |
| `dv/tb/`, `dv/tests/` | top-level cocotb testbench and tests |
| `dv/unit/` | unit testbenches of the common modules, bank, admission with the index (alone and with release), ingress, matcher, output, registers, scrubber and timebase |
| `dv/coverage/` | coverage switch of the simulation builds, coverage report and its exclusions |
| `dv/formal/` | proof harnesses, miters and SymbiYosys tasks at the proof size, and their runner |
| `dv/gate/` | gate-level runner and cases for the default netlist |
| `dv/mutants/` | mutant table, its draw script, its runner and the equivalence proof of a surviving mutant |
| `syn/` | Yosys synthesis script, SDC, OpenSTA script, cell report and three-copy check |
| `syn/pnr/` | layout flow configuration and SDC, flat-port wrappers of the units, result table script |
| `doc/` | specification, design review and verification |
| `sw/` | C register header |

## Running

The tools are Verilator 5.052, slang, Verible (`verible-verilog-format`), Yosys 0.69 with `read_slang`, SymbiYosys
with yices and boolector, eqy, Icarus Verilog 13, OpenSTA, OpenROAD-flow-scripts with its ASAP7 platform
(`FLOW_HOME`), Python 3.11 with cocotb 2.1.0, pytest and pytest-xdist. `.ci/run` installs the Python packages.

| command | what it does |
| --- | --- |
| `make lint` | `verible-verilog-format --verify` on every SystemVerilog file under `rtl/` with the flags in `rtl/lint/verible.flags`, then Verilator `-Wall` and slang on the default build and the build with `TRIPLICATE=0 SCRUBBER=0` |
| `make elab` | Yosys reads both builds and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | every unit and top-level test, both builds, fixed seeds, random initial state, assertions on, with instrumented builds that write coverage data (`COVERAGE=0` for plain builds) |
| `make coverage-report` | line, branch and cover-point coverage of the design from the data of the last `make test`, failing below 90% of lines or branches, on a cover point never hit or on missing data |
| `make coverage` | `make test` followed by `make coverage-report` |
| `make formal` | SymbiYosys proofs at 2 banks of 16 entries, one line per property, fails unless every proof passes |
| `make mutants` | applies every mutant of `dv/mutants/mutants.tsv` to a copy of the tree and runs its test |
| `make synth` | maps both builds to the ASAP7 RVT slow-corner cells and the platform's fake RAM macros, reports cells per unit, and fails unless every triplicated register keeps three flip-flops per bit (one in the lite build) |
| `make timing` | OpenSTA times the default netlist at 3,125 ps, slow corner, data pins only with an ideal clock, and fails on negative setup slack |
| `make gate` | synthesizes the default build and simulates its netlist in Icarus from X with the ASAP7 RVT cell models and the project's macro models, one case with traffic, a trigger and register reads against the model and one that checks the control outputs in every cycle after reset (`make gate-sim` reruns the simulations on the existing netlist) |
| `make pnr` | lays out every unit with the OpenROAD flow, one after the other, and prints the table of their results (`make pnr UNITS="bank index"` runs a subset, `make pnr-report` prints the table again) |
| `make formal-elab` | reads the proof harness at 2 banks of 16 entries with Yosys |

The test command is `make test`. CI (`.ci/run`) runs `make lint`, `make elab`, `make formal`, `make mutants`,
`make test` and `make coverage-report`, and prints the time of each. `make synth`, `make timing`, `make gate`,
`make pnr` and `make formal-elab` run outside CI because they belong to the release sign-off and take from minutes
(synthesis, gate level) to hours (layout).

`.ci/run` took 1,716 s in a clean clone on an 8-core machine that was running a layout at the same time, not
counting the pip install: `make formal FORMAL_JOBS=2` 564 s, `make mutants` 573 s, `make test` 528 s (326 tests),
and lint, elab and the coverage report 51 s together. The mutants and the proofs take most of the time, and running
them with more jobs on a machine of their own is what would cut it.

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
| upsets | one flip every 200 cycles in buffer words, index entries or one pointer copy changes no delivered record | 793 single flips over 20,000 crossings of the loss traffic (data 220, link 219, index 284, pointer copies 70): all 514 events and 2,083 records equal to the model, no event flagged, UNCORRECTABLE 0, no two flips met in one word (0.25 expected per run) | `top_upset_target::upset_target` |
| double errors | every injected double error is flagged | data, link, list, column-count and drop-mask double errors in both builds: every one that reaches an event is flagged in its record word or summary and counted, none is delivered as a clean wrong record | `top_upset_target::double_errors` |
| pointer copies | one corrupted pointer copy never changes the output | 1,024 wrong values in one copy of the phase and the three pointers (402 in phase 7) and 290 in trigger-queue binding copies: output equal to the model, POINTER_DISAGREEMENTS 1,024 and CORRECTED[10] 290, as specified | `top_pointers::pointer_copies` |
| coverage | 90% of lines and of branches of the design, every cover point hit | lines 1,629 of 1,633 (99.8%), branches 685 of 689 (99.4%), both builds and the unit tests merged; every cover point of the test plan and every cover property of the bound checkers hit | `make coverage` |
| formal | entry and pointer-copy invariants proved at 2 banks of 16 entries | pointer-copy invariant on the timebase (1 s) and on the 32 trigger-queue bindings (152 s), and the trigger order of the queue (27 s), proved by k-induction of length 1; entry invariant bounded to depth 81 from reset (162 s) and to depth 50 from the rise of `ready` (408 s), which takes in the append, walk and release splice of the first records but not the reuse of an entry, and to depth 50 with the bank walkers and single link upsets (394 s), with a write-to-release cycle and a link write-back of the entry covered at step 48 (see known issues); a scrub write-back never changes the stored word, proved without a bound on the scrub pipeline (`scrub_writeback`, 33 s), its bank ports (`bank_ports`, k-induction of length 3, 2 s) and the single-error correction of the decoder (`secded_upset`, 4 s); records between bank and event proved by k-induction of length 4 on the crossing reader (`reader_copy`, 8 s) and the event builder (`builder_send`, 4 s), and a closed queue head's header on `out_data` within 5 cycles with an event credit on the builder and the output arbiter (`header_bound`, 2 s); 741 s for the target, two tasks at a time on a machine running a layout | `make formal` |
| mutants | every one-line fault of the table killed by its test, at most two waived | 33 rows: 31 killed by their tests, M19 waived by reasoning and M33 proved equivalent by eqy | `make mutants` |
| clock | 320 MHz in ASAP7 | before placement: worst setup slack +206.3 ps and hold slack +32.3 ps at 3,125 ps, slow corner, ideal clock and no wires (path `paddr` to `prdata`), every unit met. After layout: index, admission, release, timebase, output and service pass at WC and BC, see Place and route | `make timing`, `make pnr` |
| three copies | three surviving copies of every triplicated register | 36 registers, 318 bits, 954 flip-flops, three per bit (lite: 318 flip-flops, one per bit) | `make synth` |
| gate level | the synthesized netlist passes one top-level test and, started from X in Icarus, leaves reset with every control output known | default netlist (117,957 cells, 63 macros) in Icarus 13: `ready` rose 1,025 cycles after reset, and `ready`, `column_credit`, `out_valid`, `out_channel`, `pready` and `pslverr` were known in all 1,539 cycles from the end of reset to 512 cycles after `ready` rose and at their reset values in all 16 reset cycles. The traffic case delivered 11 records in one event of window 2, and its 13 event words, 1 readback reply and 71 APB accesses equal the model | `make gate` |

The lite build runs the same loss traffic with 807 single flips in memories only (`top_upset_target::upset_target_lite`).
Without a scrubber a flip stays in its word until the word is read and rewritten, so flips accumulate in words that
are never read again. The run shows that every delivered record still equals the model, that the two flips that met in
one word were rewritten by appends before any read, and that at the end the memories hold exactly the flips the test
left in them (10 single flips).

Synthesis (`make synth`) gives 117,957 cells with 16,150 flip-flops and 63 macros (32 `fakeram_256x64`, 31
`fakeregfile_128x64`) in the default build. The trigger matcher is the largest unit with 43,565 cells. The lite build
has 109,033 cells with 14,537 flip-flops and the same macros.

Walker passes at SCRUB_INTERVAL 0 under the loss traffic take 1,176 cycles (data), 1,584 cycles (link) and 1,404 cycles (index), measured by
`top_upset_target::upset_target`. With one flip every 200 cycles they give an expected 0.25 meetings of two flips in
one word per 20,000-crossing run.

With banks out of service, admission takes 5.97 records per crossing with one bank out, 4.00 with two and 2.02 with
three when every column is backlogged (`dv/unit/admission::banks_out_full_rate`), because a bank refills its two-entry
prefetch only after the appends that emptied it.

The gate-level check simulates the default netlist with the ASAP7 RVT cell models of the platform and the project's
models of `fakeram_256x64` and `fakeregfile_128x64`. No source gives a register or a macro word an initial value, and
the runner refuses a source that does, so every flip-flop and memory word starts at X. The simulation is zero-delay,
because Icarus does not apply the specify blocks.

`make mutants` applies the one-line faults of `dv/mutants/mutants.tsv` (deliberate test bugs) to copies of the tree. The
first 30 were drawn by `dv/mutants/draw.py` from the seed `koshiki-first-draw` before the scrubber existed, and M31 to
M34 from the scrubber's files with the seed `koshiki-scrubber-draw`. M31 left the table when the alternation of the
bank's two walkers was removed and its line was gone. M32 survived its first test (`audit_repairs_usage`) and is
killed by `top_load::quota_change_pool_full`, which is now its test. M33 is proved equivalent to the original by eqy
(`dv/mutants/equivalence/prove.sh M33`), because its extra loop pass writes only an index that does not exist. M30
left the table when the ingress error count was rewritten and its line was gone, and M35 was drawn in its place from
the ingress files with the seed `koshiki-ingress-draw`. M35 changes the reset value of the register in which the
ingress keeps the previous cycle's `ready`. The block never shows it, because `ready` stays low for at least 1,024
cycles after reset, so M35 survived `top_smoke::smoke`. It is killed by the ingress unit test
`credit_grant_after_reset`, which raises `ready` in the first cycle after reset and is now its test. M19 is waived
(see below). The rows that left are listed in `dv/mutants/retired.tsv`, and `draw.py` numbers a new row after the
highest id of the table and that list, so an id is never given twice.

## Place and route

`make pnr` lays out the block with the stock OpenROAD flow for ASAP7, one unit at a time, and
`syn/pnr/pnr_report.py` then reads the reports of every run and prints one table. Every unit runs
from the same `syn/pnr/config.mk` and `syn/pnr/khb_pnr.sdc`, and the make variable `KHB_UNIT`
selects the unit. The full design has 117,957 cells after `make synth`, past the 40,000 cells that
one layout can take, so the block is laid out unit by unit. A unit whose ports are interfaces is
laid out through a wrapper in `syn/pnr/` (`khb_<unit>_flat`) that gives each interface signal its
own port, with the widths and parameters that the unit has in `khb_top`. The four banks are the
same module, so one bank stands for the four. The trigger matcher has 43,565 cells, so its four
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

`make pnr` gave the following. Cells are counted after the flow's synthesis (macros included), with the area of the
placed instances, and slack in ps. The index and release layouts used the RTL that ships. The admission layout used
the RTL before admission reported the number of counter words found in one cycle, which adds a 6-bit count register
behind a 34-bit popcount. The timebase, output and service layouts come from an earlier run, and their RTL has not
changed since. The bank layout used the bank RTL from before its split into three modules, before its two walkers got
their own ports and before its free-list counts, so it does not stand for the bank that ships.

| unit | size | cells | area (um2) | WC setup | WC hold | BC setup | BC hold | DRC | unrouted | result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| index | whole, 28 macros | 11,963 | 9,607 | 97.6 | 62.6 | 567.0 | 25.1 | 0 | 0 | pass |
| admission | whole | 18,530 | 2,397 | 152.2 | 7.5 | 602.6 | 14.3 | 0 | 0 | pass |
| release | whole | 1,714 | 252 | 381.5 | 36.0 | 719.1 | 28.5 | 0 | 0 | pass |
| timebase | whole | 512 | 86 | 1,455.1 | 56.8 | 1,769.0 | 38.0 | 0 | 0 | pass |
| output | whole | 473 | 80 | 716.6 | 87.1 | 871.3 | 39.0 | 0 | 0 | pass |
| service | whole | 1,128 | 170 | 912.4 | 41.0 | 957.7 | 30.8 | 0 | 0 | pass |
| bank (earlier RTL) | one of four, 8 macros | 4,271 | 6,282 | 226.5 | 17.9 | 646.3 | 13.9 | 0 | 0 | pass |

The admission layout passes after two changes to its RTL. The audit reload is registered inside admission and the
usage return from release arrives a cycle ahead and is registered there too, which took the earlier worst path (9.9 ps
of setup slack after global routing, from `audit_reload_column` into the shared count) off the shared-count register.
The index took 88 minutes and admission 81 minutes on four cores of a machine that was also running simulations and
proofs, most of it in detailed routing. The bank took 56 minutes in the earlier run, and each of the other units 6 to
9 minutes. Ingress, registers, scrubber, the four matcher sub-units and the bank at its current RTL have not been
laid out yet.

## Known issues

| item | state |
| --- | --- |
| layout | `make pnr` passes for index, admission, release, timebase, output and service, with every net routed, no DRC violation and no negative slack at WC and BC. Admission was laid out before its per-word upset count. The bank passed only at an earlier RTL and must run again. Ingress, registers, scrubber and the four matcher sub-units have not been laid out, and the logic the matcher keeps around its sub-units is in no layout. |
| formal proofs | The pointer-copy invariant (timebase and trigger-queue bindings), the trigger order of the queue, the records between bank and event and the header bound are proved by k-induction. The entry invariant is proved only to bounded depths, 84 cycles from reset in all, which take in the first write, walk and release splice of an entry but not its reuse by a later pop and append. The harness never builds a crossing list of more than one entry in a bank. The task with the bank walkers reaches the same 50 cycles after `ready` with the scrub write-backs left out of its link RAMs, which two unbounded proofs justify by showing that a write-back rewrites the stored word. Those two proofs hold for single upsets only. The entry proofs have no index walker, audit, quarantine or rebuild. The matcher proofs take the crossing reader and the event builder one at a time, without the run table, and the header bound starts at a closed queue head in front of an idle builder. `doc/verification.rst` gives the depths, run times and what each proof leaves out. |
| refused records that wait | A record that the pool or threshold test, the count of 63 or a recount will refuse still waits for a prefetched entry when none is unreserved, and holds back the columns behind it for up to 16 admission cycles, so a record of another column can reach admission after its crossing closed and be refused as late with no truncation bit (design review R3-7). A record let through without waiting is refused when no entry is unreserved even if a quota change or an audit reload in force at its decision would admit it (R3-15). |
| admission pace with banks out | With every column backlogged and banks out of service, admission takes about two records per crossing for each bank in service. The records wait in the column FIFOs and are taken in later crossings. |
| quarantined free-list registers | A double error in a free-list register of a bank that is already quarantined is not counted in UNCORRECTABLE[11]. The bank takes no records and its free list is rebuilt by the relink sweep, so no record is affected. No test deposits one. |
| unreached RTL | The default arm of the scrubber's rebuild state machine can never be taken, and the default arm of the audit state machine only after an upset of its state. The common unit testbench does not take the coverage switch, so its runs are not measured. |
| timing | `make timing` is before placement, with an ideal clock and no wire delays. The fake macros' liberty files have one typical corner, so macro paths use typical macro timing at every corner, also in layout. |
| gate level | The traffic case of `make gate` is small (one window, no refusals, no upsets), and the lite build is not simulated at gate level. A netlist has no hierarchy, so the testbench runs it without the pointer and walker probes (`KHB_NETLIST=1`). |
| mutant M19 | Waived as equivalent by reasoning, not proved by eqy: the reset value of the bank's `head_pending` is never observed because every reset starts the relink sweep (`dv/mutants/waived.tsv`). |
| burst latency | In bursts of back-to-back triggers of window 4, later events wait for earlier ones on the link. `top_load::trigger_bursts` asserts the 48-cycle figure from the cycle the link is free of earlier events and reports the raw figure from the window's close. |

Release 1.0 is not reached yet: ingress, registers, scrubber, the four matcher sub-units and the bank at its current
RTL have not been laid out, and the entry invariant is proved only to a bounded depth that stops short of the reuse
of an entry and leaves out the rebuild.
