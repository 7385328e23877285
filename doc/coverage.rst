Coverage
========

Line and branch coverage of the RTL of Squaresail-ERU and of the queue manager
(``sqs_vqm``), and the cover points of the test plan, are measured in
Verilator, which runs the same testbenches as the project simulator. ``make
coverage`` builds and runs the tests of the test list with coverage on, merges
what they reached and fails when the line or branch coverage of a unit or of
the total is below 90 %, when a cover
bin is neither hit nor excluded, when a build or a test fails, or when an
exclusion no longer holds. The cover points themselves are described in
`Verification <verification.rst>`_.

Measurement
-----------

The test runner (``dv/run_tests.py``) groups the tests of ``dv/tests.list`` by
top, sources and defines (the size variables and ``-D`` options) and builds
each group once with ``verilator --binary --timing --assert --coverage-line
--coverage-user``, so tests that differ only in their plusargs share a build.
Two builds are verilated at a time, the largest first, and the tests of a build
start as soon as it is done. Every test run, every build and every compile job
of the make that Verilator starts takes a slot of one jobserver: that of the
make that called the runner, when it runs with ``-j``, or else one of the
runner's own with ``JOBS`` slots. ``make -j 8 coverage test`` thus keeps both
targets to 8 jobs together, and CI runs them so. Every test runs with its own plusargs and ``+seed``,
and passes when it exits with status 0 and prints its ``PASS`` line.

The builds of the queue manager's system testbench (``tb_vqm``) take the
control file ``dv/cov/tb_vqm.vlt`` as well, which turns off the points of the
testbench and of the units of Squaresail-ERU. Those units are measured by their
own tests, and the C++ of the build is a seventh smaller without them.

The report (``dv/coverage.py``) merges the coverage files of the passing tests
with ``verilator_coverage`` and fails when a passing test wrote none. It keeps
the line and branch points of the files in ``rtl/sqs_eru.f`` and
``rtl/sqs_vqm.f``, the common pieces included, and names each point by its
module instead of its instance, so that ``verilator_coverage`` adds up every
instance, top and size of a module. The figures are those of
``verilator_coverage --report summary,hier`` on the result
(``build/cov/rtl.dat``), in total and by design unit, and the runner adds the
design units of a unit together. A unit of Squaresail-ERU is a block with its
submodules (``sqs_tdn`` holds ``sqs_tdn_head``), while every module of the
queue manager is a unit of its own, except ``sqs_vqm_sched_pick``, which is
counted with ``sqs_vqm_sched``. The common pieces of ``rtl/sqs_common.f`` form
one unit (``common``). The top of Squaresail-ERU holds only instances and has
no points, so it is not counted as a unit. The macro model in
``rtl/sqs_model.f`` and the testbenches are not measured.

Every unit and the total are checked against ``COV_MIN`` in lines and in
branches. Verilator never counts an arm of a function that ends in
``return``, although the arm runs. The case items of ``cause_rank`` and
``end_state`` (9 line points of ``sqs_vqm_fn``) and the five ``if`` arms of
``first_cause`` (branch points) are such arms, so they are listed as not
reached, and the unit meets ``COV_MIN`` without them. A unit held to a lower
minimum is listed with its reason in ``dv/coverage.py``, and the target fails
once such a unit reaches ``COV_MIN`` until the exception is removed. No unit
is held so at present. The units are taken from the modules declared in the
two file lists, so a unit with no point in the merged data fails the target, as
every unit of Squaresail-ERU does in a run of the queue manager's tests alone.

========= =====================================================================
measure   counted item
========= =====================================================================
line      a Verilator line point: a block of statements, an arm of an
          ``else if`` chain or a ``case`` item, covered when it has run
branch    a Verilator branch point: an arm of an ``if`` with its ``else``
          (written or not) or of a ``?:`` operator, covered when taken
========= =====================================================================

Code between ```ifndef SYNTHESIS`` and its ```endif`` holds the assertions and
the counters they use. It is not design logic and is left out of the figures.
Toggle, expression and FSM coverage are not measured.

A test marked ``known_issue`` in the test list is run, and its failure is
reported without failing the target, as in ``make test``. A test marked
``known_issue_verilator`` is treated so in this target only. The coverage of
such a test is missing from the figures while it fails.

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
tests of Squaresail-ERU at the default sizes reach every line and branch that
its whole list reaches, but the size bins and several cover points need the
builds at 64 and 4,096 tags, 1 and 128 queues and 1 and 8 engines. The system
tests of the queue manager run at 15 VFs and at the two extremes, 1 VF with
64 tags and 63 VFs with 4,096 tags. The variables are:

============= ============ ====================================================
variable      default      meaning
============= ============ ====================================================
``COV_SIZES``              sizes to run, as ``TAGS:IOQ:DMA``; empty runs every
                           test of the list
``COV_SKIP``               tests left out, by name or pattern (``fifo_*``)
``COV_MIN``   90           required line and branch coverage of every unit
                           and of the total, in percent
``TEST``                   run only these tests (names or patterns)
``SEED``      1            seed of every test
``JOBS``      ``nproc``    tests, builds and compile jobs at a time, when
                           make runs without ``-j``
============= ============ ====================================================

The size variables set the sizes of tests that name none, as in ``make test``.
The results are written to ``build/cov``:

==================== ==========================================================
file                 contents
==================== ==========================================================
``summary.txt``      lines and branches per unit and in total, exclusions
                     and cover points
``uncovered.txt``    every line and branch point not reached, with its source
``annotated/``       the sources annotated with their counts
``merged.dat``       the merged coverage data of every passing test
``rtl.dat``          the points of the measured RTL, by module
``run/NAME/``        log and coverage data of each test, and ``results.txt``
``build/NAME/``      each Verilator build and its log
==================== ==========================================================

Builds are kept in ``build/cov/build`` between runs, so a second run
recompiles only what has changed. ``verilator_coverage --rank`` on the files
``build/cov/run/*/coverage.dat`` orders the tests by what each adds. The
report fails on a line of the coverage data or of the tool's summary that it
cannot read, on a summary without line or branch figures, and on a tool that
fails or runs past 30 minutes.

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

Only code that no test can reach is excluded. Reachable code that no test
reaches is not excluded, so it stays in the figures and is listed under
Results with the reason it is not reached.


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

The figures below are of Squaresail-ERU alone, measured at seed 1 by ``make
coverage`` over the whole test list but the tests of the queue manager, 151
tests in 28 builds, on the RTL of this release. Every test
passed in Verilator. The counts are Verilator's line and branch points, merged
over instances, parameter sets and sizes as described above.

========== ===================== =====================
unit       lines                 branches
========== ===================== =====================
sqs_tag    100.0 % (96 of 96)    100.0 % (148 of 148)
sqs_qctx   100.0 % (19 of 19)    100.0 % (36 of 36)
sqs_tdn    98.8 % (81 of 82)     97.7 % (125 of 128)
sqs_dmq    100.0 % (53 of 53)    98.3 % (59 of 60)
sqs_rst    100.0 % (41 of 41)    98.1 % (53 of 54)
sqs_evt    100.0 % (77 of 77)    100.0 % (80 of 80)
sqs_csr    100.0 % (38 of 38)    100.0 % (38 of 38)
common     100.0 % (33 of 33)    100.0 % (50 of 50)
total      99.8 % (438 of 439)   99.2 % (589 of 594)
========== ===================== =====================

Of the 357 cover bins, 35 are excluded and the other 322 are all hit.

The run took 79 minutes at ``JOBS=4`` on a machine of 8 cores shared
with other work (load average 16 to 84, 42 on average), and 150 minutes of CPU
time. The build at 4,096 tags, 128 queues and 8 engines per direction took 43
minutes of it.

Six points were not reached in that run. Each shares its source line with a
point that was reached, and an exclusion removes whole lines, so they stay in
the figures. Three of them are reached by tests added since, as measured with
``make coverage TEST="..." COV_SIZES=1024:64:4 COV_MIN=0``:

============================== ==============================================
test                           point
============================== ==============================================
``eru_qctl_wait``              CREATE_CQ waiting for room in the
                               queue-control output
``eru_fault_wait_delete_cq``   DELETE_CQ waiting for its turn at the CQ
                               check, while a queue fault waits for a slot
``eru_tap_pairs``              an AR and an AW with one new ID in the same
                               cycle on one tap
============================== ==============================================

The other three are not reached. Their lines are those of the RTL of this
release.

======================= ===================== ====================================
point                   code                  why no test reaches it
======================= ===================== ====================================
``sqs_rst.sv`` 273      controller-fatal      not measured yet: ``eru_fatal_enable``
``if`` then             event taken in the    times the event against the enabling
                        ENABLING cycle        write at every offset from -3 to +3,
                                              and was added after the run
``sqs_tdn.sv`` 394      queue fault whose     unreachable: the bit clears only
``if`` then             pending bit was       when its own fault is taken or at
                        cleared before its    the queue and table clears of a
                        decision              controller reset, which flush the
                                              pick as well, and a taken queue is
                                              picked again only once its cleared
                                              bit has come through
``sqs_tdn_head.sv`` 209 ABORT of an active    unreachable: a delete or abort
``else``                SQ with no free       leaves the FIFO only with a slot
                        teardown slot         free and keeps it until it has
                                              decided (assertion
                                              ``a_finds_slot``)
======================= ===================== ====================================

``eru_fault_wait_delete_sq`` deletes an SQ whose queue fault waits for a slot.
At seed 1 the delete took the first slot that freed, and the fault was then
dropped because its SQ was no longer active, with its pending bit still set.

The units of the queue manager have no figures from a whole run yet. The
build of ``tb_vqm`` at 15 VFs is verilated in 22 s. Without
``dv/cov/tb_vqm.vlt`` it compiles 221 C++ files (35 MB) in 639 s of CPU time,
228 s at ``-j 4`` with a load average of 6 to 17, and the control file takes
5 MB off. The build at 63 VFs and 4,096 tags is twice that size (72 MB). In a run at ``JOBS=2``
with a load average of 50 to 70 on the shared machine, both builds ran past
the limit of 60 minutes per build and failed.

The scheduler's unit test once failed in Verilator only, because it set
elements of one input vector in several writes of a cycle and Verilator kept
the last. It now builds each vector and assigns it once per cycle.
The unit tests of ``sqs_vqm_host`` and ``sqs_vqm_map`` are marked
``known_issue_verilator``, with their cause in the README's known issues, and
their coverage is missing from the figures while they fail.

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
