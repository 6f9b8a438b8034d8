Verification
============

Koshiki-HB is verified against one transaction-level reference model
(``dv/model``) with cocotb tests on Verilator. Unit testbenches cover the
common modules, the bank, admission with the index (alone and with release),
the ingress, the trigger matcher, the output link, the registers, the scrubber
and the timebase, and the top-level tests
in ``dv/tests`` run in the default build and in the lite build
(``TRIPLICATE=0 SCRUBBER=0``).
Concurrent assertions and cover properties sit in the checker modules of
``rtl/khb_checkers.f``, which are bound to the units in every simulation.
An assertion that looks back n cycles, through ``$past`` or a register copy
without reset, is disabled until ``rst_n`` has been high for n cycles, because
in a reset cycle the pipeline stages still show the state from before the
reset. ``top_reset::reset_after_take`` applies a one-cycle reset one, two,
three, four and five cycles after a take for an open crossing, and checks
that the records sent once ``ready`` rises again come out in their event as
the model expects.

Tests
-----

``make test`` runs every unit test once, at the default parameters, and
every top-level test in both builds, on fixed seeds, from random initial
state and with the assertions of the bound checkers on. Its simulations are
the instrumented builds described under Coverage, and ``make test
COVERAGE=0`` runs plain builds instead. The lite build leaves out the
top-level cases that need the scrubber or three copies of a register, and
runs ``quarantine_until_reset``, ``upset_target_lite`` and
``shared_count_double_error_lite`` in place of their default-build cases.

Targets
~~~~~~~

The block's targets were measured by the top-level tests below,
in cocotb on Verilator with fixed seeds. Figures are for the default build
unless the row gives the lite build.

.. list-table::
   :header-rows: 1
   :widths: 12 26 44 18

   * - target
     - requirement
     - measured
     - test
   * - isolation
     - 15 quiet columns lose nothing, and the hot column's drops equal the
       model's and are flagged
     - The quiet columns dropped 0 records. The hot column had 1,470 of 2,022
       records refused, equal to the model, and was flagged in 188 of 270
       events, equal to the model (lite build: 1,469 refused, flagged in 194
       of 261 events).
     - ``top_targets::isolation``
   * - loss
     - at most 0.1% dropped over 20,000 crossings
     - 0 of 82,124 records dropped (lite build: 0 of 81,309)
     - ``top_targets::loss``
   * - event latency
     - first event word within 48 cycles, service channel saturated
     - 12 cycles at most over 48 events
     - ``top_targets::event_latency``
   * - service latency
     - reply within 64 cycles, event channel saturated
     - 32 cycles at most, with PREADY held low for up to 4 cycles
     - ``top_targets::service_latency``
   * - admission capacity
     - six records per crossing with every column backlogged
     - 6.00 records per crossing
     - ``top_load::all_columns_saturated``
   * - upsets
     - one flip every 200 cycles in buffer words, index entries or one
       pointer copy changes no delivered record
     - 793 single flips over 20,000 crossings of the loss traffic (data 220,
       link 219, index 284, pointer copies 70). All 514 events and 2,083
       records equal the model, no event is flagged, UNCORRECTABLE is 0, and
       no two flips met in one word (0.25 expected per run).
     - ``top_upset_target::upset_target``
   * - double errors
     - every injected double error is flagged
     - Double errors in data, link, list, column-count and drop-mask words,
       in both builds. Every one that reaches an event is flagged in its
       record word or summary and counted, and none is delivered as a clean
       wrong record.
     - ``top_upset_target::double_errors``
   * - pointer copies
     - one corrupted pointer copy never changes the output
     - 1,024 wrong values in one copy of the phase and the three pointers
       (402 of them in phase 7) and 290 in copies of trigger-queue bindings.
       The output equals the model, and POINTER_DISAGREEMENTS reads 1,024 and
       CORRECTED[10] 290, as specified.
     - ``top_pointers::pointer_copies``

Upsets in the lite build
~~~~~~~~~~~~~~~~~~~~~~~~

The lite build runs the same loss traffic with 807 single flips in memories
only (``top_upset_target::upset_target_lite``). Without a scrubber a flip
stays in its word until the word is read and rewritten, so flips accumulate
in words that are never read again. The run shows that every delivered record
still equals the model, that the two flips that met in one word were
rewritten by appends before any read, and that at the end the memories hold
exactly the flips that the test left in them (10 single flips).

Scrubber passes
~~~~~~~~~~~~~~~

At SCRUB_INTERVAL 0 and under the loss traffic, a walker pass takes 1,176
cycles over the data words of a bank, 1,584 cycles over its link words and
1,404 cycles over the index, as measured by
``top_upset_target::upset_target``. With one flip every 200 cycles these
passes give an expected 0.25 meetings of two flips in one word per run of
20,000 crossings.

Admission with banks out
~~~~~~~~~~~~~~~~~~~~~~~~

With every column backlogged, admission takes 5.97 records per crossing with
one bank out of service, 4.00 with two and 2.02 with three
(``dv/unit/admission::banks_out_full_rate``). A bank refills its two-entry
prefetch only after the appends that emptied it, so each bank in service
adds about two records per crossing. The records that are not taken wait in
the column FIFOs and are taken in later crossings.

Register access
~~~~~~~~~~~~~~~

The APB driver of the testbench fails a read whose ``pready`` is high in its
first access cycle or low in its second outside reset, and a write other than
a READBACK write whose ``pready`` is low. The model is given a read in its
first access cycle and a write in the cycle it completes. The cases of
``top_apb`` run in both builds and check every access against the
specification as well as the model. The counter cases deposit double errors
in the check bits of usage-counter words, which UNCORRECTABLE[11] counts in
the cycle after the word is found, so a word found in cycle e is in a read
whose first access cycle is e+2 or later.

.. list-table::
   :header-rows: 1
   :widths: 24 42 34

   * - case
     - stimulus
     - checked
   * - ``reads_back_to_back``
     - 14 reads with no idle cycle between them of ID, STATUS, READBACK,
       REPORT, every writable register after a write and two unmapped
       addresses
     - one wait cycle for every read, the written and fixed values, PSLVERR
       for the unmapped addresses only
   * - ``counter_counts_in_first_access_cycle``
     - four reads of UNCORRECTABLE[11] with no idle cycle, counting in the
       first access cycle of the second and the completion cycle of the
       third, then three reads with a word found in every cycle
     - each read holds the counts before its first access cycle
   * - ``read_write_adjacent``
     - reads and writes of STATUS, PROTOCOL_ERRORS, LATENCY, WINDOW and ID
       alternating with no idle cycle, with a W1C clear, a counter clear, an
       out-of-range write and a write to a read-only register
     - every write completes in its first access cycle and every read in
       its second, and each read shows the write before it
   * - ``read_first_cycle_after_reset``
     - resets of 1 and 4 cycles, reads of LATENCY, STATUS and WINDOW, a
       WINDOW write, its read and a read of ID, set up from the last reset
       cycle on
     - ``pready`` low in every reset cycle, the first read completed in the
       second cycle after reset, reset values
   * - ``reset_in_read_wait_cycle``
     - resets of 1 and 3 cycles starting in the wait cycle of a read, then
       the accesses of ``read_first_cycle_after_reset``
     - the cut read never completes, and the accesses after it as above
   * - ``readback_next_to_reads``
     - READBACK writes between reads of UNCORRECTABLE[11], one counting in
       the cycle the write completes, then READBACK writes with the service
       channel withheld until one waits, and a read right behind it
     - the reply values of the cycles the writes complete, the read set up
       in the cycle after the waiting write completes

Every case passed in both builds with the registered read. Against the RTL
before it, in which a read completes in its first access cycle, every case
failed at its first read.

Trigger bursts
~~~~~~~~~~~~~~

In bursts of back-to-back triggers of window 4, later events wait for earlier
ones on the link. ``top_load::trigger_bursts`` therefore asserts the 48-cycle
figure from the cycle in which the link is free of earlier events, and it
reports the raw figure from the close of the window.

Copies at the slot deadline
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases of ``dv/tests/top_deadline.py`` drive copies past their slot
deadlines, where the crossing is held and copied from the slot word that the
reader keeps. Unless the row says otherwise they return every event credit as
soon as its word arrives. Every record of every event is compared with the
model. A crossing that carries fewer than its admitted records below the run
cap, or is marked lost, fails the case, as does a truncation bit that no
refusal or run cap explains. RUN_CAP_DROPS and CROSSINGS_LOST must read zero
unless the row says otherwise. The dense and one-bank cases,
``deadline_stress`` and ``event_stall_across_deadlines`` failed on the RTL that
cut copies at the deadline.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - case
     - stimulus
   * - ``dense_crossing_latency_500``, ``_496``, ``_492``
     - Eight records on each of the 16 columns, all stamped with one
       crossing, and one trigger of window 1 for that crossing. All 128
       records must be admitted and delivered.
   * - ``latency_drop_under_load``, ``latency_drop_single_records``
     - Latency 500 and window 2, a quota on columns 0, 5, 10 and 15 only, and
       every column backlogged, with clusters of four records every ten
       crossings or two records always waiting. One trigger in phase 2 of
       every crossing, and LATENCY written to 4 at 520 crossings after ``ready``
       rises, followed by 128 crossings of the slew.
   * - ``latency_drop_poisson``
     - Latency 500 and window 2, a quota on columns 0, 4, 8 and 12 only.
       Every column gets Poisson records at 9/16 a crossing, stamped with the
       crossing in which they are made and sent as credits allow, so every
       column falls behind and every admission phase takes a record for an
       open crossing. One trigger in phase 2 of every crossing, and LATENCY
       written to 4 at 520 crossings after ``ready`` rises. The run goes on
       until the trigger pointer is four crossings behind the write pointer,
       so every crossing closed in the slew is checked.
   * - ``dense_walks_latency_480``
     - Latency 480 and window 1. Columns 0, 4, 8 and 12 have a quota of zero
       and always have a record of the current crossing waiting. Every 40
       crossings the other twelve columns send 128 records of one crossing,
       spread over them at random, for 20 such crossings. One trigger in
       phase 2 of every crossing. Every record of the dense crossings must be
       admitted, and every dense crossing whose trigger is accepted must
       carry all 128 records. Triggers that find the queue full are lost as
       the model expects.
   * - ``catch_up_only_when_behind``
     - Latency 20 and window 1, every column backlogged with records stamped
       with the crossing in which they are sent, and one trigger in phase 7
       of every crossing for 300 crossings. The reader never falls two
       crossings behind the trigger pointer, so no phase 2 may be a catch-up
       cycle. ``column_credit`` must show a take in every admission phase of
       the 300 crossings, and every event is compared with the model.
       Triggers that find the queue full are lost as the model expects.
   * - ``one_bank_crossing_latency_480``
     - Latency 480 and window 1. In each of 128 crossings four columns send
       one record each in phase 0, four columns further on every crossing, so
       admission takes them in phases 1 to 4 and the bank pointer is back at
       the same bank for the first take of every crossing. That record is
       stamped with one open crossing, which collects 128 records in one bank.
       The columns and phases of every take are checked, and one trigger for
       the crossing must deliver all 128 records.
   * - ``deadline_stress``
     - Three latencies drawn from 480 to 500 with two decreases, a random
       window with rare changes, Poisson records at 1.5 a crossing, random
       triggers, and dense crossings of 64 to 200 records every 40 to 80
       crossings, about half of them triggered. RUN_CAP_DROPS must equal the
       model.
   * - ``dense_crossing_as_written_500``, ``_496``, ``_492``
     - Latency and window 1 written before ``ready`` rises. In phase 1 of a
       crossing T, 10 to 30 crossings after ``ready``, every column starts
       sending 8 records stamped T as its credits allow, and a trigger comes
       1 to 6 cycles after the trigger pointer reaches T. All 128 records
       must arrive with no truncation bit.
   * - ``one_bank_crossing_as_written``
     - Latency 480 and window 1. Column 0 sends one record stamped A in
       phase 0 of crossing A, and in phase 0 of each of the next 127
       crossings A + k columns 4k to 4k + 3 (mod 16) send one record each,
       that of column 4k stamped A and the others A + k, so A lists 127
       records in one bank. All 509 records are admitted and a trigger on A
       must deliver all 128.
   * - ``event_stall_across_deadlines``
     - Latency 500. No event credit is returned for 100 crossings while
       several dense covered crossings pass their deadlines, then credits
       flow again. Every event arrives complete with crossing_lost clear, and
       records refused while held entries fill the banks are checked against
       the model.
   * - ``slot_reused_while_held``
     - Latency 500, 128 records of crossing T and a trigger on T, then one
       record per crossing from T+509 to T+516, so the write pointer reaches
       the slot of T while T is held. All 128 records of T must arrive.

The cases of ``dv/tests/top_hold.py`` fill crossings with 160, 160 and 128
records at latency 500 and window 1 and trigger them while event credits are
withheld, so the copies cannot start before their deadlines and the crossings
are held.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - case
     - stimulus and check
   * - ``hold_meets_quarantine``
     - A double error in the head link word of a live crossing's list in bank
       b quarantines bank b while a crossing with records in bank b is held.
       Every record of the held crossing arrives, bank b stays out of service
       until the crossing is returned, and it returns to service at least
       1,024 cycles after the credits come back. Default build only.
   * - ``reset_while_held``
     - Reset in mid-traffic with three crossings held, then a held crossing
       with the output flowing and random traffic. Nothing from before the
       reset appears, and every later event carries exactly its records.
   * - ``held_slot_reuse_events``
     - Records appended to the slots of held crossings 512 crossings later,
       and those crossings triggered. Each event carries only the records of
       its own crossings.
   * - ``kept_word_single_error``
     - One flip in each of the six codewords of a held run's kept slot word.
       Every record arrives unflagged, CORRECTED[9] counts and
       UNCORRECTABLE[9] does not, and the usage comes back.
   * - ``kept_word_double_error``
     - A double error in a kept list codeword of bank b and, for the next
       run, in the kept column-count codeword. Exactly the records of bank b
       are missing, with their truncation bits, the summary flag and bank b
       quarantined. The lost usage is restored by the audit in the default
       build only.
   * - ``audit_during_hold``
     - Both words of a usage counter broken while crossings are held. No
       reload comes while any pass meets a hold, and one comes within four
       passes after the returns. Default build only.

Randomized mixes
~~~~~~~~~~~~~~~~

The directed cases keep their subjects apart. The cases of
``dv/tests/top_random.py`` mix them on fixed seeds with readable names (amber,
birch, cedar, dogwood), in both builds, and compare every output word, read value and
PSLVERR with the model.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - cases
     - stimulus
   * - ``random_sweep_amber``, ``random_sweep_birch``, ``random_sweep_cedar``
     - Latency changes from 4 to 500 with jumps both ways, window, threshold,
       quota and scrub interval changes through APB under traffic. Column
       traffic in spells (idle, light, Poisson, one hot column, bursts, floods
       and late records), triggers with gaps and two in one crossing, event
       and service credits withheld, slow or free, and register traffic
       (reads, readback bursts, reports, counter clears, STATUS writes,
       writes to read-only or unmapped addresses, records without a credit
       and credits returned past eight). Birch and cedar also hold the event
       channel for 580 crossings after dense crossings, so crossings are held
       past their slot deadlines.
   * - ``random_upsets_amber``, ``random_upsets_birch``
     - The same stimulus with one single-bit flip every 200 cycles on average
       in data, link, list, count and drop-mask words and, in the default
       build, pointer copies. With the scrubber no single error may be left
       after a final idle pass.
   * - ``random_upsets_dogwood``
     - The upset mix with STATUS read every 64 crossings, and three double
       errors planted under heavy admission in the link word at the head of
       a bank's free list or in the free-list head register, each followed by
       a read of every REFUSED counter.
   * - ``random_reset_amber``, ``random_reset_birch``
     - Two or three resets at random cycles, some with an APB access in
       flight, with a write set up in the last reset cycle completed in the
       first cycle after it and a read in the second, and the reset rules of
       the specification checked for records, triggers and credits sent
       before ``ready`` rises.

Forty further seeds of the upset mix, twenty in each build, agreed with the
model. A bank can leave service at a free-list pop that only a later STATUS
read shows, so the model leaves every admission since the last STATUS read
open while a bank may have left service unseen, and settles them at the next
STATUS read. The testbench gives a take to the model after the other inputs of
its cycle, so the model opens the last cycle it settled again for a take that
comes in after it. ``random_upsets_dogwood`` reproduces both cases in the
default build.

Coverage
--------

``make coverage`` runs the whole test suite with instrumented simulation
builds and then reports line, branch and cover-point coverage. The measure is
the design files of ``rtl/khb.f`` over the unit and top-level tests of both
builds, merged. The bound checkers are not measured, and neither are the
simulation models of the platform macros (``fakeram_256x64``,
``fakeregfile_128x64``), which are not in ``rtl/khb.f``.

The environment variable ``KHB_COVERAGE=1`` adds ``--coverage-line`` and
``--coverage-user`` to every Verilator build of the top-level and unit testbenches. The instrumented
builds are placed in ``build/coverage``, apart from the plain ones, and every
simulation run writes its own data file to ``build/coverage/data``. A run
deletes its data file before it starts, so a run that dies leaves no data.
Toggle coverage is not collected. ``make coverage-report`` reads the data of
an earlier instrumented run (``make test``) without running the
suite again. ``make test`` sets the variable from the make variable
``COVERAGE``, which is 1 unless it is given as 0.

The report (``dv/coverage/report.py``) merges the data files by source line.
The two figures are defined on Verilator's coverage points as follows:

* A line is a source line inside the span of a line or branch point. It is
  covered when one of those points was hit in any run.
* A branch is one arm of an ``if``, an ``else if`` chain, a ``case`` item or a
  conditional operator. It is covered when its point was hit in any run.

Points of one source line from different instances or parameter sets of a
module are merged. Code that no build elaborates has no points and does not
count, for example the other arm of a generate condition that is fixed in
both builds, or the macro tiling of the RAM wrappers, which is compiled only
with ``KHB_FAKERAM``.

The targets are 90% of the lines and 90% of the branches. ``make coverage``
fails below either figure, on a cover point with no hit, and when the data of
the default build, the lite build or the admission, bank, matcher, scrubber
or output unit testbench is missing,
when a design or checker file is missing, when a data file is older than a
source, or when a data file has a line that cannot be read.

Exclusions
~~~~~~~~~~

Every exclusion is a line of ``dv/coverage/exclusions.txt`` that gives the
design file, the line number and the reason. An excluded line takes its line
and every branch that starts on it out of both figures. Only code outside the
scope of the measure, such as a simulation-only guard, or code that can be
shown to be unreachable is excluded. Unreachable code is also reported as a
finding against the RTL. The report fails on an exclusion without a reason, on
a line that the file does not have and on a line that carries no coverage
point.

Cover points
~~~~~~~~~~~~

Every cover property of the bound checkers is counted over all runs, and a
cover property that is never hit fails the target. The test plan's cover
points that no unit checker states are in ``khb_plan_cover``, which is bound
to ``khb_top`` and therefore counts in the top-level tests only.

The plan's cover points and the cover properties that count them are these.
``make coverage`` prints the count of each, per build and for the unit tests,
together with the other cover properties of the checkers.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test plan item
     - cover properties
   * - trigger landing on a crossing as it expires
     - ``trigger_on_expiring_crossing``: a trigger accepted in phase 7 for
       crossing c, the trigger pointer moving past c at the next boundary,
       and then the release of c
   * - back-to-back triggers with overlapping windows
     - ``back_to_back_overlapping_windows``: a trigger accepted for the
       crossing after that of the previous accepted trigger, whose window was
       2 or more
   * - scrub correction meeting a read and a release of the same word
     - ``correction_meets_read`` and ``correction_meets_release`` of the bank
       checker
   * - crossing-counter wrap
     - ``write_pointer_wrap``, and ``trigger_pointer_wrap`` and
       ``expiry_pointer_wrap`` after the write pointer has wrapped once
   * - quota change while the pool is full
     - ``quota_change_pool_full``: the quotas in force change while the shared
       count equals the pool capacity
   * - reset in mid-traffic
     - ``reset_with_column_record``, ``reset_with_trigger_queued`` and
       ``reset_with_word_waiting``: the first reset cycle, with ``ready``
       high, finds a record in a column FIFO, a trigger in the queue or a word
       offered to the output link
   * - an access on every port in the first cycle after reset
     - ``after_reset_column``, ``after_reset_trigger``,
       ``after_reset_output_credit`` and ``after_reset_apb`` (a completed
       transfer)
   * - an access on every port in the first cycle with ``ready`` high
     - ``ready_rise_column``, ``ready_rise_trigger``,
       ``ready_rise_output_credit`` and ``ready_rise_apb``
   * - both output channels backlogged with the service share taken
     - ``service_share_taken_cover``: both channels eligible and the service
       word sent
   * - each quarantine cause
     - a bank in service quarantined by an uncorrectable list codeword read
       by admission, release or the crossing reader
       (``quarantine_admission_list_word``, ``quarantine_release_list_word``,
       ``quarantine_reader_list_word``), an uncorrectable link word read by a
       walk, a free-list pop or a scrub (``quarantine_walk_link_word``,
       ``quarantine_pop_link_word``, ``quarantine_scrub_link_word``), an
       uncorrectable free-list register (``quarantine_free_list_register``),
       an uncorrectable list codeword found by the index walker
       (``quarantine_scrubbed_slot``) and a free-count difference at the
       audit (``quarantine_free_count_mismatch``)
   * - rebuild start and end
     - ``rebuild_started`` and ``rebuild_ended`` (the last entry of the relink
       sweep that a rebuild started)

Results
~~~~~~~

The figures below were measured by ``make test`` and ``make coverage-report``
in a CI run of release 1.0, over 366 tests, none of which failed or was marked
as an expected failure.
Every cover point of the test plan and every cover property of the bound
checkers was hit. The 36 excluded lines are the constant functions that
build the SECDED matrices and the check width (``khb_pkg``,
``khb_secded_encode``, ``khb_secded_decode``). They are evaluated at
elaboration to set parameters and never run during simulation. The scrubber's
top module ``khb_scrubber`` holds only instances and continuous assignments,
so Verilator counts nothing in it, and the report names it as structural.
The unit testbench of the common modules does not take the coverage switch,
so its runs are not measured.

=================================== ================= =================
runs                                lines             branches
=================================== ================= =================
top level, default build            1,779 of 1,789    760 of 769
top level, lite build               1,568 of 1,584    650 of 662
unit tests                          1,705 of 1,745    728 of 755
all runs merged                     1,785 of 1,789    765 of 769
                                    (99.8%)           (99.5%)
=================================== ================= =================

Every unit reaches 100% of its lines and branches except these:

=========== =============== =============== ==================================================
unit        lines           branches        not reached
=========== =============== =============== ==================================================
bank        260 of 261      96 of 97        a free-list pop, one cycle after its issue, on the
                                            free-list tail while a splice writes the tail's
                                            link
common      70 of 70        38 of 39        the X that the 1R1W model returns when its ports
                                            meet, which the RAM checker forbids
scrubber    183 of 186      91 of 93        the default arms of the audit and rebuild state
                                            machines
=========== =============== =============== ==================================================

The bank's free-list arm is reached only after an upset that the code cannot
detect, because a pop of the free-list tail takes the free count to zero at
its issue, and a splice onto an empty list writes no link (design review
DR-2). The bank checker asserts this in every test
(``splice_misses_pop_in_flight``).

The default arm of the rebuild state machine cannot be taken, because its four
states use every code of the 2-bit state. The default arm of the audit state
machine is taken only from one of the three unused codes of its state, which no
test can put there. The X of the 1R1W model is a simulation guard that the
design never reaches, because the ports never meet on one word.

The cover points that the first coverage runs missed are hit by these cases.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - cover point
     - case that hits it
   * - ``quota_change_pool_full``
     - ``top_load::quota_change_exactly_full``. With bank 3 out the pool holds
       2,048 entries, and at threshold 7 columns 0 to 2 take what the
       threshold leaves them, so that column 3 takes the last two entries from
       its reserve. Two quotas then change.
   * - ``ready_rise_column``, ``ready_rise_trigger``,
       ``ready_rise_output_credit``, ``ready_rise_apb``
     - ``top_reset::ports_at_ready_rise``. The case measures the cycles from
       reset to ``ready`` once, resets again and drives every port in the
       cycles up to and including the first cycle with ``ready`` high. A read
       waits in its first access cycle, so the APB transfer that completes in
       that cycle is a LATENCY write.
   * - ``quarantine_release_list_word``
     - ``top_quarantine::release_list_double_error``. The list codeword of a
       crossing that no trigger covers is broken after the crossing closes and
       before its release, with the index walker slowed to one step in 255
       cycles.
   * - ``quarantine_free_list_register``
     - ``top_quarantine::free_list_register_double_error`` in both builds.
       Two check bits of the free-list head, tail and count registers are
       flipped under light traffic, one register after the other and each in
       its own bank, so the data stays right while the bank leaves service.
   * - ``quarantine_free_count_mismatch``
     - ``top_quarantine::audit_free_count_difference`` writes a valid codeword
       of a count 8 lower into a bank's free-count register, as a multi-bit
       upset would leave it, and
       ``top_quarantine::audit_miscorrected_list_count`` flips two count bits
       and one check bit of a live list codeword, which the decoder takes for
       a single error in another check bit. The audit finds the difference at
       the end of its pass in both.

Without upsets the audit finds no difference, and only an upset that no
decoder sees can make one. Such an upset breaks invariants that the bound
checkers assert in every other test (``entries_conserved`` of the bank
checker, ``list_matches_writes``, ``counts_match_writes`` and
``drop_mask_matches_writes`` of the index checker, ``entries_accounted`` and
``mismatch_only_when_unaccounted`` of the audit checker). The two cases above
therefore run with the plusarg ``+khb_undetected_upsets``, which turns off
exactly these assertions and no other, and ``dv/tests/test_top.py`` lists the
cases that get it.

A double error in a usage counter is counted, but the audit checker sees only
the decoded usage, so it cannot tell the reload that repairs such a counter
from a reload that no lost column count explains.
``top_admission::usage_counter_double_error`` and
``top_admission::usage_counter_double_error_twin_intact`` therefore run with the plusarg
``+khb_usage_upsets``, which turns off the audit checker's
``no_reload_without_lost_counts`` and no other assertion.

An instrumented run takes about as long as a plain one, because the
simulations spend most of their time in the Python testbench. When the suite
had 62 top-level simulations, they took 1,670 s instrumented and 2,157 s plain on a shared
machine whose load varied by more than that. ``make test``
followed by ``make coverage-report`` therefore gives the test results and the
coverage report from one run of the suite.

Formal proofs
-------------

The formal proofs run in SymbiYosys on harnesses in ``dv/formal`` that are
read with ``KHB_PROOF_SIZE`` defined, so the package gives 2 banks of 16
entries, 32 crossing slots, a trigger queue of 4 and 16 runs (see the proof
sizes in the interface specification). Each property is one SymbiYosys file and one task. The
harnesses keep all ghost state and every environment assumption. The product
RTL files are read unchanged.

``make formal`` runs every task, one at a time by default (``FORMAL_JOBS``),
because a k-induction task already runs its base case and its induction step
as two solver processes. It prints one line per task with its status, the
depth or induction length, the engine and the run time, and it fails unless
every task passes. A failed, undecided or erroring task fails the target, and
so does a task that runs past its time limit (the timeout in its file, 600
seconds where the file gives none, 1,800 seconds for the three bounded entry
tasks and 2,400 seconds for ``entry_ghost_bmc``). Logs and traces are written to
``build/formal``. ``make formal-elab`` only reads the proof harness at the
proof size with Yosys.

Yosys reads each property as an immediate assertion of one expression, with
explicit history registers where the property spans cycles. The same property
is written as concurrent SVA in a bound checker, which runs in Verilator in
``make test``.
The times below are those of one run of the hit buffer's tasks at the RTL
with held crossings, in two runs side by side of four and two tasks at a time,
beside a run of the top-level tests.

.. list-table::
   :header-rows: 1
   :widths: 18 30 14 22 8

   * - task
     - property
     - engine
     - result
     - time
   * - ``timebase_upset``
     - A wrong value in one copy of the phase counter or the write, trigger
       or expiry pointer never changes an output of the timebase.
     - smtbmc yices
     - proved, k-induction of length 1
     - 1 s
   * - ``queue_upset``
     - A wrong value in one copy of any of the 4 trigger binding registers
       never changes an output of the trigger queue.
     - smtbmc boolector
     - proved, k-induction of length 1
     - 2 s
   * - ``queue_order``
     - Triggers leave the queue in the order they were pushed, each exactly
       once, with the fields they were pushed with.
     - smtbmc boolector
     - proved, k-induction of length 1
     - 2 s
   * - ``entry_owner``
     - Every entry is free, in exactly one crossing list, or being read, a
       walk reads every entry of its crossing once, and a list is spliced
       once, by the release of its crossing or by the held return of its
       hold.
     - abc bmc3
     - bounded, depth 81 from reset
     - 1,102 s
   * - ``entry_release``
     - The same, from the rise of ``ready``.
     - abc bmc3
     - bounded, depth 50
     - 1,221 s
   * - ``entry_scrub``
     - The same, from the rise of ``ready``, with the data and link walkers
       of both banks and single upsets in link words.
     - abc bmc3
     - bounded, depth 50
     - 967 s
   * - ``entry_cycle``
     - One entry is appended, read and spliced within the depth of
       ``entry_release``.
     - smtbmc yices
     - cover reached at step 48, within depth 49
     - 92 s
   * - ``entry_scrub_cycle``
     - The same cycle with the walkers of ``entry_scrub``, with a link
       write-back of the entry's word while it is listed.
     - smtbmc yices
     - cover reached at step 48, within depth 49
     - 101 s
   * - ``entry_hold_cycle``
     - One entry is appended and read, its crossing is held, and the held
       return splices it.
     - smtbmc yices
     - cover reached at step 51, within depth 64
     - 98 s
   * - ``scrub_writeback``
     - A write-back of the data or link scrub pipeline never changes the
       value stored in its word.
     - abc pdr
     - proved, unbounded
     - 17 s
   * - ``bank_ports``
     - Each scrub pipeline of the bank sees every write of its RAM port, is
       granted only a read of its own word in a free cycle, writes back only
       in a free cycle, and gets the decoded word of its own read.
     - smtbmc boolector
     - proved, k-induction of length 3
     - 1 s
   * - ``secded_upset``
     - A single flip in any bit of a data or link codeword decodes to the
       stored word, flagged as corrected and not as uncorrectable.
     - smtbmc yices
     - proved, k-induction of length 1
     - 2 s
   * - ``reader_copy``
     - The crossing reader copies a listed record into the event buffer
       once, inside the range of its run descriptor, or flags its column,
       and a walk reads no entry past the list count or off the links.
     - smtbmc boolector
     - proved, k-induction of length 4
     - 9 s
   * - ``builder_send``
     - Every event whose window covers a run reads each record of that run
       once and hands it to the output as it is stored.
     - smtbmc boolector
     - proved, k-induction of length 4
     - 4 s
   * - ``header_bound``
     - A closed queue head in front of an idle event builder has its header
       on ``out_data`` after at most 5 cycles with an event credit.
     - smtbmc boolector
     - proved, k-induction of length 4
     - 2 s

The run times were measured with ``make formal FORMAL_JOBS=2``, two tasks at a
time, on an 8-core machine that was running a layout at the same time. The
whole target took 741 s then. With the entry ghost tasks (see Entry ghost),
which the table leaves out, it took 770 s in a CI run of release 1.0.

Pointer copies
~~~~~~~~~~~~~~

The pointer-copy property is proved on a miter. Two instances of the unit get
the same inputs, and the harness asserts that every output is equal in every
cycle. In the second instance the D input of every copy flip-flop of every
covered ``khb_tmr_reg`` is cut from the register's next value and connected
to a harness net instead. That net carries the reset value in reset, the
register's own next value otherwise, and in any cycle in which the free
deposit inputs select this copy, a free value. One deposit can land in every
cycle, so the proof covers a single wrong copy at an arbitrary cycle and also
a new wrong copy in every cycle, at most one per cycle. The D inputs are
rewired by ``connect -port`` in the Yosys script of the task (and by
``khb_queue_upset_connect.tcl`` for the queue), after ``proc`` and before
``flatten``. The flip-flops are found by the names that ``read_slang`` gives
them (``$driver$u_upset.u_phase.copy[0]`` and so on), so a renamed register
or instance makes the script fail rather than prove a smaller claim.

=============== ========================================== ==========================================
miter           registers covered                          outputs compared
=============== ========================================== ==========================================
timebase_upset  phase, write pointer, trigger pointer,     phase, boundary, settle, write pointer,
                expiry pointer (three copies each)         trigger pointer, expiry pointer
queue_upset     binding (window and first run) of all 32   head valid, count, and with a valid head
                queue entries (three copies each)          the tag, crossing, window, first run and
                                                           uncorrectable flag
=============== ========================================== ==========================================

``pointer_disagree`` and ``corrected`` are not compared, because they are
meant to report the wrong copy. Both miters are run in the default build only,
because the lite build has one copy of each register. The expiry advance
input of the timebase and every input of the queue are free and shared by the
two instances. This is sound for the whole block: while every output of the
unit is equal, the rest of the block sees the same values and drives the same
inputs back.

Trigger order
~~~~~~~~~~~~~

The order proof follows one arbitrary pushed trigger, chosen by a free input
at its push. The harness records its fields and the number of triggers ahead
of it, counts that number down on every pop, and asserts that the head at the
pop that takes the followed trigger carries the recorded fields with no
uncorrectable flag. Two environment assumptions come from the matcher: a push
finds the queue below 32 entries, and a pop takes a valid head. The queue
checker asserts both in simulation. The event builder pops the queue head and
sends one event per pop, so events leave in trigger order. The builder itself
is not part of the proof.

Matcher records and header bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three proofs cover the path of a record from a bank list to the output and the
time a header waits. Each runs on one unit of the matcher with the other units
replaced by free inputs, so the run table, the trigger skid buffer and the
event buffer RAM are in none of them. Each harness also asserts invariants of
the unit's own state (pipeline, counters and fifo pointers) that make the
properties inductive, and these are proved with them.

``reader_copy`` runs on ``khb_crossing_reader``. The index and bank read data
are free inputs, and no bank model is used. The index answers two cycles after
a granted slot read, and every bank read is answered two cycles later with a
free record, free error flags and a free link word. The copy pointer of the run
table is replaced by a counter of finished runs. A free input picks one run when
its slot is fetched, and further free inputs latched with it pick a bank, a
place in that bank's list and the column of the record at that place. The
followed record is the bank's response to the read at that place of the walk.
The harness asserts the following:

- No walk of the followed run reads a bank more often than the list count in
  its slot, and every read goes to the list head or to the next entry named by
  the previous link word of that bank in the same run.
- A followed record that is written reaches the event buffer in its response
  cycle, at the buffer head, with the record, column and error flag that the
  bank returned.
- A followed record that is neither written nor read with an uncorrectable
  link word (the run cap) gives a run-cap pulse in the next cycle.
- The run's descriptor is written at the index of the run. For a lost crossing
  it has the lost bit and all 16 truncation bits set. Otherwise the followed
  record lies between the descriptor's start and start plus length, or the
  truncation bit of its column is set.

Two assumptions tie the free bank data to the slot. The link word of the
followed record carries the chosen column. While the slot's column counts decode
correctly, the run writes no more records of that column than the slot counts,
counting the followed record until it is written. The index and the banks keep
this agreement between lists and counts, and this proof does not check it.
Note that the walk reads no entry twice only while the list itself holds no
entry twice, which is part of the entry invariant.

``builder_send`` runs on ``khb_event_builder`` with its output fifo. A run
index, its descriptor, its start in the event buffer, a record index below the
descriptor's length and the record's buffer word are free constants. Every
descriptor read of that run returns the descriptor as a valid codeword, the run
table answers the run's start, and every event buffer read of the record's
address returns the word as a valid codeword. All other read data are free, and
the queue head holds until the builder pops it. A free input picks one event at
its header whose window covers the run. The harness asserts that the event
reads the record's address exactly once while it asks for the start of that
run, that the word enters the output fifo in the next cycle without
overflowing it, and that the word handed to the output is the record word made
from the stored word. A descriptor length of at most 256 is assumed, because a
run never holds more.

``header_bound`` runs on ``khb_event_builder`` and ``khb_output``. Its premise
is a valid queue head whose window has closed, that is trigger pointer minus
the trigger's crossing at least the window minus one, while the builder waits
to send a header, so every earlier event has handed all its words to the
builder's 4-word output fifo. From the first cycle of the premise the harness
counts the cycles in which ``ready`` is high and the event channel has a
credit, up to and including the cycle in which the output register takes the
header. The count never exceeds 5, and the header then on ``out_data`` carries
the trigger's tag, crossing and window. The service channel and the credit
returns are free inputs, so a saturated service channel is included. Two
assumptions are made: the queue head holds until it is popped, and the window
stays closed while the header waits. The second excludes a header that waits
512 crossings or more for the last copy of its window, which only an output
stalled for that long allows, because the window then counts as open again
until that copy is complete.

The bound of 5 follows from the pipeline. The fifo holds at most four words
when the premise starts. A full fifo needs one take to give the header a
place and three more before the header's own, five event words in all. The
builder cannot refill a full fifo in two cycles in a row, so a full fifo means
that the event channel has won at most one cycle in a row, and the arbiter,
which gives the service channel a cycle only after seven event words in a
row, gives it none of these five. With three words or fewer the header enters
the fifo at once and needs at most four takes, and at most one service word
comes between them. The harness proves the invariant on the full fifo with the
bound. With a credit in every cycle the header is on ``out_data`` at most five
cycles after the window's last crossing reaches the trigger pointer, which is within the 48 cycles of the specification when the
trigger is already at the queue head at that point and no earlier event is
still being formed. The time
from a trigger's acceptance to the queue head (skid buffer, run creation and
the registered queue head) and waits behind earlier events are not in the
proof. The event latency measured in simulation covers them.

The harnesses also hold cover statements, which ``make formal`` does not run.
A separate cover run of each harness reached a written followed record (step
12), an uncopied one (step 7) and a lost crossing (step 5) in
``reader_copy``, the end of a followed event (step 6) in ``builder_send``, and
a header wait of 5 cycles (step 12) in ``header_bound``, so the bound is
reached.

Entry invariant
~~~~~~~~~~~~~~~

The entry proofs run on ``khb_proof_harness``, which contains the timebase,
admission, the crossing index, two banks, release, the crossing reader and the
data and link walkers of the scrubber. The wrapper ``khb_entry_proof`` drives
reset in the first cycle and plays the run table of the matcher. A trigger
asks for a run of one crossing from the trigger pointer to three crossings
past it, runs are made in crossing order and copied in order, and release of
the expiry crossing waits while its run is still to be copied, as in the
matcher. The event buffer is drained at once. Records and run requests reach
the harness only while ``ready`` is high, and the walkers are enabled by
``ready`` as in the scrubber.

The wrapper also plays the hold gate of the matcher. The oldest run that is
not held decides the gate, and once the slot read of that run has been
granted, its crossing is offered to release as a hold whenever the free input
``deadline_choice`` is high. At the proof size the slot deadline lies 28
crossings (224 cycles) after the write, past every depth, so the free input
stands in for it and a hold can come in any cycle in which the matcher could
ask for one. The reader tells the wrapper when a copy ends, the wrapper says
whether that run is held, and the reader offers the lists of a held run to
release, which returns them, all as in the matcher.

One entry of one bank is chosen at reset by free inputs. The wrapper follows
its owner from the bank's operations: an append of the entry lists it under
the crossing of its record, and a splice of that crossing in that bank frees
it. It asserts the following:

- a free-list pop never takes the entry while it is listed,
- an append never takes it while it is listed, and only from the prefetch,
- a read of the entry is made only while it is listed, by the walk of its own
  crossing,
- a walk of its crossing reads it exactly once,
- a splice whose list has the entry as head or tail is made only while the
  entry is listed under the crossing being released, or, for the splice of a
  held return, while it is listed under the hold being returned, so a list is
  never spliced twice,
- a held return is taken only while a crossing is held.

The wrapper numbers holds and held returns in order. The entry takes the
number of a hold of its crossing while it is listed, and a splice of the held
return frees it only if it carries the number of that return. Because the
splice of a held return can wait behind appends while the next release
splices, a splice belongs to the held return only if it is of the list that
the return took for the bank and that has not been spliced yet.

In simulation, ``khb_entry_checker`` asserts the same of every entry for
pops, appends, reads, walks, holds and splices.

Three bounded tasks check these assertions. ``entry_owner`` starts at reset.
``entry_release`` and ``entry_scrub`` start in the cycle at which ``ready``
rises, and ``entry_scrub`` also turns on the walkers and reports single upsets
on link reads. The cover tasks ``entry_cycle`` and ``entry_scrub_cycle`` start
there too and show that the depths of ``entry_release`` and ``entry_scrub``
take in a full write-to-release cycle. ``entry_hold_cycle`` shows the cycle
of a held crossing, which is longer. The depths and run times are in the table above.
The entry tasks were timed two at a time on a shared machine.
``entry_owner`` and ``entry_scrub`` were last run to the end at the RTL
before held returns moved to phase 3, and their times are from that run.

Start at ready
^^^^^^^^^^^^^^

``ready`` rises 34 cycles after reset, once both banks have run their relink
sweep and the index has cleared its 32 slots. Until then the wrapper passes
no record, run request or walker request to the harness, so no control state
in that cycle depends on the inputs. ``entry_release``, ``entry_scrub``
and the two cover tasks start from that state, and each run derives it again. The
task script simulates the 34 cycles from reset with Yosys ``sim``, every
input unknown (x), and writes the state reached as the initial state
(``sim -w``). Clock enables are first turned into multiplexers
(``dffunmap``), so that an unknown value reaches every register that it could
change. A register that the simulation leaves unknown, such as the record
fields held in the admission pipeline or the entry chosen for the ghost,
starts free. The start state therefore stands for every state that the
design can reach in that cycle, and the proof from it adds no restriction.

The script then requires that ``ready`` is high in the start state and was
low one cycle earlier, and it fails otherwise. A change to the RTL that moves
the rise of ``ready`` therefore fails the tasks instead of starting them from
another cycle. ``entry_owner`` checks the cycles from reset to 46 cycles
after ``ready`` rises and ``entry_release`` the 50 cycles from the rise, so
together they cover the first 84 cycles after reset.

Write-to-release cycle
^^^^^^^^^^^^^^^^^^^^^^

In ``entry_cycle`` a record of column 0 comes in every cycle in which the
harness allows one, a run is made for every closed crossing, and the first
entry of bank 0 is followed. Its cover, a splice of the entry after a read
since its append, is reached 48 cycles after ``ready`` rises. The entry is
appended after 9 cycles, read by the walk of its crossing after 41 and
spliced after 48. A depth of 50 from the rise of ``ready``
therefore includes a full write-to-release cycle, and ``entry_cycle`` fails
if the harness stops reaching one within 49 steps. ``entry_scrub_cycle`` runs
the same with the walkers and cut-downs of ``entry_scrub``. The walkers take
only free cycles, so the entry is again spliced after 48 cycles, and the cover
also asks for a link write-back of the entry's word between its append and its
splice. The reuse of a released
entry is not reached. A spliced entry joins the tail of its bank's free list
behind every other free entry, and at two records per crossing it would be
popped again about 14 crossings later.

``entry_hold_cycle`` runs the same with the slot deadline left free, and its
cover asks for a splice of the entry by a held return after a read. It is
reached 51 cycles after ``ready`` rises. The entry is appended after 9 cycles
and read after 41. Its crossing is held after 44, when the walk has ended but
the copy is not yet complete. The held return waits for phase 3 of the next
crossing and is taken after 50, and the splice follows after 51.
``entry_release`` and ``entry_scrub`` (50 cycles from the rise of ``ready``)
and ``entry_owner`` (46 cycles) therefore take in a hold, but not the held
return of a list.

The following is not reached by any depth of the entry proofs:

- a walk that starts on a held list, because at two records per crossing a
  walk ends before release can hold its crossing,
- a new list of a crossing number whose earlier list is still held, which
  needs the write pointer to come round the 32 slots (256 cycles),
- an upset in a slot word kept by the reader.

These are checked in simulation only, by ``khb_entry_checker``. Walks of
held lists occur in the top-level cases ``deadline_stress`` and
``descriptors_long_stall`` of the default build.

Walkers and upsets
^^^^^^^^^^^^^^^^^^

The walkers of ``entry_scrub`` run at the fastest rate (interval 0, the reset
value), so the data and link ports of each bank are scrubbed in every idle
cycle. The bank writes back only a scrubbed word that decoded as corrected.
The data words read are free values already (see below), so data scrubs write
back. For the link words the task cuts the corrected flag of each link
decoder, so any link read, by a scrub, a pop or a walk, may report a single
upset that the decoder has corrected. The decoded word stays the stored one,
which is what the decoder returns for a single flip in any of its bits
(``secded_upset``). Link scrubs therefore write
back, also when another client has written the same word since the scrub
read it, in which case the bank must drop the write-back.

Whether a write-back is right is proved apart from the entry invariant and
without a bound, in two steps. ``scrub_writeback`` runs on the scrub pipeline
(``khb_bank_scrub``) of each port width with free inputs. Other writes of any
word come at any time, in cycles in which the port is not free, and the
write-back and the scrub read take only free cycles. A read answers two cycles
after its grant with the value stored at the grant unless it is flagged as
uncorrectable, and all other read data are free. The harness follows one word
chosen at reset, keeps its stored value, and asserts that a write-back to that
word writes exactly that value. ``bank_ports`` runs on ``khb_bank`` with every
client input free and asserts that each scrub pipeline gets exactly these
inputs from its RAM port: every RAM write and its address, a scrub grant only
in a free cycle and as a read of the scrubbed word, a write-back only in a
free cycle with the codeword of its value, no other write in a free cycle, and
in the second stage the word, corrected flag and uncorrectable flag of its own
read, decoded. Every write of a link or data word goes through the encoder, so
a write-back stores the codeword that the word already holds. ``secded_upset``
proves at the proof widths that a single flip in any bit of such a codeword
decodes to the stored word, which is what ``scrub_writeback`` takes a read to
return.
``no_write_back_over_newer_data`` and ``no_write_back_over_newer_link`` of
the bank checker are the simulation twins of ``scrub_writeback``. Every
assertion of ``bank_ports`` is also an assertion of the bank checker.

``entry_scrub`` uses this result. The task cuts the enable of each link RAM,
and the wrapper drives it as the bank does, but without the write-back of the
link scrub pipeline. A write-back cycle then leaves the RAM as it was, which
is what the two proofs above show that the write-back does, and the read
register of the RAM keeps its value in a write cycle in either case. Without
this step the unrolled proof carries every stored link word through the scrub
pipeline and back, and a run of it took 203 s to reach frame 32, against
24 s with this step. The bank
still grants the walker reads and the write-back cycles, so the scrub
pipelines, the second read stage and the port grants run as in the design.

The index walker, the accounting audit, quarantine and the rebuild sweep are
not in the harness.

Cut-downs
^^^^^^^^^

The unrolled design is cut down as follows to reach its depth:

- Reset is asserted once, in the first cycle. This removes behaviour.
- The latency is fixed at its minimum of 4 crossings, windows are one
  crossing, and the other configuration fields keep their reset values. This
  removes behaviour.
- Records come from two columns, for the open crossing, and only in the
  first and the last cycle of a crossing, so at most two per crossing.
  Admission takes the banks in turn and each bank keeps two entries
  prefetched, so a crossing list holds one entry at most in each bank. This
  removes behaviour.
- The slot deadline is a free input of the gate (``deadline_choice``), so a
  crossing can be held in any cycle after the slot read of its run has been
  granted, much earlier than 28 crossings after its write. This adds
  behaviour, so it cannot hide a failure.
- The read words of the index column-count and drop-mask memories and of the
  bank data memories are free values in every cycle (Yosys ``cutpoint``).
  This only adds behaviour, so it cannot hide a failure.
- In ``entry_scrub`` the corrected flag of every link read is free, and the
  word read stays the stored one. This adds behaviour. No double upset is
  injected, and no upset is kept in a stored word.
- In ``entry_scrub`` the link RAM ignores the write-back cycles of the link
  scrub pipeline. This neither adds nor removes behaviour as long as a
  write-back rewrites the stored codeword, which ``scrub_writeback`` and
  ``bank_ports`` prove.
- Undefined values in the netlist are read as zero (``setundef -zero``)
  instead of as free values. This removes behaviour, so a fault that shows
  only through an undefined value can be missed.
- The tasks that start at the rise of ``ready`` neither add nor remove
  behaviour after that cycle, except that a register left unknown by the
  simulation starts free, which adds behaviour.

Entry ghost
~~~~~~~~~~~

The tasks above follow one entry through the whole path from admission to
release. The ghost tasks on ``khb_entry_ghost_proof`` keep an owner for every
entry of both banks instead, and check the list logic of the bank in full:
pops, appends, walks past the first entry, splices of long lists, the reuse
of spliced entries and link write-backs over listed words. A held return reaches
the bank as an ordinary splice, so holds change nothing in these tasks.

Ghost harness
^^^^^^^^^^^^^

``khb_entry_ghost_proof`` drives reset in the first cycle and contains two
copies of ``khb_bank_ghost_harness``, one per bank, each with its own free
inputs. The banks share no state, so each copy checks its bank alone against
an environment that plays admission, the crossing index, release, the reader
and the walkers of the scrubber. The environment keeps four crossing lists
per bank (head, tail and count, as the index does) and takes these requests,
each in any cycle that the bank interface allows:

- an append of the prefetched entry to any list, with the list head as its
  link, whenever the bank reports a prefetched entry,
- a splice of any list, given its head, tail and count,
- a read of any entry, or of the entry named by the latest read response,
- a data scrub and a link scrub of any entry.

The environment stands for the other units through these assumptions, each
of which is asserted on the side of the unit that must meet it:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - assumption of the ghost harness
     - checked by
   * - an append is made only while the bank reports a prefetched entry
     - ``entry_owner`` (bounded) and ``ghost_append_of_prefetched``
   * - an append links its entry to the head of its list
     - ``ghost_append_at_list_head``
   * - a splice gives the head, tail and count of a whole list
     - ``ghost_splice_of_whole_list``
   * - a list is not spliced in the cycle of an append to it or in the two
       cycles after, because the expiry pointer trails the write pointer by
       at least the minimum latency
     - ``ghost_splice_after_appends``

The assertions named ``ghost_`` belong to ``khb_entry_ghost_checker`` and run
in simulation at full size. No unbounded proof of the index, admission,
release and reader side is made.

The ghost gives every entry an owner and a rank:

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - owner
     - entry
     - rank
   * - free
     - on the free list
     - position on the free list, counted modulo 32 from ``free_base``,
       which a pop increments
   * - held
     - popped, in the prefetch registers
     - kept from the free list
   * - queued
     - appended, link word not yet written
     - number of entries of its list appended before it
   * - listed
     - appended and written
     - as queued

A pop turns the free entry at ``free_base`` into a held entry. An append turns
the prefetched entry into a queued entry of its list, and its write makes it
listed. A splice frees every entry of its list and gives them the free ranks
that follow the free tail, in link order from the head.

Cut-downs of the ghost harness:

- The record data read from the data RAM is free (``cutpoint``), because it
  steers no entry.
- The link decoder reports a correction on every read as a free input, so a
  link scrub of any word can be written back.
- The bank never sees which slot a list belongs to, so the environment keeps
  four lists per bank instead of the 32 slots of the proof size. At most
  four lists of a bank are open at once in these tasks.
- Quarantine and rebuild requests are tied off, and the audit, the index
  walker and the rebuild stay out. A quarantined bank is covered by
  simulation only.

Facts
^^^^^

The facts fall into three groups. A task asserts one group and assumes the
groups proved before it, which keeps each induction step small.

Shape, proved by ``entry_ghost_shape``:

- Every stored link word is a valid codeword, and so is the link read
  register whenever a pop, a read or a scrub uses it. The coded free-list
  registers never hold an uncorrectable word, and the bank is never
  quarantined.
- ``head_pending`` is set exactly when one pop is in stage one or two, and at
  most one link read is in each stage.
- The append queue fills from slot 0. An entry appended in the previous cycle
  has not waited, a waited entry was appended two cycles earlier, and only
  slot 0 can have waited.
- The free count, the prefetch fill and the four list counts add up to 16.
- During the reset sweep every pipeline and queue is empty and every word
  below the sweep pointer links to the next entry.

Held words, proved by ``entry_ghost_words`` with the shape assumed:

- The link read register holds the stored word of the entry popped one cycle
  earlier.
- The two scrub stages and the two write-back slots hold the stored word of
  their entry unless that word has been written since it was read, so a
  link write-back rewrites the word that is stored.

Ghost, checked by ``entry_ghost_bmc``:

- A pop takes the free entry of rank ``free_base``. An append takes a held
  entry and its write a queued one. An entry appended three cycles earlier is
  listed, so every append is written within two cycles.
- Held entries are exactly the prefetched ones and queued entries exactly
  those in the append queue.
- The link of a listed entry names the listed entry of the same list one rank
  lower unless it is the tail. The link waiting in the append queue does the
  same for a queued entry.
- The link of a free entry names the free entry one rank higher unless it is
  the free tail.
- Each list head has the rank count minus one and each tail rank 0. Within a
  list and on the free list the ranks are distinct and below the count, so
  no list has a cycle.
- ``free_tail`` is the free entry of the highest rank, and ``free_head`` the
  one of rank ``free_base`` while no pop is in flight. In flight, the next
  head read from stage one or two is that entry.
- The free count equals the number of free entries, each list count the
  number of its queued and listed entries, the prefetch fill the number of
  held entries and the append queue the number of queued entries.
- A read of a listed entry other than a tail returns the next entry of its
  list, which is what a walk past the first entry relies on.
- A splice never meets a queued entry of its list.

Runs
^^^^

``entry_ghost_bmc`` asserts all three groups from reset and is bounded. The
ghost group is not proved unbounded (see the known issues of the README).
Two attempts were made. The first took all facts in one k-induction, of
length 1 to 4, with smtbmc (yices, bitwuzla and boolector) and with abc pdr.
The second took the ghost group alone with the shape and held words assumed,
whole with yices and bitwuzla, and its 35 scalar facts alone with every fact
assumed one cycle earlier. No run of either attempt decided. The longest
runs, with yices, were stopped after 16 to 18 minutes and the others after 1
to 10 minutes, while every missing fact found on the way gave a
counterexample within a minute.

``entry_ghost_cover`` shows, from reset with free inputs and the facts left
to the other tasks, that the state space contains the cases of the table
below. ``entry_ghost_reuse`` shows the reuse of a spliced entry with a
directed environment in bank 0: every record goes to list 0 until it holds
three entries, list 0 is spliced as soon as it may be, and every other record
goes to list 1. The free list then runs down to the spliced entries in the
fewest cycles. The covers sit in bank 0, and both cover tasks take bank 1
out of the model to keep the runs short. Each cover task fails if any of its
covers is not reached within its depth.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - cover
     - task
     - reached at step
   * - a list of three or more entries, all written
     - ``entry_ghost_cover``
     - 24
   * - a link write-back of a listed word
     - ``entry_ghost_cover``
     - 24
   * - a walk of such a list, three reads that follow the response links
     - ``entry_ghost_cover``
     - 28
   * - the splice of the walked list
     - ``entry_ghost_cover``
     - 28
   * - the pop and append of an entry that was spliced before
     - ``entry_ghost_reuse``
     - 66

Reset and the relink sweep take steps 0 to 16. The first four covers fall inside
the depth of ``entry_ghost_bmc``. The reuse of a spliced entry does not,
because it needs every one of the 16 entries popped once, at most one pop
every two cycles. The times below come from ``make formal`` in a CI run of
release 1.0, and from ``make formal-entry`` for
``entry_ghost_bmc``.

.. list-table::
   :header-rows: 1
   :widths: 18 30 14 22 8

   * - task
     - property
     - engine
     - result
     - time
   * - ``entry_ghost_shape``
     - Shape facts of both banks.
     - smtbmc yices
     - proved, k-induction of length 1
     - 78 s
   * - ``entry_ghost_words``
     - Held-word facts of both banks, with the shape assumed.
     - smtbmc yices
     - proved, k-induction of length 1
     - 15 s
   * - ``entry_ghost_bmc``
     - All facts of both banks, ghost included.
     - abc bmc3
     - bounded, depth 30 from reset
     - 644 s
   * - ``entry_ghost_cover``
     - A list of three entries, its walk and splice, and a link write-back
       of a listed word.
     - smtbmc yices
     - covers reached at steps 24 to 28, within depth 36
     - 20 s
   * - ``entry_ghost_reuse``
     - The pop and append of a spliced entry.
     - smtbmc yices
     - cover reached at step 66, within depth 70
     - 24 s

``make formal`` runs every task except ``entry_ghost_bmc``, which runs in
``make formal-entry`` outside CI because it takes about ten minutes.

The shape and held-word facts have their simulation twins in
``khb_bank_checker``, bound to every bank in unit and top-level tests:
``entries_conserved`` (the entry count), ``one_link_operation`` (one link
operation per cycle), ``append_written_in_time`` (the append queue),
``no_write_back_over_newer_link`` and ``link_scrub_gets_its_word`` (the
held words). The codeword facts have no twin, because the tests deposit
upsets into stored words on purpose.

In simulation, ``khb_entry_ghost_checker`` keeps the same owner and rank for
every entry of every bank at full size, with the crossing of the record as
the list. It is bound at the top level, where every list comes from
admission, and it stops checking a bank while it is quarantined until its
rebuild sweep. A list whose crossing is held is told apart from a later list
of the same crossing by a tag in hold order, as in ``khb_entry_checker``, and
keeps the count it had at the hold. Its concurrent assertions are listed below
with the facts they mirror.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - assertion
     - fact
   * - ``ghost_pop_at_free_head``
     - a pop takes the free entry of rank ``free_base``
   * - ``ghost_append_of_prefetched``
     - an append takes a held entry
   * - ``ghost_append_write_of_queued``
     - an append write takes a queued entry
   * - ``ghost_append_written_in_time``
     - an entry appended three cycles earlier is no longer queued
   * - ``ghost_listed_link_in_list``
     - the link written for an entry names the entry one rank lower in its
       list
   * - ``ghost_free_link_to_tail``
     - a splice writes the link of the free entry of the highest rank
   * - ``ghost_free_count``
     - the free count equals the number of free entries
   * - ``ghost_response_names_successor``
     - a read of a listed entry other than a tail returns the next entry of
       its list
   * - ``ghost_writeback_keeps_link``
     - a link write-back of a listed or free word writes its ghost link
   * - ``ghost_append_at_list_head``
     - admission links an append to the head of its list (environment)
   * - ``ghost_splice_of_whole_list``
     - release splices a whole list with its head, tail and count, and no
       entry of it is queued (environment)
   * - ``ghost_splice_of_whole_held_list``
     - a held return splices a whole held list with its head, tail and the
       count it had at the hold (environment)
   * - ``ghost_splice_after_appends``
     - release splices no list appended in the same cycle or the two before,
       apart from a held list, whose crossing can have a new list by then
       (environment)
   * - ``ghost_read_of_listed``
     - the reader reads only listed entries (environment)

Planted faults
^^^^^^^^^^^^^^

Each fault was applied to a copy of the tree and the tasks were run there.
An induction step that fails can be a weak invariant rather than a bug, so
each fault was also run through ``entry_ghost_bmc``, which reports a trace
from reset.

.. list-table::
   :header-rows: 1
   :widths: 22 32 26 20

   * - file
     - old text
     - new text
     - result
   * - ``rtl/bank/khb_bank.sv``
     - ``assign scrub_link_ready = !sweeping && scrub_link_room && link_port_free && !writeback_link_grant;``
     - the same without ``link_port_free &&``
     - ``entry_ghost_shape`` fails its induction step, and ``entry_ghost_bmc``
       fails at step 18: a link scrub and a pop read the link RAM in the
       same cycle
   * - ``rtl/bank/khb_bank_scrub.sv``
     - ``assign scrub1_hit = write && write_address == scrub1_entry;``
     - ``assign scrub1_hit = 1'b0;``
     - ``entry_ghost_words`` fails its induction step, and ``entry_ghost_bmc``
       fails at step 20: the second scrub stage holds a word that was
       written after its read
   * - ``rtl/bank/khb_bank_free_list.sv``
     - ``free_tail_next = splice_list.tail;``
     - ``free_tail_next = splice_list.head;``
     - ``entry_ghost_bmc`` fails at step 24: ``free_tail`` is no longer the
       free entry of the highest rank

With the third fault, the top-level tests ``loss`` and
``random_sweep_amber`` of the default build stop on
``ghost_free_link_to_tail`` in ``khb_entry_ghost_checker``. The short
``smoke`` test passes with it.

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

- The entry invariant has no induction proof. The ghost of every entry is
  checked to 30 cycles from reset (``entry_ghost_bmc``), which takes in lists
  of three entries, their walk and splice and a link write-back of a listed
  word, but not the reuse of a spliced entry, which is only covered. Only the
  shape and held-word facts of the bank are proved unbounded.
- The index, admission, release and reader side of the ghost harness's
  environment is asserted in simulation only, and the whole path from
  admission to release is bounded to 84 cycles from reset, in which a
  crossing list never holds more than one entry in a bank. A hold is reached
  in the bounded tasks and its return only in the cover task, and neither a
  walk of a held list nor a held crossing whose number is used again is
  reached (see Write-to-release cycle).
- ``entry_scrub`` reaches 50 cycles after ``ready`` rises, the same depth as
  ``entry_release``, so its scrubs meet appends, pops, one walk and one
  release splice of each list, but no relink sweep. It rests on
  ``scrub_writeback`` and ``bank_ports`` for the contents of the link RAM.
- The entry proofs have no index walker, audit, quarantine or rebuild sweep,
  no upsets in data, index or register words, and no double upsets.
- ``scrub_writeback`` takes a read word that is not flagged as uncorrectable
  to be the stored value, which ``secded_upset`` proves for single upsets
  only. A multi-bit upset
  that the decoder miscorrects is written back as decoded.
- The full-size banks, 512 index slots, 500-crossing latency and the
  256-entry event buffer are not proved. The entry and list logic depends on
  these sizes only through widths.
- The order proof covers the trigger queue, not the event builder or the
  output link. The upset miters cover the timebase and the trigger-queue
  bindings, and not the coded registers or the other copies.
- The matcher proofs cover the crossing reader and the event builder one at a
  time. The run table is in none of them, so it is not proved that a run stays
  allocated, and its records stay in the event buffer, until every event that
  covers it has been sent. Nor is it proved that the buffer tail never passes
  a live run. Upsets in the descriptor or the buffer word of the followed
  record are not injected.
- The header bound starts at a closed queue head in front of an idle builder.
  The time from acceptance to the queue head and the wait behind earlier
  events are measured in simulation only.

Simulation checkers
~~~~~~~~~~~~~~~~~~~

Each property also runs as concurrent SVA in every top-level test, and in the
unit tests whose units contain the checked module.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - checker
     - bound to
     - assertions
   * - ``khb_entry_checker``, one per bank in ``khb_entry_checkers``
     - ``khb_top``
     - ``append_takes_free_entry``, ``pop_takes_free_entry``,
       ``read_of_listed_entry``, ``walk_reads_entry_once``,
       ``walk_reads_its_own_list``, ``walk_reads_every_listed_entry``,
       ``splice_frees_its_list``, ``held_return_of_held_crossing``,
       ``held_list_spliced_by_its_return``, ``return_splices_held_list``
   * - ``khb_bank_checker``
     - ``khb_bank``
     - ``no_write_back_over_newer_data``, ``data_scrub_sees_every_write``,
       ``data_scrub_sees_write_address``, ``data_scrub_read_in_free_cycle``,
       ``data_write_back_in_free_cycle``,
       ``data_free_cycle_writes_only_write_back``,
       ``data_scrub_gets_its_word``, ``data_scrub_gets_its_corrected_flag``,
       ``data_scrub_gets_its_uncorrectable_flag``, and the same nine with
       ``link`` in place of ``data``
   * - ``khb_tmr_checker``
     - ``khb_tmr_reg``
     - ``single_upset_masked`` (``single_copy_value`` in the lite build)
   * - ``khb_queue_order_checker``
     - ``khb_trigger_queue``
     - ``pop_of_valid_head``, ``no_push_when_full``, ``head_in_push_order``
   * - ``khb_reader_copy_checker``
     - ``khb_crossing_reader``
     - ``read_within_list``, ``read_follows_links``,
       ``record_written_as_read``, ``run_spans_its_records``,
       ``run_flags_uncopied_columns``
   * - ``khb_builder_send_checker``
     - ``khb_event_builder``
     - ``record_read_in_its_run``, ``event_reads_every_record``,
       ``record_word_handed_once``
   * - ``khb_header_bound_checker``
     - ``khb_top``
     - ``header_within_bound``, ``header_taken_in_order``,
       ``header_on_output``

The entry checker follows every entry of a bank. An append lists its entry
and records the crossing of its record and the link word it writes. A read
must be of a listed entry, made by the walk of that crossing, and a splice
walks the recorded links from the list head and must free exactly the list
count of listed entries, ending at the list tail. It is bound at the top level only, because the unit testbench
of the bank splices and reads lists that no append built.

A held crossing keeps its entries listed after its slot is cleared, and once
the write pointer comes round, new records of the same crossing number start
a new list in the slot. The checker therefore gives every hold a tag in hold
order when release reports it (``hold_taken``, with the crossing in
``release_crossing``), and the entries then listed under that crossing carry
the tag until they are spliced. A splice of a tagged list must come from the
held return that release took last (``held_valid`` and ``held_ready``), must
be of the oldest held crossing not yet returned and must equal the list that
the matcher offered. A splice of the list offered by the return must be of a
tagged list. Every entry that a splice frees must belong to the same list as
the head, untagged lists by crossing and tagged lists by tag.

The entry checker also follows each walk of the crossing reader, from the
load of its slot to its retirement. A walk of a crossing that has a held list
on which no walk has started is the walk of the oldest such list. Any other
walk is of the untagged list of its crossing. No entry may be read twice in
one walk, every read must be of an entry of the walk's list, and a walk that
ends must have read every entry of that list as it stood when the slot was
loaded. The last two checks are skipped when the reader stops reading the
bank, which it does for a slot whose list for the bank decoded as
uncorrectable and after a read of the bank that returned an uncorrectable
link word. They are also skipped while the bank is quarantined or sweeping,
because a quarantined bank drops its splices and the checker's lists then no
longer match the index. Records past the run cap are still read, so the cap
is no exclusion. No walk is cut at the slot deadline any more, so the
deadline is no exclusion either.

A hold that splices its lists as a release does was planted in a copy of the
tree (``assign load = data_stage || return_stage;`` in ``khb_release``), with
the release and audit checkers unbound, because they stop the run first. The
top-level cases ``dense_crossing_latency_500`` and
``one_bank_crossing_latency_480`` of the default build then stop on
``held_list_spliced_by_its_return``.

The bank checker states each assertion of ``bank_ports`` as one property on
the ports of the scrub pipeline and its RAM. It encodes the write-back word
and decodes the RAM read word with its own instances of the code.

The copy checker asserts that while at least two copies hold the value the register was
loaded with, the voted value equals it. The order checker keeps every pushed
trigger and compares the head at each pop, except a head that decoded as
uncorrectable. Its first two assertions are the assumptions of the formal
order proof.

The reader and builder checkers follow every run and every event instead of
one. The reader checker keeps the list counts, the walk position and the
records written of the two runs in flight, and at the end of a run it asserts
that the descriptor spans exactly the records written for it and flags every
column with fewer records written than the slot counts (with capped records in
place of the counts when the counts decoded as uncorrectable). The builder
checker decodes the descriptors as the builder looks them up and asserts that
each run of an event is read record by record from its start, exactly its
length. The header checker measures every closed head that meets an idle
builder in the same way as the proof, against the same bound of 5 cycles.

Planted faults
~~~~~~~~~~~~~~

Each proof was run once against a planted fault in a scratch copy of the
tree, and each run failed on the assertion named here. The step of an entry
task that starts at ``ready`` counts from the rise of ``ready``. For the three matcher
proofs the task failed in its induction step, and the step given is that of a
bounded run of the same copy with the helper invariants turned into cover
statements, so that the trace reaches a property assertion.
The second fault of ``bank_ports`` also failed in the induction step. No
bounded step is given for it, because a write-back needs a word that decodes
as corrected, and the bank holds none after its relink sweep unless an upset
puts one there.

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - task
     - planted fault
     - failed assertion
   * - ``timebase_upset``
     - ``khb_tmr_reg`` drives ``value`` from copy 0 alone
     - outputs equal, step 1
   * - ``queue_upset``
     - the same fault, with the helper assertions removed
     - outputs equal, step 3
   * - ``queue_order``
     - the queue head register loads ``entry_value[head_index]`` instead of
       ``entry_value[next_head_index]``
     - head fields at the pop of the followed trigger, step 4
   * - ``entry_owner``
     - the bank never takes its prefetched entry on an append
     - append of a listed entry, step 51
   * - ``entry_release``
     - the crossing reader walks one entry more than the list count
     - read of the entry outside the walk of its crossing, step 9
   * - ``entry_release``
     - the crossing reader walks only the lists that decoded as
       uncorrectable
     - walk of the entry's crossing that ends without reading it, step 40
   * - ``entry_release``
     - release keeps its splice request up for the cycle after the grant, so
       the bank splices the list twice
     - splice of a list that names the entry while it is not listed, step 48
   * - ``entry_scrub``
     - a link scrub result in the second stage counts as a pop, so the free
       list takes its head from the scrubbed word
     - pop of the entry while it is listed, step 19
   * - ``scrub_writeback``
     - the scrub pipeline misses a write to the scrubbed word in its second
       stage
     - write-back of the stored value, step 4
   * - ``scrub_writeback``
     - a write to the second queue entry's word is lost when that entry moves
       to the head of the queue
     - write-back of the stored value, step 6
   * - ``secded_upset``
     - the decoder flags only flips of data bits as corrected
     - single flip decoded and flagged, step 0
   * - ``bank_ports``
     - the link scrub pipeline sees only splice writes, not appends
     - every RAM write seen by the pipeline, step 1
   * - ``bank_ports``
     - a link scrub can be granted in the cycle of a write-back
     - scrub grant as a read of its own word in a free cycle, induction step
   * - ``reader_copy``
     - a response updates the walk of the issuing run without a check of its
       run parity
     - read of the list head or the previous link, step 11
   * - ``reader_copy``
     - the descriptor start is the buffer head instead of the start of the
       run
     - record inside its descriptor or flagged, step 9
   * - ``reader_copy``
     - a column counts as short when more records were copied than the slot
       counts
     - record inside its descriptor or flagged, step 7
   * - ``builder_send``
     - the record address is the run start plus the record index plus one
     - one read of the record in the event, step 5
   * - ``builder_send``
     - the fifo room check leaves out the record read in the previous cycle
     - record word into the fifo without overflow, step 7
   * - ``header_bound``
     - the service channel wins whenever it is eligible
     - wait within the bound, step 8
   * - ``header_bound``
     - the header word takes the tag of the previous event
     - header word at its take, step 2

The entry checker was run once in the same way, against a release that hands
each bank its list with the tail in place of the head.
``top_load::all_columns_saturated`` failed on ``splice_frees_its_list``. The
crossing comparison of ``read_of_listed_entry`` was run against a crossing
reader that reads the index slot after the one it walks. The same case failed
on ``read_of_listed_entry``, and without the comparison it ran on until the
model found records outside their window. The two walk assertions were run
against two more faults of the crossing reader, with the same case. A reader
that keeps the next entry of a bank when the response to the second-last read
of its list comes back failed on ``walk_reads_entry_once``. A reader that
walks one entry fewer than the list count of every list of two or more
entries failed on ``walk_reads_every_listed_entry``.

The three matcher checkers were run once in the same way, each against one of
the planted faults above. With the short-column test reversed,
``dv/unit/matcher::broken_walk`` and ``dv/unit/matcher::slot_deadline`` failed
on ``run_flags_uncopied_columns``. With the record address one past its place,
``dv/unit/matcher::windows_one_to_four`` failed on ``record_read_in_its_run``.
With the service channel winning whenever it is eligible,
``top_targets::event_latency`` failed on ``header_within_bound``.

The assertions of the bank checker that stand for ``bank_ports`` were run
once each against a planted fault in a scratch copy of the bank, with one
unit test of ``dv/unit/bank``. Every run failed on the assertion named here,
and the same copy with no fault selected passed ``scrub_words``.

.. list-table::
   :header-rows: 1
   :widths: 50 18 32

   * - planted fault
     - unit test
     - failed assertion
   * - the data scrub pipeline sees only append writes
     - ``sweep_and_walk``
     - ``data_scrub_sees_every_write``
   * - the data scrub pipeline takes the append entry as its write address
     - ``sweep_and_walk``
     - ``data_scrub_sees_write_address``
   * - a data scrub reads the word after its own
     - ``scrub_words``
     - ``data_scrub_read_in_free_cycle``
   * - a data write-back flips bit 0 of the record
     - ``scrub_words``
     - ``data_write_back_in_free_cycle``
   * - the data port counts as free during a sweep write
     - ``sweep_and_walk``
     - ``data_free_cycle_writes_only_write_back``
   * - the data scrub read register takes the inverted word
     - ``scrub_words``
     - ``data_scrub_gets_its_word``
   * - a data scrub read never reports a corrected word
     - ``scrub_words``
     - ``data_scrub_gets_its_corrected_flag``
   * - a data scrub read never reports an uncorrectable word
     - ``scrub_double_error``
     - ``data_scrub_gets_its_uncorrectable_flag``
   * - the link scrub pipeline misses splice writes
     - ``random_traffic``
     - ``link_scrub_sees_every_write``
   * - the link scrub pipeline takes the append entry as its write address
     - ``sweep_and_walk``
     - ``link_scrub_sees_write_address``
   * - a link scrub reads the word after its own
     - ``scrub_words``
     - ``link_scrub_read_in_free_cycle``
   * - a link write-back flips bit 0 of the next pointer
     - ``scrub_words``
     - ``link_write_back_in_free_cycle``
   * - the link port counts as free during a sweep write
     - ``sweep_and_walk``
     - ``link_free_cycle_writes_only_write_back``
   * - the link scrub read register takes the inverted column
     - ``scrub_words``
     - ``link_scrub_gets_its_word``
   * - a link scrub read never reports a corrected word
     - ``scrub_words``
     - ``link_scrub_gets_its_corrected_flag``
   * - a link scrub read never reports an uncorrectable word
     - ``scrub_double_error``
     - ``link_scrub_gets_its_uncorrectable_flag``

Mutants
-------

``make mutants`` applies every mutant of ``dv/mutants/mutants.tsv`` to its
own copy of the tree and runs the test named in its row. A mutant is a
one-line fault planted to test the tests, and it is never applied to the
product. The hit buffer has 30 rows, of which 28 are killed by their tests.
M19 is waived by reasoning and M33 is proved equivalent by eqy. The rows of
the cluster compressor, M36 to M65, are described in the compressor's
verification document.

The first 30 rows were drawn by ``dv/mutants/draw.py`` from the seed
``koshiki-first-draw`` before the scrubber existed. M31 to M34 were drawn from
the scrubber's files with the seed ``koshiki-scrubber-draw``, and M35 from the
ingress files with the seed ``koshiki-ingress-draw``. The rows that left the
table are listed in ``dv/mutants/retired.tsv``. ``draw.py`` numbers a new row
after the highest id of the table and of that list, so an id is never given
twice.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - row
     - history
   * - M01, M06, M26
     - Left the table with held crossings, when the reader's lost-crossing
       fetch, the splice request of a release and the run table's age guard
       were rewritten or removed and their lines were gone. The hit buffer
       keeps 30 rows.
   * - M19
     - Waived as equivalent by reasoning, not proved by eqy. The reset value
       of the bank's ``head_pending`` is never observed, because every reset
       starts the relink sweep (``dv/mutants/waived.tsv``).
   * - M30
     - Left the table when the ingress error count was rewritten and its line
       was gone. M35 was drawn in its place.
   * - M31
     - Left the table when the alternation of the bank's two walkers was
       removed and its line was gone.
   * - M32
     - Survived its first test (``audit_repairs_usage``). It is killed by
       ``top_load::quota_change_pool_full``, which is now its test.
   * - M33
     - Proved equivalent to the original by eqy
       (``dv/mutants/equivalence/prove.sh M33``), because its extra loop pass
       writes only an index that does not exist.
   * - M35
     - Changes the reset value of the register in which the ingress keeps the
       previous cycle's ``ready``. The block never shows it, because
       ``ready`` stays low for at least 1,024 cycles after reset, so M35
       survived ``top_smoke::smoke``. It is killed by the ingress unit test
       ``credit_grant_after_reset``, which raises ``ready`` in the first cycle
       after reset and is now its test.

Lint and elaboration
--------------------

``make lint`` first runs ``verible-verilog-format --verify`` on every
SystemVerilog file under ``rtl/`` with the flags in ``rtl/lint/verible.flags``,
and then Verilator ``-Wall`` and slang on the default build and on the build
with ``TRIPLICATE=0 SCRUBBER=0``. ``make elab`` has Yosys read both builds and
fails on a latch, a combinational loop, an undriven net or a multiply driven
net.

Synthesis and timing
--------------------

``make synth`` maps both builds to the ASAP7 RVT cells of the slow corner and
the platform's fake RAM macros, and reports the cells of each unit. It fails
unless every triplicated register keeps three flip-flops per bit (one in the
lite build).

============= ========= =========== ======================================
build         cells     flip-flops  macros
============= ========= =========== ======================================
default       148,541   21,540      67 (32 ``fakeram_256x64``,
                                    35 ``fakeregfile_128x64``)
lite          139,787   19,890      the same 67
============= ========= =========== ======================================

The trigger matcher is the largest unit, with 71,590 cells in the default
build, up from 46,841 before held crossings. The kept slot words add five
macros and their decoders. The run descriptors, one bit narrower without the
lost flag, now hold 4,096 bits, which the RAM wrapper keeps in flip-flops,
and the held-return registers and run caps add the rest. The three-copy check finds 36 triplicated registers with 318 bits and
954 flip-flops, three per bit. The lite build has 318 flip-flops for them,
one per bit.

``make timing`` times the default netlist in OpenSTA at 3,125 ps at the slow
corner, on data pins only and with an ideal clock, and fails on negative
setup slack. The worst setup slack is +151.2 ps, on a path of the crossing
reader into its registered run index of the slot store (``stage_run``), and
the worst hold slack +32.3 ps, from ``trigger_valid`` into a matcher register.
The path from the ingress arbiter through admission to the stage-1 slot
register of the index keeps +473.2 ps. Every unit meets the clock. The
worst path into a bank macro (+1,228.4 ps) runs from the free-list head of
one bank through the matcher to the data RAM of another bank. ``prdata``
leaves a register in the register unit, and OpenSTA finds no path to it from
``paddr``. This is before placement, with no wire delay. The liberty files of
the fake macros have one typical corner, so macro paths use typical macro
timing at every corner, in layout as well.

Gate level
----------

``make gate`` synthesizes both builds and simulates each netlist in Icarus
Verilog 13 from X. ``make gate-default`` and ``make gate-lite`` do the same
for one build, and ``make gate-sim``, ``make gate-sim-default`` and
``make gate-sim-lite`` rerun the simulations on the netlists already built.
The gate runs stay outside CI.

The simulation uses the ASAP7 RVT cell models of the platform and the
project's models of ``fakeram_256x64`` and ``fakeregfile_128x64``. No source
gives a register or a macro word an initial value, and the runner refuses a
source that does, so every flip-flop and memory word starts at X. The
simulation is zero-delay, because Icarus does not apply the specify blocks.
A netlist keeps only the unit boundaries, so the testbench runs it without
the pointer and walker probes (``KHB_NETLIST=1``) and the model bounds the
release times itself. The traffic cases run on seed 1, check the control
outputs in every cycle as the reset case does, and compare every output word
and register read with the model.

The APB master of the reset case and the testbench's driver in the traffic
cases check the timing of every transfer. A read must see ``pready`` low in
its first access cycle and high in its second, and a write other than a
READBACK request must complete in its first access cycle. A READBACK write
may wait for room in the reply queue. The reset case sets up its first read
in the first cycle after reset, so that read must complete in the third
cycle after reset. Its WINDOW write and reads of STATUS fall while ``ready``
is still low, where the same rules apply.

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - case
     - stimulus
     - checked
   * - ``gate_reset::reset_from_x``
     - reset from time zero for 16 cycles, APB reads from the first cycle
       after reset, a WINDOW write and read before ``ready`` rises, one
       readback request, a STATUS read every 64 cycles
     - control outputs at their reset values in reset and known in every
       cycle until 512 cycles after ``ready`` rises, the WINDOW value read
       back, the readback reply as the only output word
   * - ``gate_traffic::traffic``
     - latency 8, window 3 and a quota of 2 for column 5, 17 records in six
       crossings with four from column 5 in one crossing, triggers on three
       crossings in a row, one data bit flipped in the stored word of a
       record before its crossing is read, readbacks of WINDOW and
       REFUSED[5]
     - two records refused and flagged in the two events that cover them,
       each event equal to the records sent in its window less the refused
       ones, the record with the flipped bit delivered intact and unflagged,
       counters and readback replies
   * - ``gate_traffic::traffic_mix``
     - latency 16, window 2, Poisson traffic of 4 records per crossing for
       80 crossings, a trigger in 30% of the crossings, an event receiver
       that frees a word with probability 0.6 per cycle, four readbacks
       during the traffic
     - no refusal, each event equal to the records sent in its window,
       overlapping windows, readback replies in order

The flipped bit is deposited into the array of the ``fakeram_256x64`` model
that holds the word, which is found by decoding the four data RAMs. Its
bank's CORRECTED counter must count it.

Both netlists pass every case. The figures below come from ``make synth``,
followed by ``make gate-sim-default`` and ``make gate-sim-lite`` on its
netlists, at the RTL with held crossings.

============= ========= ================ ============================ ==========================
build         cells     ``ready`` rises  ``traffic``                  ``traffic_mix``
============= ========= ================ ============================ ==========================
default       148,541   1,025 cycles     17 records sent, 2 refused,  310 records sent, 96
                        after reset      27 delivered in 3 events,    delivered in 16 events,
                                         33 event words               4 overlaps, 128 event words
lite          139,787   1,025 cycles     the same                     the same
                        after reset
============= ========= ================ ============================ ==========================

A record is delivered once for every event whose window covers it. The
traffic, the triggers and the event receiver of ``traffic_mix`` draw from one
generator, so a change in the output timing of the design changes the stimulus
of seed 1. The same testbench on the netlist of the RTL before the catch-up
phase gave 298 records sent and 155 delivered in 23 events.

In both builds the control outputs (``ready``, ``column_credit``,
``out_valid``, ``out_channel``, ``pready``, ``pslverr``) were known in all
1,540 cycles from the end of reset to 512 cycles after ``ready`` rose. The
reset case checked the timing of 28 reads and 2 writes, and the traffic cases
75 and 72 accesses. The lite netlist gave the same figures as the default
one.

The wall-clock times below were measured on an 8-core machine beside a layout
on four cores and a test run. The two builds of ``make synth`` ran side by
side, and so did the two gate simulations.

============================ ========= =========
step                         default   lite
============================ ========= =========
``make synth-<build>``       229 s     218 s
``make gate-sim-<build>``    226 s     238 s
netlist build                14 s      13 s
``reset_from_x``             65 s      60 s
``traffic``                  56 s      60 s
``traffic_mix``              89 s      104 s
============================ ========= =========

At this load, with the steps one after the other, ``make gate`` takes about
15 minutes for both builds and ``make gate-default`` about 8 minutes.

Only a data word receives an upset at gate level. Flips in link and index
words and in pointer copies, which are flip-flop cells in the netlist, are
run at RTL only.

Place and route
---------------

``make pnr`` lays out the block with the stock OpenROAD flow for ASAP7, one
unit at a time, and ``syn/pnr/pnr_report.py`` then reads the reports of every
run and prints one table. The unit layouts sign off the paths of each unit.
``make pnr-top`` places the whole block flat and times the paths that cross
units (Whole block, below). ``make pnr UNITS="bank index"`` runs a subset, and
``make pnr-report`` prints the table again. Every unit runs from the same
``syn/pnr/config.mk`` and ``syn/pnr/khb_pnr.sdc``, and the make variable
``KHB_UNIT`` selects the unit. The full design has 148,541 cells after
``make synth``, past the 40,000 cells that one layout can take, so the block
is laid out unit by unit. A unit whose ports are interfaces is laid out
through a wrapper in ``syn/pnr/`` (``khb_<unit>_flat``) that gives each
interface signal its own port, with the widths and parameters that the unit
has in ``khb_top``. The four banks are the same module, so one bank stands
for the four. Before held crossings the trigger matcher had 46,841 cells at
full size, so it was laid out whole with a trigger queue of 8 entries instead
of 32, as described here. With held crossings it has 71,590 cells, and no
layout of it has run yet. The package
takes that depth when ``KHB_LAYOUT_SIZE`` is defined, which only the layout
configuration of the matcher does, and the matcher then has 37,603 cells
after the flow's synthesis. The queue is the only part that can shrink. The
run table alone has about 26,000 cells, and fewer runs or a smaller event
buffer would take the run descriptor RAM (128 x 34 bits) below the 4,096 bits
at which its wrapper maps onto a macro. The event buffer keeps 256 records and
the run table 128 runs, so both RAM wrappers map onto the same three
``fakeregfile_128x64`` macros as in the full block. The trigger skid buffer
keeps its two entries and the release gate compares crossings only, so
neither depends on the queue depth, and only the compare of the queue count
that accepts a trigger is two bits narrower. Every other unit is laid out
whole and at full size. A run takes its results to
``build/pnr/<unit>/`` and always starts from an empty folder.

The flow synthesizes with the slang front end and ``-noabc``, maps the RAM
wrappers to the ``fakeram_256x64`` and ``fakeregfile_128x64`` macros
(``KHB_FAKERAM``) and places the macros with a halo of 2 um. Timing is
checked at two corners, WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 0 C), on
the parasitics extracted from the routed design. Note that the fake macros
have one liberty file, which is used at both corners.

A run passes when the router reports no DRC violation, every signal net with
two or more pins has a wire in the final database, and neither setup nor hold
slack is negative at either corner. The table script fails on a miss and on a
report that is missing or cannot be parsed.

Constraints
~~~~~~~~~~~

The clock is 3,125 ps (320 MHz). A clock uncertainty of 50 ps at setup covers
the jitter of the source and the skew that the flow's clock-tree estimate
leaves out, and 10 ps remains at hold.

Hold repair after clock-tree synthesis and after global routing keeps a
margin of 25 ps (``HOLD_SLACK_MARGIN``). Detailed routing changes the
parasitics after the last repair, and without the margin one path of the
matcher into an event RAM macro ended 8.2 ps short of hold at BC. The
macro's clock pin sees the edge 13 ps after the register's, and the fake
macro's typical liberty asks for 50 ps of hold.

The port budgets of the unit layouts follow one rule for every unit and
every port, with separate minimum and maximum delays. The far side of a port
is given one third of the period, whatever drives or receives it there.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - delay
     - value
     - reason
   * - input and output, maximum
     - 1,040 ps
     - The logic and route on the far side of the port get one third of
       the period at the slow corner, as at the top level in
       ``syn/khb.sdc``. A path between a port and a register of the unit keeps
       two thirds of the period and a path from port to port one third.
   * - input, minimum
     - 30 ps
     - The fastest neighbouring register (DFFHQN at the fast corner) switches
       about 34 ps after the edge, and no wire delay is credited.
   * - output, minimum
     - -10 ps
     - A neighbouring register holds for less than 10 ps at the fast corner,
       and no wire delay is credited.

Port delays count from the clock edge at one register of the unit (the first
that OpenSTA lists), not from the clock port. The neighbouring registers hang
on the same balanced clock tree in ``khb_top``, so their edge arrives with
about the same insertion delay. Counted from the clock port, the insertion
delay would be charged to every hold check on an input, which asks for a
chain of hold buffers on every input path, and credited to every setup check
on an input. There is no timing exception in the SDC.

These budgets do not bound a path that crosses units with no register
between them, because each unit layout charges it only the share of its own
unit. Several such paths cross three or four units. The registers of the
ingress arbiter drive ``record_bus`` without a register, admission turns it
into ``index_bus.read_request`` and ``read_slot`` in the same cycle, and the
crossing index grants the read combinationally before it registers the slot.
A bank drives ``read_ready`` combinationally from ``splice_valid``, and the
round robin of the crossing reader turns the ``read_ready`` of every bank into
the ``read_valid`` of the banks, which drives their RAM pins. Three unit
budgets together allow about 5,065 ps on such a path, which must fit in
3,125 ps. The flat layout of the whole block times these paths.

Whole block
~~~~~~~~~~~

``make pnr-top`` takes ``khb_top`` in its default build (``TRIPLICATE=1``,
``SCRUBBER=1``) flat and at full size through the flow's synthesis,
floorplan, placement, clock-tree synthesis and global routing. It runs from
the same ``syn/pnr/config.mk`` with ``KHB_UNIT=top``, with the same macros,
corners and hold margin as the units, and takes its results to
``build/pnr/top/``. It places at 30% utilization with a 6 um macro halo
instead of 40% and 2 um, because at 40% detailed placement left about 115
cells beside the bank data macros unplaced (DPL-0036). The SDC ``syn/pnr/khb_top_pnr.sdc`` reads the
port budget of the block from ``syn/khb.sdc``, adds the clock uncertainty of
the unit layouts, and gives every port a driver and a load.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - port
     - value
     - reason
   * - every input but ``clk``
     - driven by ``BUFx2_ASAP7_75t_R``
     - The neighbouring blocks are not laid out. This is the driver that the
       flow's synthesis assumes for ASAP7, and an ideal driver would hide
       the slew of the inputs with a large fanout (``rst_n``, the column
       records).
   * - every output
     - 3.898 fF
     - The load that the flow's synthesis assumes for ASAP7.

After global routing the flow sources ``syn/pnr/khb_top_slack.tcl``, which
reports the worst setup and hold slack at WC and BC on the parasitics
estimated from the global routes. It then takes the worst path to every
endpoint and groups the paths by the units of their start and end points (a
port of the block counts as the unit ``port``), and it reports the worst path
of the five worst groups across units of each corner and check in full
(``khb_top_slack.rpt`` and ``khb_top_paths.rpt`` in the reports folder).
Flat synthesis keeps the hierarchy only in the names of registers and
macros, so a group names the units at the two ends of its paths and not the
units in between. ``syn/pnr/pnr_report.py --top top`` prints the slack and
the worst groups across units (``make pnr-top-report`` prints them again). It
fails on negative slack at either corner and on a report that is missing or
cannot be parsed. ``PNR_TOP_STAGE=cts`` stops the run after clock-tree
synthesis and times it on the parasitics estimated from the placement.

The flat run is not routed in detail, so it gives no DRC count, and its
parasitics are estimated, not extracted. The unit layouts remain the routed
sign-off of the paths inside each unit.

``make pnr-top`` ran on the RTL that ships and reached global routing. The
flow's synthesis gave 131,771 cells, among them the 63 macros
(32 ``fakeram_256x64`` and 31 ``fakeregfile_128x64``). Slack in ps on the
parasitics of global routing:

====== ======= ======
corner setup   hold
====== ======= ======
WC     0.1     59.8
BC     547.8   25.5
====== ======= ======

No group has a negative slack at either corner. The worst groups across
units at WC setup are these (``unnamed`` is a register whose name the flow's
synthesis did not keep):

.. list-table::
   :header-rows: 1
   :widths: 14 14 12 10 50

   * - start unit
     - end unit
     - endpoints
     - slack (ps)
     - worst path
   * - ingress
     - index
     - 254
     - 0.1
     - ``u_ingress.g_column[9].u_fifo.count[1]$_SDFFE_PN0P_/Q`` to ``u_index.u_drop_ram.g_macro.g_row[0].g_column[0].u_macro/raddr_in[0]``
   * - port
     - port
     - 2
     - 65.4
     - ``paddr[11]`` to ``pslverr``
   * - index
     - admission
     - 1,021
     - 134.8
     - ``u_index.stage3_client[1]$_SDFF_PN0_/Q`` to ``u_admission.u_usage.u_shared_twin.stored[14]$_SDFFE_PN0P_/D``
   * - bank 2
     - bank 0
     - 604
     - 327.0
     - ``g_bank[2].u_bank.u_free_list.u_free_tail.stored[1]$_SDFFE_PN0P_/Q`` to ``g_bank[0].u_bank.u_data_ram.g_macro.g_row[3].g_column[0].u_macro/wd_in[45]``
   * - bank 2
     - bank 1
     - 585
     - 347.8
     - ``g_bank[2].u_bank.u_free_list.u_free_tail.stored[1]$_SDFFE_PN0P_/Q`` to ``g_bank[1].u_bank.u_link_ram.g_macro.g_row[0].g_column[0].u_macro/addr_in[5]``

The worst path from the ingress to the index is the chain through admission
described above, and at +0.1 ps it has no margin left. The APB read has its wait state, so no path runs from
``paddr`` to ``prdata``, and the APB paths from port to port end at
``pslverr``.

Results
~~~~~~~

``make pnr`` gave the following. Cells are counted after the flow's synthesis
(macros included), with the area of the placed instances, and slack in ps.
The index and admission were laid out at the RTL that ships, with the
catch-up cycle of the reader. The registers ran with the read wait state. The
matcher, release and the scrubber changed with held crossings after their
layouts, and their rows are from the RTL before that change. The RTL of every
other unit has not changed since its layout, and the timebase, output and
service layouts come from an earlier run than the rest. Only the index,
admission and the matcher ran with the hold margin, and the other units passed
without it.

=================== ================= ====== ====== ======= ====== ======= ====== ==== ======== ======
unit                size              cells  area   WC      WC     BC      BC     DRC  unrouted result
                                             (um2)  setup   hold   setup   hold
=================== ================= ====== ====== ======= ====== ======= ====== ==== ======== ======
index               whole, 28 macros  12,112 9,633  69.8    56.4   554.6   28.9   0    0        pass
admission           whole             20,341 2,683  44.1    22.8   556.0   22.7   0    0        pass
release             whole             1,714  252    381.5   36.0   719.1   28.5   0    0        pass
timebase            whole             512    86     1,455.1 56.8   1,769.0 38.0   0    0        pass
output              whole             473    80     716.6   87.1   871.3   39.0   0    0        pass
service             whole             1,128  170    912.4   41.0   957.7   30.8   0    0        pass
bank                one of four,      4,547  6,343  289.6   9.3    665.6   11.3   0    0        pass
                    8 macros
ingress             whole             15,698 2,224  677.1   36.6   852.0   25.4   0    0        pass
regs                whole             11,861 1,564  21.1    65.3   538.2   31.2   0    0        pass
scrubber            whole             9,594  1,340  758.4   32.4   891.0   22.1   0    0        pass
matcher             whole, queue      41,292 6,263  85.1    46.5   579.5   16.1   0    0        pass
                    of 8, 3 macros
=================== ================= ====== ====== ======= ====== ======= ====== ==== ======== ======

Admission passed its first layouts only after two changes to its RTL. The
audit reload is registered inside admission, and the usage return from
release arrives a cycle ahead and is registered there too. This took the
earlier worst path (9.9 ps of setup slack after global routing, from
``audit_reload_column`` into the shared count) off the shared-count register.

The matcher passes in its second layout, the first with the hold margin.
Its first layout, without the margin, missed hold at BC by 8.2 ps on the
path from ``buffer_head`` of the crossing reader to the write address of the
first event RAM macro.

Run times
~~~~~~~~~

The index took 42 minutes and admission 43 minutes, side by side on two
cores each, beside simulations and proofs, most of it in detailed routing. On four cores each, with two layouts and the simulations of other
work running beside them, the ingress took about 66 minutes, the bank 44 and
the registers 48, and the scrubber 31 beside admission. The matcher took 88
minutes on eight cores, alone among the layouts but beside a CI run, and 129
minutes in its second layout beside synthesis, gate-level runs and tests.
Admission at its present RTL took 63 minutes on eight cores beside a CI
run. The
timebase, output, service and release took 6 to 9 minutes each.
``make pnr-top`` took 98 minutes on four cores on the RTL that ships,
beside a CI run for about half an hour (synthesis, floorplan and placement took
about 55 minutes of it).

CI run time
-----------

CI (``.ci/run``) runs ``make lint``, ``make elab``, ``make formal``,
``make mutants``, ``make test`` and ``make coverage-report`` for both blocks,
and prints the time of each. Lint and elaboration run with one job for each
core. The proofs run in the background beside the mutants, because they end on
a few long single-threaded tasks, and both runners start their longest tasks
first. The mutants run at a lower priority, so that the solvers keep their
cores. The last run in a clean clone with an empty ``HOME``, on an 8-core
machine with nothing else running, took 1,313 s, within the 40 minutes that
CI must keep to.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - step
     - time
   * - ``make lint`` and ``make elab``
     - 18 s
   * - ``make formal FORMAL_JOBS=4``, with ``make mutants`` (60 rows) beside
     - 828 s
   * - ``make mutants``, within that time
     - 697 s
   * - ``make test`` (772 tests)
     - 435 s
   * - ``make coverage-report``
     - 32 s
   * - in all
     - 1,313 s

The longest proof, ``entry_release``, took 828 s of that. Of the 60 mutants, 54
were killed, and the other six are those of ``dv/mutants/waived.tsv`` (M19,
waived by reasoning, and five proved equivalent by eqy, M63 on the finder
before its last two changes). Of the 772 tests, 760 passed and 12 are the
expected failures of the cluster compressor that the README lists.
