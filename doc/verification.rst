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
MSHR            ``cht_mshr*``, ``cht_order_tickets``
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

Directed tests
~~~~~~~~~~~~~~

The tests named ``cover_*`` drive the situations that the other tests reach rarely, or only in the lowest MSHR
entries, because an entry is allocated from the lowest free index. Each checks what :doc:`interface` says of its case,
and the reference model checks every response.

=============================== ======================================== ==========================================
Test                            Stimulus                                 Checks
=============================== ======================================== ==========================================
``cover_reset_salt_states``     a reset at every cycle of the salt       AXI readies low until initialization ends,
                                draw, the key streams and the install,   INIT_DONE held back by a stalled TRNG,
                                with the TRNG stalled, at every cycle    ``STATUS`` and ``IRQ_STATUS`` after every
                                around the epoch flip of a re-key, and   reset, 3R + 1 TRNG words per
                                in the last cycles of a walk             initialization, lines placed by the salts
                                                                         drawn after the last reset, a whole re-key
``cover_rekey_phase_ops``       a domain with an empty way mask and      requests complete while the TRNG is slow,
                                every MSHR entry hammers three lines, so ``STATUS`` after each reset, REKEY_DONE,
                                that most ops are replays, through four  epoch and no old-epoch line after each
                                re-keys cut by a reset after the flip,   walk, ``OCCUPANCY`` 0 for the domain
                                a slow salt draw and the end of a walk   without ways
                                with domain 0 reading in every free slot
``cover_mshr_every_entry``      a read ID and a write ID, each headed by responses in request order per ID, SLVERR
                                a miss on slow memory with the MSHR file exactly for failed fills and erroneous
                                full behind it (misses, held hits,       requests, one memory read for each missed
                                failed fills, six requests to one line,  line and none for a hit or a full-line
                                erroneous requests, full-line writes,    write
                                old lines during a walk), moved up the
                                entries by a varying number of misses,
                                and one round of read misses that holds
                                a line in every fill buffer slot
``cover_full_response_queues``  24 hits from four domains against a      exactly 8 lookups (``HIT_COUNT``) while
                                master that holds RREADY or BREADY low   the responses are held, all 24 after
=============================== ======================================== ==========================================

Figures
~~~~~~~

The figures below were measured on the present RTL over every top-level test at the five builds, with the harness
built with coverage (393 runs). The first columns leave out the runs of the ``cover_*`` tests. The MSHR file counts
the points of each of its entries, so a branch counts as reached only in the entries that took it.

=============== ================== ================== ================== ==================
Unit            Lines, before      Branches, before   Lines              Branches
=============== ================== ================== ================== ==================
upstream port   87/87 (100%)       152/152 (100%)     87/87 (100%)       152/152 (100%)
tag pipeline    81/81 (100%)       84/84 (100%)       81/81 (100%)       84/84 (100%)
MSHR            547/562 (97.3%)    1818/2104 (86.4%)  562/562 (100%)     1997/2104 (94.9%)
data path       54/55 (98.2%)      82/82 (100%)       54/55 (98.2%)      82/82 (100%)
salt manager    26/27 (96.3%)      42/42 (100%)       26/27 (96.3%)      42/42 (100%)
registers       39/41 (95.1%)      32/32 (100%)       39/41 (95.1%)      32/32 (100%)
shared          38/41 (92.7%)      114/114 (100%)     38/41 (92.7%)      114/114 (100%)
total           872/894 (97.5%)    2324/2610 (89.0%)  887/894 (99.2%)    2503/2610 (95.9%)
=============== ================== ================== ================== ==================

Without the ``cover_*`` tests 13 of the 79 cover points were never hit: ``c_full_b_queue``, ``c_full_fill_buffer``,
a reset in the five salt manager states other than IDLE and WALK, a REPLAY decision in DRAW, STEP, HOLD and DRAIN, and
the two points below. With them every point is hit or excluded. The line points still missed are the default arms of
four complete case statements and the bodies of two functions of ``cht_pkg`` (``slot_of``, whose calls Verilator
inlines, and ``toeplitz``, which the RTL does not call). The MSHR branches still missed are mostly two events in most
entries: an entry still in PROBE when a walk ends, which needs a miss decided in the last cycles of the walk, and a
writeback announced for the line of a live entry, which needs the walk to write back an old line while a miss of that
line waits to probe the old salts.

Nine points are excluded. Seven pair a re-key phase with an op that the phase cannot decide, and two name situations
that the fixes of DR-3 and PM-2 remove:

* ``c_dr3_second_writeback_same_line``: every writeback comes from a cached line or from the FILL of its line's entry,
  and an entry requests no FILL while a writeback of its line waits for its B, so no second writeback of a line is
  allocated before the first has its B.
* ``c_pm2_op_to_line_of_fill_request``: the MSHR file withholds the FILL request of an entry while the decide stage
  holds a NEW or REPLAY op to its line, and the point reads the request after that hold.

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
