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

``.ci/run`` runs ``make -j lint elab`` and then ``make test``, ``make formal`` and ``make mutants`` in turn, with the
harness built without coverage (``COVERAGE=0``). ``make coverage`` misses its target, so it runs outside CI until it
meets it. It runs every target even when an earlier one fails, and ends with the wall and CPU time of each. Parallel jobs
are taken from ``nproc`` (or ``JOBS``). The five harness builds share one job limit, the code that runs once per model is
compiled without optimization, and the top-level tests and the mutants start longest first by the times of the previous
run.

The CPU time of each step was measured on a loaded machine, except where noted. The 2-core figure divides the total
by two, and the 8-core figure adds the longest serial parts (a build's largest file, ``prprime`` and the slowest mutant)
to an eighth of the total.

=================================== ================ ===============================================
Step                                CPU time         Source
=================================== ================ ===============================================
lint and elab, five builds each     85 s             measured
five harness builds with coverage   about 2,600 s    default build measured (543 s), others scaled
top-level tests, five builds        about 930 s      measured
unit benches and hash check         not measured
coverage report                     26 s             measured
formal                              about 340 s      measured (``make formal``, 3 jobs, loaded machine)
mutants, 30 rows and control        about 4,000 s    recorded times of the previous full run
=================================== ================ ===============================================

These figures were taken with the harness built with coverage, before CI dropped it. Without the unit benches, the
total is about 7,900 s, which is about 65 minutes on 2 cores and about 25 minutes on 8.

On this revision, ``.ci/run`` in a clean clone on 8 cores, with another mutant run beside it, took 22 minutes from its
start to the end of ``make test`` and 5 minutes for ``make formal``. Its ``make mutants`` step was stopped, and the
mutants were run on their own with ``make mutants`` (18 minutes on 8 cores). The whole run was not timed end to end.
