Verification flow
=================

The testbench, the reference model and the tests are described in :doc:`microarchitecture` (testbench access) and
:doc:`design_review` (the cases and their tests). This page describes how coverage is measured and how the checks run
in continuous integration.

Coverage
--------

``make test`` builds the top-level harness with Verilator line, branch and user coverage (``COVERAGE=1`` in
``dv/tb.mk``), and every test run writes its counts under ``build/coverage/data``. ``make coverage`` merges them with
``verilator_coverage`` and counts the points of ``rtl/*.sv`` per unit, so it must follow ``make test`` on the same
sources, and it fails when the sources changed in between or a run left no data. The unit benches do not add to the
figures. Line points are Verilator's statement blocks and case items, and branch points are both arms of every ``if`` and
``?:``. A unit passes with at least 90% of its line points and 90% of its branch points reached, and the total is held
to the same target. Each exclusion is a line of ``dv/coverage/exclusions.txt`` with its reason.

=============== ====================================================================
Unit            Files
=============== ====================================================================
upstream port   ``cht_up_*``
tag pipeline    ``cht_tag_*``, ``cht_dom_alloc``, ``cht_hash``
MSHR            ``cht_mshr*``
data path       ``cht_data_path``, ``cht_dp_*``
salt manager    ``cht_salt_*``
registers       ``cht_apb_regs``
shared          ``cht_ram_1rw``, ``cht_ram_1r1w``, ``cht_fifo``, functions of ``cht_pkg``
=============== ====================================================================

The cover points of the test plan are ``cover property`` statements in the bind modules of ``dv/coverage``, bound to
``cht_llc`` and ``cht_salt_mgr`` so that the RTL stays unchanged. They cover the five corner cases of the requirements,
one situation for each design review case, each re-key phase meeting each op kind at the decision, every queue and
buffer full, every error response and a reset in each salt manager state. A point that no build hits fails the target.
The report is ``build/coverage/report.txt``, the points never reached are listed in ``build/coverage/missed.txt``,
and ``build/coverage/html`` holds the annotated sources.

The figures below were measured over every top-level test at the five builds (763 runs) on the RTL as it was before
the compare stage was split, the data path registered and the per-ID order table added. ``make coverage`` was not run
on the present RTL.
The MSHR file counts the points of each of its entries, so a branch counts as reached only in the entries that took it.

=============== ================== ==================
Unit            Lines              Branches
=============== ================== ==================
upstream port   31/31 (100%)       54/54 (100%)
tag pipeline    76/76 (100%)       74/74 (100%)
MSHR            543/557 (97.5%)    1811/2094 (86.5%)
data path       43/44 (97.7%)      80/80 (100%)
salt manager    26/27 (96.3%)      42/42 (100%)
registers       38/40 (95.0%)      30/30 (100%)
shared          51/54 (94.4%)      156/156 (100%)
total           808/829 (97.5%)    2247/2530 (88.8%)
=============== ================== ==================

Of the 79 cover points, 59 were hit, 7 are excluded as unreachable and 13 were never hit (see the README's known issues).

Continuous integration
----------------------

``.ci/run`` runs ``make lint``, ``make elab`` and ``make test`` side by side. ``make formal`` and ``make mutants``
join them once the harness builds of ``make test`` are done, because every top-level test waits for its build, and
``make coverage`` runs as soon as ``make test`` has finished. Each harness build is built once, with coverage
(``COVERAGE=1``), so that the coverage report reads the runs of ``make test``. Every step runs even when another one
fails, and CI fails when any step fails. ``make coverage`` misses its target on this revision, so CI fails on it until
the target is met. Each step writes its log to ``build/ci/<step>.log``, and the run prints the logs in a fixed order
followed by the verdict, wall time and CPU time of every step.

The steps share one pool of job slots, a named pipe (``build/ci/slots``) that holds one byte per free slot in the
format of the GNU make job server. It holds ``JOBS`` slots, and ``JOBS`` defaults to ``nproc``. Every compile job of
the harness builds, every lint and elab job, unit bench, top-level test, proof and mutant takes a slot before it
starts and gives it back when it ends (``dv/slot.sh``), so a step uses the cores that the others leave idle and no
more than ``JOBS`` jobs run at once. The unit benches are the exception, because Verilator compiles each of them with
up to four jobs inside its one slot. The wall-clock limits of the mutants count from the moment the bench has its
slot. ``make test`` run on its own makes a pool of its own with ``JOBS`` slots.

Within ``make test`` the five harness builds run first, in one make that takes its compile jobs from the pool. The
unit benches, the hash check and the top-level tests follow, longest first by the times of the previous run
(``build/test_times.txt``), and a test does not check its build again (``CHT_BUILT=1``). A clean clone has no
previous run, so it starts the steps listed in ``dv/step_times.txt`` first, and ``prprime`` (about 700 s at the
default build) is among them. The mutants start slowest first by the seconds in ``dv/mutants/results.tsv``.

The harness builds split every generated function longer than 2,000 statements (``--output-split-cfuncs``). The
sequential blocks of the design otherwise become functions of 8,000 to 11,000 lines, which the compiler takes most of
the build to optimize. The split changes neither the coverage counts nor the speed of a test within the accuracy of
the measurement below.

Times
~~~~~

The times below were taken on the shared 8-core development machine with a load average mostly between 20 and 47
(median 36), so wall times are several times those of an idle machine, and CPU times (``/usr/bin/time``, and the shell's
``times`` in ``.ci/run``) are the better guide. "Before" is the previous ``.ci/run``, one step after another, run at
``JOBS=4``. "After" is this ``.ci/run`` in a clean clone with an empty ``HOME`` at ``JOBS=4``. Runs that could not
finish on the loaded machine were stopped.

=========== ==================================================== =====================================================
Step        Before, wall and CPU                                 After, wall and CPU
=========== ==================================================== =====================================================
lint        85 s CPU with elab (earlier figure)                  160 s, 53 s CPU, pass
elab                                                             106 s, 52 s CPU, pass
test        stopped after 61 min in the harness builds           five builds passed in about 1,000 s each, then
            (``COVERAGE=1``), ``COVERAGE=0`` not run             stopped after 7 min of steps
coverage    not in CI                                            not reached
formal      842 s, 243 s CPU, two proofs stopped at their 480 s  stopped, the first 4 of 10 passed
            limit by the load
mutants     stopped in the control runs to free the machine      stopped, 5 control runs passed
=========== ==================================================== =====================================================

================================================ ============= ============
Default harness build                            Wall          CPU
================================================ ============= ============
without coverage, ``JOBS=2``                     649 s         530 s
with coverage, ``JOBS=2``                        1,795 s       1,193 s
with coverage and the split, ``JOBS=4``          417 s         368 s
================================================ ============= ============

=================================== ===================== ===================== =====================
Test at the default build           CPU without split     CPU with split        Scale
=================================== ===================== ===================== =====================
``random_stress``                   3.7 s                 3.2 s                 0.3
``random``                          4.6 s                 3.8 s                 0.3
``prprime``                         70.1 s                69.8 s                0.1
=================================== ===================== ===================== =====================

Both ``prprime`` runs wrote the same coverage file. In an earlier side by side run, stopped to change the order of
the steps, the hash check passed in 88 s.

Estimates
~~~~~~~~~

The whole run was not timed on an idle machine, so the 8-core and 2-core times are estimates. They add the CPU time of
each step, divide the sum by the number of cores, because the pool keeps every core busy until the last jobs, and add
the longest job that can start late.

=================================== ============ =====================================================
Step                                CPU time     Source
=================================== ============ =====================================================
lint and elab, five builds each     105 s        measured
five harness builds with coverage   about 1,900  default build measured (368 s), others scaled
unit benches and hash check         about 3,000  rough, from the bench times of the mutant table
top-level tests, five builds        about 1,500  earlier figure (930 s) and ``prprime`` (about 700 s)
coverage report                     26 s         earlier figure
formal                              about 400    earlier figure (340 s) and the two proofs stopped here
mutants, 30 rows and control        about 5,900  wall times in ``results.tsv`` (5,079 s), control 800 s
total                               about 12,800
=================================== ============ =====================================================

On 8 cores this is about 1,600 s of work per core. ``prprime`` starts as soon as the builds are done and ends well
before the mutants, and the slowest mutant takes 320 s, so the run should take about 30 minutes. On 2 cores the same
work takes about 6,400 s, so the run should take about 110 minutes. The mutant and bench figures are wall times of
runs on a loaded machine and overstate their CPU time, so both estimates are high rather than low. The previous
order, one step after another, took 1,679 s on 8 cores without coverage.
