Verification
============

Koshiki-HB is verified against one transaction-level reference model
(``dv/model``) with cocotb tests on Verilator. Unit testbenches cover the
common modules, the bank, admission with the index, the trigger matcher, the
output link and the scrubber, and the top-level tests in ``dv/tests`` run in
the default build and in the lite build (``TRIPLICATE=0 SCRUBBER=0``).
Concurrent assertions and cover properties sit in the checker modules of
``rtl/khb_checkers.f``, which are bound to the units in every simulation.

Coverage
--------

``make coverage`` runs the whole test suite with instrumented simulation
builds and then reports line, branch and cover-point coverage. The measure is
the design files of ``rtl/khb.f`` over the unit and top-level tests of both
builds, merged. The bound checkers are not measured, and neither are the
simulation models of the platform macros (``fakeram_256x64``,
``fakeregfile_128x64``), which are not in ``rtl/khb.f``.

Setting ``KHB_COVERAGE=1`` adds ``--coverage-line`` and ``--coverage-user`` to
every Verilator build of the top-level and unit testbenches. The instrumented
builds are placed in ``build/coverage``, apart from the plain ones, and every
simulation run writes its own data file to ``build/coverage/data``. A run
deletes its data file before it starts, so a run that dies leaves no data.
Toggle coverage is not collected. ``make coverage-report`` reads the data of
an earlier instrumented run (``make test KHB_COVERAGE=1``) without running the
suite again.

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
the default build, the lite build or one of the unit testbenches is missing,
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

The figures below were measured by ``make coverage`` over 215 tests (214
passed and one expected failure, listed as a known issue in the README). The
36 excluded lines are the constant functions that build the SECDED matrices
and the check width (``khb_pkg``, ``khb_secded_encode``,
``khb_secded_decode``). They are evaluated at elaboration to set parameters
and never run during simulation.

=================================== ================= =================
runs                                lines             branches
=================================== ================= =================
top level, default build            1,525 of 1,538    646 of 657
top level, lite build               1,320 of 1,345    541 of 559
unit tests                          1,375 of 1,444    571 of 617
all runs merged                     1,534 of 1,538    653 of 657
                                    (99.7%)           (99.4%)
=================================== ================= =================

Every unit reaches 100% of its lines and branches except these:

=========== =============== =============== ==================================================
unit        lines           branches        not reached
=========== =============== =============== ==================================================
bank        259 of 260      100 of 101      a free-list pop, one cycle after its issue, on the
                                            free-list tail while a splice writes the tail's
                                            link
common      70 of 70        36 of 37        a coded register that holds an uncorrectable word
                                            and is not loaded in the cycle
scrubber    190 of 193      96 of 98        the default arms of the audit and rebuild state
                                            machines
=========== =============== =============== ==================================================

The default arm of the rebuild state machine cannot be taken, because its four
states use every code of the 2-bit state. The default arm of the audit state
machine is taken only from one of the three unused codes of its state, which no
test can put there. The coded register case is exercised by the common unit
testbench, whose build does not take the coverage switch, and the top-level
tests of that run had no access path into the coded registers.

Of the 35 cover points, 27 were hit in that run. Seven of the other eight have
since been hit by new top-level cases, each counted once in its own
instrumented run (``KHB_COVERAGE=1``). ``make coverage`` has not been run
again with them.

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
       cycles up to and including the first cycle with ``ready`` high.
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

One point is still never hit, so ``make coverage`` fails:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - cover point
     - what is missing
   * - ``quarantine_free_count_mismatch``
     - Without upsets the audit finds no difference, and only an upset that no
       decoder sees can make one. The case
       ``top_quarantine::audit_miscorrected_list_count`` flips two count bits
       and one check bit of a live list codeword, which the decoder takes for
       a single error in another check bit. The index checker's
       ``list_matches_writes`` assertion stops the simulation at the first
       read of that word. The case
       ``top_quarantine::audit_free_count_difference`` writes a valid codeword
       of a count 8 lower into a bank's free-count register. The bank
       checker's ``entries_conserved`` assertion stops the simulation in the
       next cycle. Both stops come before the audit runs.

An instrumented run takes about as long as a plain one, because the
simulations spend most of their time in the Python testbench. The 62
top-level simulations took 1,670 s instrumented and 2,157 s plain on a shared
machine whose load varied by more than that. ``make test KHB_COVERAGE=1``
followed by ``make coverage-report`` therefore gives the test results and the
coverage report from one run of the suite.
