Cluster compressor verification
===============================

The cluster compressor is verified against its own transaction-level
reference model (``dv/cluster/model/khb_cluster_model.py``), written from the
compressor specification and not from the RTL, with cocotb tests on
Verilator. The top-level cases in ``dv/cluster/tests`` run in the default build
and in the lite build (``TRIPLICATE=0``). The finder, the hardest unit, has
its own testbench in ``dv/cluster/finder``. Concurrent assertions and cover
properties sit in the checker modules of ``rtl/khb_cluster_checkers.f``, which
are bound to the units in every RTL simulation.

Tests
-----

``make test`` runs the compressor's cases together with the hit buffer's, on
fixed seeds, from random initial state and with the assertions on. Every
top-level case checks each event twice. The scoreboard compares every output
word with the model, and an unpacker written apart from the model's encoder
turns the payload words back into records and compares them, as a multiset
per event, with the records that were sent. Only the ToT values of pixels
without a hit are left out of that comparison. Every case has a cycle
watchdog.

================================ ===============================================================
test module                      contents
================================ ===============================================================
``cluster_smoke``                a few events and service words
``cluster_registers``            register access, and an APB transfer in the first cycle after reset
``cluster_shapes``               clusters at columns 0 and 15 and regions 0 and 2047, duplicate positions, mixed stamps, events of 0 to 256 records, raw records at every position
``cluster_errors``               every malformed stream of the error table, with its counter
``cluster_flow``                 ``in_ready`` late, falling and rising, words without a credit, credit starvation of each output channel, output credits past 8
``cluster_modes``                bypass switched both ways under back-to-back events
``cluster_reset``                reset in mid-traffic
``cluster_ports``                every port in the first cycle after reset, a reset of the compressor alone, register edges and saturation, service parity, reserved summary bits
``cluster_targets``              the targets below
``cluster_upsets``               flips in every register copy, receiver buffer word, store word and seed key
``cluster_random``               randomized mixes on the seeds amber, birch, cedar, dogwood and elder
``cluster_framing``              flips in one copy of the voted framing of the field and word queues, and in the type and count bits held but never sent, in both modes, with every event's framing checked
``cluster_counts``               flips of the emitter's announced, sent and context field counts in overflow, cluster and raw fields
``cluster_stress``               ``in_ready`` falls at a pending mode change and in overflow records, resets with both channels starved apart, empty and 256-record events under a service flood, malformed words at a hand-over and in overflow, and three storms of every knob on the seeds fir, gum and hazel
``cluster_probe``                cases written from the specification alone: parity failures of held words, waits in the receiver, ``in_ready`` edges and glitches, cuts while the other context drains, counters while they count, array edges that must not join, a lost last flag before a mode change
``dv/cluster/finder``            forwarding between back-to-back records, full clusters, array edges, full contexts, raw records, busy contexts, hand-over under back-pressure, cuts, reset, random events, one request per cycle, a header offered as a context is released, and ``header_ready`` in every cycle
``dv/cluster/model``             the model's cluster rule, field layouts, packing, errors, modes and registers against cases worked by hand
``dv/cluster/tb``                the unpacker against the model's output and against corrupted streams
``dv/cluster/chain``             the hit buffer feeding the compressor from one reset
================================ ===============================================================

The chain test places ``khb_top`` and ``khb_cluster_top`` on one clock and
one reset with the hit buffer's output link wired to the compressor's input.
It checks that both links start, that the compressor's output equals the model
applied to the words that the hit buffer sent, and that every record sent to
the hit buffer in a triggered window comes back from the unpacker. It runs in
both builds, with ``TRIPLICATE`` set to 0 in both blocks and ``SCRUBBER`` set
to 0 in the hit buffer for the lite build.

The upset cases deposit a flip about every 200 cycles. An event must equal
the model or carry a field or summary error bit, every event must hold its
announced number of fields, and the compressor must not stop. The lite build
has one copy of each register, so its upset cases flip only memory words and
seed keys. The lite runs of ``cluster_counts`` flip the single counts and are
expected failures, because the event then no longer holds its announced number
of fields. Their default runs flip one copy and must equal the model.

Faults found by review
~~~~~~~~~~~~~~~~~~~~~~

A read of the RTL against the specification and the probe cases found the
faults below. Each is fixed in the RTL, and its case fails on the RTL before
the fix.

.. list-table::
   :header-rows: 1
   :widths: 40 36 24

   * - fault
     - fix
     - case
   * - A header that found both contexts held was taken into the parser's
       request, so the receiver granted a ninth word and a fall of
       ``in_ready`` sent that header as a cut event.
     - In compressed mode the parser takes a header only while a context is
       free or is freed at that edge.
     - ``cluster_probe::probe_header_waits``
   * - An overflow record was taken into the parser's request before the
       emitter had sent the fields of its context, so a fall of ``in_ready``
       sent it as a field instead of an empty one.
     - The parser takes an overflow record only while the emitter takes
       overflow items.
     - ``cluster_probe::probe_overflow_waits_in_receiver``
   * - An upset of the last flag in the emitter's field queue left the packer
       open, and a mode change then waited for the packer for good.
     - The packer counts as empty while its word queue is empty, and the next
       header closes the open word.
     - ``cluster_probe::probe_lost_last_before_mode_change``
   * - A head whose seed key and stored record both failed counted one in
       PARITY_ERRORS.
     - Each failed check counts.
     - ``cluster_probe::probe_head_double_parity``
   * - The type bits of a header or summary and the record count of a
       summary passed through single registers in the context, the emitter's
       field queue, the packer's word queue and the parser's bypass path, so
       one upset could turn a payload word into a header or change the count
       that a receiver reads.
     - Word types and summary counts are voted on their way to the output
       and taken from the item or the voted counts, never from the word held.
     - ``cluster_framing::framing_context_type_bits``
   * - In compressed mode the record count of a summary reached the emitter
       through the parser's request word and the context's summary word, both
       single.
     - The parser passes the voted count with the summary, and the context
       keeps it in a voted register.
     - ``cluster_framing::framing_context_record_count``
   * - The default netlist, started from X, sent a head field with an unknown
       error bit, because the window compare reads the keys of seeds not yet
       written and the netlist carried one such X into a written key.
     - The seed keys are reset.
     - ``make gate-cluster`` (``traffic_from_x``)

The case with the lost last flag sets ``upset_in_flight`` in the emitter,
packer and link checkers, which turns off every assertion of those checkers
until the next reset, because such an upset is sent unflagged by design. The
cases that flip a word held in a context set it in the finder and record
checkers, and the lite runs of ``cluster_counts`` set it in all five.

The combined stress cases also found a checker fault. The link checker
followed at most three events between hand-over and their last word, but empty
events can fill the emitter's and the packer's queues while service words hold
the link, so four can be in flight. It now follows eight.

Targets
~~~~~~~

The figures were measured by ``make test`` (``cluster_targets``) in the last
CI run and agree in both builds, except the service wait.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - target
     - measured
     - limit
   * - throughput, equal events of 1, 8, 32 and 64 records
     - 1.000 input words per cycle, the sender never waits after the first two events
     - 1
   * - throughput, 64 and 1 alternating
     - 0.524 input words per cycle
     - 0.5
   * - header latency
     - 6 cycles (no records), 7 (1 to 64 records), 6 (65 records)
     - 8 cycles
   * - compression
     - 834 payload words for 1,768 record words (0.472), 108 events
     - half
   * - service wait
     - at most 40 cycles (41 in the lite build)
     - 64 cycles

The compression workload is generated on a fixed seed. Cluster sizes of 1 to
4 regions are drawn with weights 0.4, 0.3, 0.2 and 0.1 inside a 2 x 2 block,
hit pixels per region likewise, a trigger comes in each crossing with
probability 1/40, records of a crossing are shuffled, and ToT values of
pixels without a hit are zero. The service wait is measured with report passes
of 25 words while the event channel is saturated.

Coverage
--------

``make coverage-report`` reports the compressor apart from the hit buffer
(``--block cluster`` of ``dv/coverage/report.py``), over the design files of
``rtl/khb_cluster.f`` and the data files of the compressor's runs, whose names
start with ``cluster-``. The chain test records no coverage. The targets and
rules are those of the hit buffer. Exclusions go in
``dv/coverage/cluster_exclusions.txt``, which holds eight lines of
``khb_pkg``. Six are constant functions evaluated only at elaboration, and two
are crossing functions of the hit buffer that the compressor never calls.

The test plan cover points are the 26 properties of
``rtl/checkers/khb_cluster_plan_cover.sv``, bound to ``khb_cluster_top``.

=========== ==============================================================================
group       cover properties
=========== ==============================================================================
input link  ``in_ready_rises_late``, ``in_ready_falls_mid_event``, ``word_without_credit``
events      ``empty_event``, ``raw_record``, ``full_context``, ``event_cut``, ``overflow_event_closed``, ``overflow_waits_for_emitter``, ``header_waits_for_context``, ``handover_while_filling``, ``empty_field_sent``
mode        ``mode_to_bypass``, ``mode_to_compressed``, ``mode_change_waits``
errors      ``receiver_parity_error``, ``store_parity_error``, ``seed_parity_error``, ``format_error``, ``output_credit_past_eight``, ``vote_disagreement``
link        ``service_beside_event_word``
resets      ``reset_mid_traffic``, ``after_reset_apb``, ``after_reset_output_credit``, ``after_reset_input_word``
=========== ==============================================================================

``header_waits_for_context`` and ``overflow_waits_for_emitter`` watch the word
at the head of the receiver's event buffer, which waits there for a context or
for the emitter.

The compressor's part of ``make coverage-report`` in the CI run given under
CI run time in ``doc/verification.rst`` reached all 868 lines, 283 of 284
branches and every cover point. The branch left is the arm of
``khb_ram_1r1w`` for a read of the address written in the same cycle, which
does not occur because a context is read only after its last write. The
emitter's arm for an announced count reached while overflow records are still
open is reached only by the lite runs of ``cluster_counts``, which upset the
single copy of the emitter's counts.

Synthesis and timing
--------------------

``make synth-cluster`` synthesizes both builds to the ASAP7 slow corner with
the hit buffer's script (``syn/khb_synth.tcl``, top and file list given by
``KHB_SYN_TOP`` and ``KHB_SYN_LIST``), and ``make timing-cluster`` times the
default netlist with OpenSTA against ``syn/khb.sdc`` at 3,125 ps, with an
ideal clock and no wires. The context store maps to ten
``fakeregfile_128x64`` macros. The figures below are for the RTL that ships.

=============== ========== ========== ========= =========
unit            cells      flip-flops cells     flip-flops
                (default)  (default)  (lite)    (lite)
=============== ========== ========== ========= =========
u_finder        34,678     4,292      34,276    4,150
u_rx            5,571      1,133      5,704     1,077
u_emitter       3,615      781        2,927     477
u_packer        3,655      484        3,090     368
u_regs          1,374      202        1,361     198
u_parser        837        197        585       115
u_tx            380        99         328       77
top level       3          0          3         0
total           50,113     7,188      48,274    6,462
=============== ========== ========== ========= =========

Most of the finder's cells are the multiplexers that write and read its 64
seed keys of two contexts and the parallel window compare.

The three-copy check finds the 23 ``khb_tmr_reg`` instances with 369 bits
and 1,107 flip-flops in the default build, three per bit, and one per bit in
the lite build. A single copy that drives a port is named after the port in the
netlist, so the check follows those names, and it fails when one flip-flop
stands for several copy bits.

The worst setup slack is +664.7 ps, on a path from ``paddr`` to ``pslverr``,
whose input and output budgets the SDC sets. Register to register the worst
setup slack is +1,262.7 ps, into a counter of the registers, and the finder's
compare and pick have +1,786.7 ps. The worst hold slack is +12.6 ps, into the
``ready`` register.

After these runs, the emitter and the packer took their output words from one
package function (``framed_word``) in place of two copies of the same lines.
A synthesis of the default build with that change gave the same cells and
flip-flops for both units, 3,615 and 781 for the emitter and 3,655 and 484 for
the packer, and the gate-level cases of the default netlist passed. The finder,
which that change does not touch, came out at 35,332 cells in that run, so the
finder's count varies from one synthesis to the next by about 2%. Timing and
the layout were not run again.

Gate level
----------

``make gate-cluster`` simulates both netlists in Icarus from X, with the
ASAP7 cell models and the project's model of the macro. ``reset_from_x``
checks that ``ready``, ``in_credit_event``, ``in_credit_service``,
``out_valid``, ``pready`` and ``pslverr`` are known in every cycle after reset,
and then credits, a service word, an empty event and register reads.
``traffic_from_x`` passes small clustered events, raw records by flag and by
stamp, an empty event and one event of 70 records with raw records on both
sides of the 64th, with three service words, and compares every output word
with the model. The netlists of the RTL that ships gave these results.

======== ================== ====== ====
netlist  case               result time
======== ================== ====== ====
default  ``reset_from_x``   pass   7 s
default  ``traffic_from_x`` pass   12 s
lite     ``reset_from_x``   pass   6 s
lite     ``traffic_from_x`` pass   9 s
======== ================== ====== ====

The lite netlist first sent a payload word with an unknown bit. The emitter's
overflow record register was not reset, and the merged field multiplexers of
that netlist carried its X into raw fields read from the store. The register
and the seed position next to it are now reset. Later the default netlist sent
a head field with an unknown error bit, because the window compare reads the
keys of seeds not yet written, and that netlist carried one such X into the
parity of a written key. The seed keys are now reset as well.

Layout
------

The compressor has 50,113 cells at full size, past the 40,000 cells of one
layout, so ``make pnr-cluster`` lays it out whole with contexts of 32 records
(``KHB_CLUSTER_LAYOUT_SIZE``, which only the layout configuration sets). The
seed table halves, and the context store maps to five macros. The layout uses
the hit buffer's configuration and ``syn/pnr/khb_pnr.sdc``, with its port
budgets and separate minimum and maximum port delays.

========================= ====== ====== ===== ===== ===== ===== ==== ======== ======
size                      cells  area   WC    WC    BC    BC    DRC  unrouted result
                                 (um2)  setup hold  setup hold
========================= ====== ====== ===== ===== ===== ===== ==== ======== ======
whole, contexts of 32,    37,199 6,536  408.0 63.2  706.6 34.4  0    0        pass
5 macros
========================= ====== ====== ===== ===== ===== ===== ==== ======== ======

Cells are counted after the flow's synthesis, macros included, and slack is in
ps on extracted parasitics. The layout was made from the RTL that ships and
took 62 minutes on six cores beside a CI run and an equivalence proof.

Formal proofs
-------------

``make formal`` runs five SymbiYosys tasks of the compressor beside the hit
buffer's, at the proof size of ``khb_cluster_pkg``
(``KHB_CLUSTER_PROOF_SIZE``: contexts of 4 records). They prove by
k-induction that every record taken by the finder is written once and read
once for a field of its own event, that an event's fields equal its announced
count, that events never interleave on the output, that no output channel
sends more words than credits returned, and that a handed-over event of n
fields has its last word taken within n + ⌊n/7⌋ + 12 cycles with ``ready`` and
an event credit. Each has a concurrent twin in a bound checker that runs in
every compressor case, and each failed against a planted fault in a scratch
copy. ``doc/cluster_formal.rst`` describes the harnesses, their assumptions,
the twins, the planted faults, what the proofs leave out and their run
times.

Mutants
-------

``make mutants`` runs the compressor's 30 rows of ``dv/mutants/mutants.tsv``
(M36 to M65) with the hit buffer's. They were drawn in one draw with the seed
name ``cluster-first`` from ``rtl/cluster``, half in control lines, and
committed before any run. Each row names the test that was chosen for its
file before the run (the finder's unit testbench for the finder,
``cluster_registers::register_access`` for the registers, where no row fell,
``cluster_flow::random_credit_return`` for the transmitter, and
``cluster_random::random_mix_amber`` for the other units). When the RTL
changed, ``dv/mutants/follow.py`` moved each row to the line that still holds
its old text. Two rows survived
their first test, and each now names a new case that kills it
(``cluster_shapes::overflow_behind_context`` for M41 and
``cluster_errors::cut_event_frees_context`` for M50). Four were proved
equivalent by eqy in both builds (``dv/mutants/equivalence/prove_cluster.sh``)
and are listed in ``dv/mutants/waived.tsv`` with the reason. M55 (receiver)
took 127 s on the RTL that ships. M56 and M60 were proved again after the
emitter's field queue took the voted framing, in 130 s and 209 s with both
builds, beside a layout. M63 was proved in 996 s on the finder before its seed
keys were reset and its announced counts were voted. Its rerun on the finder
that ships splits into 2,662 partitions and had not finished when these
figures were written. The other 26 are killed. In the last CI run every row
of both blocks was killed except the six of ``dv/mutants/waived.tsv``.
