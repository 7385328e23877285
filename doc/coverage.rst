Coverage
========

Line and branch coverage of the RTL and the cover points of the test plan are
measured in Verilator, which runs the same testbenches as the project
simulator. ``make coverage`` builds and runs the tests of the test list with
coverage on, merges what they reached and fails when the RTL's line or branch
coverage is below 90 %, when a cover bin is neither hit nor excluded, when a
build or a test fails, or when an exclusion no longer holds. The cover points
themselves are described in `Verification <verification.rst>`_.

Measurement
-----------

The runner (``dv/coverage.py``) groups the tests of ``dv/tests.list`` by top,
sources and defines (the size variables and ``-D`` options) and builds each
group once with ``verilator --binary --timing --assert --coverage-line
--coverage-user``. Tests that differ only in plusargs share a build. Every test
runs with its own plusargs and ``+seed``, and passes when it exits with status
0, prints its ``PASS`` line and writes its coverage file. The files of the
passing tests are merged with ``verilator_coverage``, which also writes
annotated sources.

The measured RTL is every file in ``rtl/sqs_eru.f``, the common pieces
included. The macro model in ``rtl/sqs_model.f`` and the testbenches are not
measured. Figures are kept per source file: a line or a branch counts as
covered when any instance, parameter set or size configuration reached it.

========= =====================================================================
measure   counted item
========= =====================================================================
line      a source line holding a statement, covered when the block that
          holds it has run
branch    one arm of an ``if``, ``else``, ``else if``, ``case`` item or ``?:``
          operator, covered when taken
========= =====================================================================

Verilator files the arms of ``else if`` chains and ``case`` items as line
points, so the runner tells branches by the kind of each point rather than by
Verilator's own line and branch totals, which leave those arms out.

Code between ```ifndef SYNTHESIS`` and its ```endif`` holds the assertions and
the counters they use. It is not design logic and is left out of the figures.
Toggle, expression and FSM coverage are not measured.

A test marked ``known_issue`` in the test list is run, and its failure is
reported without failing the target, as in ``make test``. Its coverage is
missing from the figures while it fails.

The ``random_init`` option of the test list starts one module from random
values in the project simulator. Verilator can only start the whole model from
random values, the testbench included, and both testbenches require their own
signals to start at zero. These tests therefore run from zero in the coverage
run, on their own seeds.

Verilator draws other random numbers than the project simulator for the same
seed, so a random test takes a different path in each. A directed test must
therefore reach its scenario by waiting for it, not by counting on the path
that one simulator takes.

Running
-------

``make coverage`` runs every test of the list, at every size it names. The
tests at the default sizes reach every line and branch that the whole list
reaches, but the size bins and several cover points need the builds at 64 and
4,096 tags, 1 and 128 queues and 1 and 8 engines. The variables are:

============= ============ ====================================================
variable      default      meaning
============= ============ ====================================================
``COV_SIZES``              sizes to run, as ``TAGS:IOQ:DMA``; empty runs every
                           test of the list
``COV_SKIP``               tests left out, by name or pattern (``fifo_*``)
``COV_MIN``   90           required line and branch coverage, in percent
``TEST``                   run only these tests
``SEED``      1            seed of every test
``JOBS``      ``nproc``    parallel compile jobs and tests
============= ============ ====================================================

The size variables set the sizes of tests that name none, as in ``make test``.
The results are written to ``build/cov``:

==================== ==========================================================
file                 contents
==================== ==========================================================
``summary.txt``      lines and branches per file, per unit and in total,
                     exclusions and cover points
``uncovered.txt``    every line range and branch not reached, with its source
``annotated/``       the sources annotated with their counts
``merged.dat``       the merged coverage data
``run/NAME/``        log and coverage data of each test
``build/NAME/``      each Verilator build and its log
==================== ==========================================================

Builds are kept in ``build/cov/build`` between runs, so a second run recompiles
only what has changed. ``python3 dv/coverage.py --report-only --rank`` reports
the last run again and writes ``rank.txt``, which orders the tests by the lines
and branches each adds to those before it. The runner also fails when an RTL
file changed after the tests were built, because the line numbers would then
no longer match.

Exclusions
----------

Exclusions are kept in ``rtl/lint/coverage.vlt`` in the form of Verilator's
control files, one ``coverage_off -file "*/NAME.sv" -lines FIRST-LAST`` per
exclusion, with its reason in the comment lines directly above. An exclusion
removes the lines in its range and every coverage point whose lines all lie in
it. The runner applies the file to the merged results instead of passing it to
Verilator, so that it can check it: an exclusion that matches no coverage
point, or whose lines were reached by a test, fails the target. The ranges are
line numbers and must follow every edit of their file.

Only code that no test can reach is excluded:

====================== ======================= ================================
file                   code                    reason
====================== ======================= ================================
``sqs_dmq.sv``         ``default`` of the      the two-bit states use all four
                       sequence and single     codes
                       reset state cases
``sqs_tag_decide.sv``  ``default`` of the      the register is loaded only with
                       lane kind case          the five named kinds
``sqs_tdn_head.sv``    ``default`` of the      the register is loaded only with
                       head state case         its ten named states
``sqs_tdn_slot.sv``    ``default`` of the      the three-bit state uses all
                       slot state case         eight codes
``sqs_evt_qwdg.sv``    saturation of the age   reached only after 2\ :sup:`32`
                       count                   cycles without a completion, and
                                               the age is kept in a RAM that a
                                               test cannot preset
====================== ======================= ================================

Results
-------

The figures below were measured at seed 1 by ``make coverage`` in a CI run
(``.ci/run``) over the whole test list, 150 tests in 28 builds, on the RTL of
this release. Every test passed in Verilator.

========== ===================== =====================
unit       lines                 branches
========== ===================== =====================
sqs_tag    100.0 % (532 of 532)  100.0 % (175 of 175)
sqs_qctx   100.0 % (131 of 131)  100.0 % (38 of 38)
sqs_tdn    99.5 % (376 of 378)   97.6 % (166 of 170)
sqs_dmq    99.3 % (282 of 284)   97.5 % (79 of 81)
sqs_rst    100.0 % (234 of 234)  98.8 % (83 of 84)
sqs_evt    100.0 % (374 of 374)  100.0 % (88 of 88)
sqs_csr    100.0 % (136 of 136)  100.0 % (63 of 63)
common     100.0 % (127 of 127)  100.0 % (53 of 53)
total      99.8 % (2192 of 2196) 99.1 % (745 of 752)
========== ===================== =====================

Of the 357 cover bins, 35 are excluded and the other 322 are all hit.

The top (``sqs_eru``) holds only instances and connections and has no coverage
points. The run took 20 minutes on 8 cores, most of it compiling the
testbench builds (14 minutes for the one at 4,096 tags, 128 queues and 8
engines per direction). Builds are kept in ``build/cov/build`` between runs,
so a second run recompiles only what has changed.

The code that no test reached is reachable through the ports and waits for
tests:

========== ===========================================================
unit       unreached
========== ===========================================================
sqs_dmq    quiesce timer borrow from its upper half (QSC_TIMEOUT of
           65,536 or more), an AR and an AW with one new ID in the same
           cycle on one tap
sqs_rst    controller-fatal event taken in the enabling cycle
sqs_tdn    decisions that wait for the queue-control output, a slot or
           their turn, queue fault whose pending bit was cleared
========== ===========================================================

Cover points
------------

The runner reads every covergroup bin and ``cover property`` from the merged
data, leaving out ignore and illegal bins. A bin is named by its covergroup,
point and bin (``cg_fw_result.x_op_result.abort_x_ok``), and bins of the same
name from different builds are added. The summary gives, per cover point, the
bins hit, the bins counted and the bins excluded, then the total, the bins not
hit and the exclusions with their reasons.

Cover bins that no test can hit are excluded in ``dv/cov/excluded_bins.txt``,
one per line, the bin's name (``*`` and ``?`` allowed) followed by its reason.
An exclusion without a reason, one that matches no bin and one whose bin was
hit each fail the target, as does a run whose data holds no cover point.
Verilator returns 0 from ``get_coverage()``, so no figure is taken from the
testbench itself.
