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

