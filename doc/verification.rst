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
to the same target. Each exclusion is a line of ``dv/coverage/exclusions.txt`` with its reason. It names an RTL line, a
cover point, or the rule that excludes every line of the ```ifndef SYNTHESIS`` blocks, which hold checker code that
only feeds assertions.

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
buffer full, every error response and a reset in each salt manager state. A point that no build hits fails the target,
and so does a count of points in the merged data that differs from the ``cover property`` statements declared. The
report ``build/coverage/report.txt`` gives each unit's figures and every cover point with its hits. The RTL points
never reached are listed in ``build/coverage/missed.txt``, and ``build/coverage/html`` holds the annotated sources.
The target also fails when ``genhtml`` cannot write the pages.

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

Interface rules
~~~~~~~~~~~~~~~

The tests below each check one rule of :doc:`interface` from the ports, with the reference model checking every
response. The harness reports each admission, the cycle in which a request leaves its queue, one cycle late from the
offer register that the admitted request loads. The issue probe gives the later cycle in which a request enters the tag
pipeline, and the tag rows are read through the backdoor.

The reference model allows SLVERR for a legal request only as a request of a failed fill. Each such response must leave
after the last beat of the failed read and be one of at most four for that read, and every one accepted after the read
was sent must have been accepted no later than the response of another. Once every request open when the failed read
was sent has answered, one of them must have answered SLVERR. A SLVERR read carries zero data on every beat, and every
beat of a read carries the same RRESP. The ready model (``dv/model/ready_model.cpp``) predicts ARREADY, AWREADY and
WREADY from the requests accepted, admitted and answered and the W beats taken before each cycle. The write data slots
are freed at a point that the ports do not show, so AWREADY is checked only where the other conditions decide it or
where the slots held are known to be all of them or fewer. The harness runs the ready model in every top-level test.
It checks every cycle from the first read of ``STATUS`` with ``INIT_DONE`` set after a reset until the next reset, and
every harness prints the number of cycles it checked when the test ends.

=============================== ======================================== ==========================================
Test                            Stimulus                                 Checks
=============================== ======================================== ==========================================
``reset_domain_registers``      every per-domain register written away   the per-domain registers at their reset
                                from its reset value, then resets of one values from the first cycle after each
                                to three cycles alone, under miss        reset, an APB write in that cycle, and
                                traffic on slow memory, and with AXI     reads of the domains that had no quota,
                                requests and an APB write waiting for    no ways or a cap of one line admitted and
                                the first cycle                          installed as at reset
``quota_write_cut``             quota writes with bits set above the     a quota judged on its cut value, refused
                                field, and an occupancy cap likewise     writes changing nothing, the cap cut to
                                                                         its line count
``irq_set_during_clear``        a failed writeback answered a fixed time WB_ERROR never lost: set after a clear in
                                after its data, and an IRQ_STATUS clear  the cycle the error sets it, ``o_irq``
                                swept across the cycle the error sets    seen or the bit set for every offset
                                the bit
``error_no_side_effects``       every erroneous shape from valid         no memory access, no install or removal,
                                domains, to a dirty cached line, to an   ``HIT_COUNT``, ``MISS_COUNT``,
                                uncached line and behind a same-ID miss  ``OCCUPANCY`` and ``MSHR_IN_USE``
                                                                         unchanged, data unchanged on read-back
``same_id_waits_on_channel``    a request waiting without a token, then  no handshake for the second request while
                                one of its direction and ID from another the first waits, the other direction
                                domain or the error queue, and one of    served, both answered in order once the
                                the other direction                      quota is raised
``id_partition_full_writes``    four write IDs of one domain held by     a fifth write ID answered after the first
                                partial-write misses on slow memory      of the four, that domain's reads and
                                                                         another domain's writes not held back
``config_second_cycle``         a quota raised from 0 under a waiting    the request admitted in exactly the
                                request, and a way mask flipped and a    second cycle after the access phase,
                                cap of zero written while a miss arrives misses issued into the tag pipeline from
                                every cycle                              that cycle on installed in the new ways,
                                                                         none issued from the third cycle after
                                                                         the cap installed
``mshr_in_use_timing``          a miss admitted by a quota write, and    the read returns the admission exactly
                                ``MSHR_IN_USE`` read with its access     when its access phase is two or more
                                phase zero to three cycles after the     cycles after it
                                admission
``plru_victim``                 misses made to map to one set of the     a fill into a set with an invalid way
                                bank the choice LFSR draws, until every  takes the lowest one, a fill into a full
                                set is full and three times over, with   set takes the tree-PLRU victim of every
                                read and write hits in between           access since the set was empty
``cap_own_line_victim``         a domain at its cap of two lines, both   the other own line replaced after an
                                in one set with another domain's lines   access to one, the one accessed last when
                                and invalid ways, missing on lines whose the other is outside the mask, no invalid
                                other candidates hold no own line        way or foreign line taken, nothing
                                                                         installed with both outside the mask
``cap_back_to_back_fills``      eight misses of a domain with a cap of   the domain never owning more lines than
                                one or two lines, answered by memory in  its cap, in ``OCCUPANCY`` and in the
                                the same few cycles                      arrays
``fill_error_merged``           a fill failing with SLVERR or DECERR on  no line installed by the failed fill, a
                                either beat, with whole-line, narrow and later read reading memory again
                                WRAP reads and partial and whole-line
                                writes of other IDs and domains sent
                                while memory is slow
``nonalloc_write_error_okay``   whole-line and partial writes of a       every BRESP OKAY and sent before memory's
                                domain without ways, some with a second  answer, ``WB_ERROR`` and ``WB_ERR_ADDR``
                                write merged, into memory writes         set, memory's line read back
                                answered SLVERR or DECERR
``ready_conditions``            a domain's queues filled behind a zero   ARREADY, AWREADY and WREADY in every
                                quota, a same-ID request from another    cycle against the ready model, each
                                domain, W beats held back behind four    condition of the table seen holding a
                                writes, erroneous requests filling their ready low
                                queue behind same-ID misses
``random_ready``                random traffic with throttled valids and the same, in every cycle of the run
                                readies, erroneous requests and a domain
                                with one MSHR token
``random_write_races``          random traffic with 30% of the legal     every read against the orders that the
                                requests aimed at lines with writes of   racing writes allow, a whole-line read
                                other IDs outstanding, whole-line,       of every raced line after the traffic,
                                partial and narrow, from the same and    races of each kind seen
                                other domains, with way partitions and
                                a domain without ways
``random_write_races_hot``      the same with 50% of the requests on 64  the same
                                lines and slow memory
``walk_moved_line_owner``       lines of one domain in the lower half of every line that another domain's miss
                                the ways, read or partly written by a    moved during the walk still owned by the
                                domain with the upper half right after   first domain and in its ways,
                                ``STATUS.WALKING`` rises                 ``OCCUPANCY`` against the scan
``rekey_walk_length``           an idle walk and one with 64 dirty       ``STATUS.WALKING`` polled back to back
                                lines                                    bounds the walk at no less than
                                                                         ``5 R SETS`` cycles
=============================== ======================================== ==========================================

Figures
~~~~~~~

The figures of ``make coverage`` are given with the measured results in the README, and ``build/coverage/report.txt``
holds the figures of each unit. The MSHR file counts the points of each of its entries, so a branch counts as reached
only in the entries that took it.

Seven points are excluded, each pairing a re-key phase with an op that the phase cannot decide.

The fixes of DR-3 and PM-2 remove the situations they were found in, so their points cover the condition each fix acts
on, and the command slot rule has a point of its own. The FILL retry of TR-2 has a point for each kind of op whose row
write retries a FILL, and one for the pass that follows a retry.

============================================ ===================================================== ====================================
Point                                        Condition                                             Hit at the default build by
============================================ ===================================================== ====================================
``c_dr3_fill_held_for_writeback_response``   an MSHR entry waits for its FILL (FILLQ) while a      ``evict_full_write``,
                                             writeback of its line waits for its B                 ``evict_fullwrite_evict_ooo``,
                                                                                                   ``random_errors``, ``random_rekey``,
                                                                                                   ``rekey_random``
``c_pm2_fill_withheld_for_decide_op``        an entry requests its FILL while the decide stage     ``murphi_fillq_merge_full``,
                                             holds a NEW or REPLAY op to its line, so the request  ``race_evict``, ``random``,
                                             is withheld                                           ``random_hot``, ``random_stress``
                                                                                                   and 15 others
``c_tr1_new_hit_and_target_take_last_slots`` a target command takes the last free command slot in  ``tr1_last_slot``
                                             the cycle after a NEW op issued, while a
                                             read-merge-write is at the queue head, and the NEW op
                                             is decided HIT or HIT_HOLD
``c_tr2_retry_behind_read_hit``              a FILL is decided FILL_RETRY one cycle after a NEW or ``tr2_fill_behind_each_candidate``,
                                             REPLAY read that hit was at the decide stage          ``tr2_fill_hit_stream``,
                                                                                                   ``fill_same_set_back_to_back`` and 5
                                                                                                   others
``c_tr2_retry_behind_write_hit``             as above, behind a NEW or REPLAY write that hit       ``tr2_fill_behind_each_candidate``,
                                                                                                   ``fill_same_set_back_to_back``,
                                                                                                   ``random_rekey`` and 6 others
``c_tr2_retry_behind_fill``                  as above, behind a FILL decided FILL                  ``tr2_fill_behind_fill``,
                                                                                                   ``tr2_fill_row_read_behind``,
                                                                                                   ``fill_same_set_back_to_back``,
                                                                                                   ``prprime_*`` and 5 others
``c_tr2_retry_behind_walk``                  as above, behind a WALK                               ``tr2_fill_behind_walk``,
                                                                                                   ``random_rekey``
``c_tr2_retry_behind_probe_hit``             as above, behind a PROBE_OLD decided PROBE_HIT        ``tr2_fill_behind_probe``
``c_tr2_retried_fill_allocates``             the first FILL decision of an entry after exactly one every ``tr2_fill_behind_*`` test,
                                             FILL_RETRY of it is FILL                              ``tr2_fill_hit_stream``,
                                                                                                   ``fill_same_set_back_to_back`` and
                                                                                                   15 others
============================================ ===================================================== ====================================

A NEW op and a target command that arrive in the same cycle still leave one slot, because the arbiter keeps two after
every reservation in flight, so ``c_tr1_new_hit_and_target_take_last_slots`` takes the last slot in the cycle after the
issue. The arbiter's grant and the service pick must then be made in the same cycle, which needs two slots returned at
once.

``tr1_last_slot`` drives this in 160 rounds (48 at the other builds). In each round a read miss has four to eight readers
of several IDs and domains, so that up to four wait behind its targets, and the memory model returns its fill data at a
chosen cycle. Around that cycle two domains send single-beat partial writes that all hit one cached line, so that each
read-merge-write holds the next at the queue head, and a third domain sends reads of lines that are not cached, whose
decisions need no command. The start of the writes is swept from 40 cycles before the fill data to 12 cycles after it.
The reference model checks every response, the cached line is read back after each round, and a round fails when its
requests are still outstanding 20,000 cycles after the last one was queued.

A retry is counted at the decide stage of the retried pass. Its cause is the op that held the decide stage in the cycle
before, classed by its early decision and outcome class, so a NEW hit counts even when the MSHR view then makes it
wait, and a WALK counts because a WALK that clears no way cannot retry a FILL. The point of the second pass follows the
entry of every FILL_RETRY decision to its next FILL or FILL_BYPASS decision.

Protocol monitor
----------------

Every top-level test runs with the protocol monitor of ``dv/tb/protocol.cpp``, which checks the channel rules of every
port independently of the RTL assertions. At the upstream port, RVALID and BVALID must stay high and every R and B field
unchanged until the beat is taken, an R or B beat must carry an ID with a request outstanding from an earlier cycle,
and a B must follow the last W beat of its write. At the downstream port, AR, AW and W must hold their valid and fields
until the handshake, every transaction must be one whole line (AxLEN 1, AxSIZE 5, INCR, line-aligned, every strobe and
the right WLAST), ARID must be below ``MSHRS`` and AWID below 8, an ID is never reused before its transaction completes,
and a line never has a read and a write, or two writes, outstanding at once. PREADY must follow ``i_rst_n``, and PRDATA
and PSLVERR are read only with PREADY. ``protocol_selfcheck`` feeds the monitor 35 hand-written bad traces, at least
one per rule, and requires exactly the expected violation at the bad cycle, and no violation on a legal trace.

Continuous integration
----------------------

``.ci/run`` runs ``make lint``, ``make elab`` and ``make test`` side by side. ``make formal`` and ``make mutants``
join them once the harness builds of ``make test`` are done, because every top-level test waits for its build, and
``make coverage`` runs as soon as ``make test`` has finished. Each harness build is built once, with coverage
(``COVERAGE=1``), so that the coverage report reads the runs of ``make test``. Every step runs even when another one
fails, and CI fails when any step fails, ``make coverage`` among them. Each step writes its log to ``build/ci/<step>.log``, and the run prints the logs in a fixed order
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
previous run, so it starts the steps listed in ``dv/step_times.txt`` first, and the three ``prprime_*`` tests are
among them. Each runs the 1,000 trials of one prime size, 171 s to 281 s with coverage at the default build, where
the single test they replace took 849 s and once reached the 900 s limit of a test under load. The mutants start
slowest first by the seconds in ``dv/mutants/results.tsv``.

The harness builds split every generated function longer than 2,000 statements (``--output-split-cfuncs``). The
sequential blocks of the design otherwise become functions of 8,000 to 11,000 lines, which the compiler takes most of
the build to optimize. The split brought the default build with coverage from 1,193 s to 368 s of CPU time, with no
change in test speed or in the coverage file written.

Times
~~~~~

Times are given in CPU seconds, because the development machine is shared and its wall-clock times follow the load of
other jobs. They were measured on the RTL and tests of revision 0b7d69f, before the registered admission grant, the
FILL give-way and the MSHR area cut, and have not been measured again since. The first column is the ``.ci/run`` of
revision 0b7d69f, in a clean clone with an empty ``HOME`` on the 8-core development machine with 8 job slots. It took
2,571 s and 15,832 s of CPU time, with every step passing. The second column was measured on the same machine in a
clean clone of revision 4600689, which adds the changes below to the same RTL and tests, with ``JOBS=2`` (two job
slots, not pinned with ``taskset``), at a load average of 16 to 27 from other jobs. ``make formal`` and ``make mutants`` ran side
by side on one pool of two slots with an empty compiler cache. ``make lint`` and ``make elab`` come from a ``.ci/run``
with ``JOBS=2`` that was stopped during the harness builds, because the full run would not have finished on the loaded
machine in the time available. ``make test`` and ``make coverage`` were not run again in full after the changes.
The r1, small and r8 harnesses were built through one cache after the default harness, and their 91 tests each gave
the same verdicts as before (``perf_miss`` failing, as listed), with coverage data files byte for byte identical to those of
the 0b7d69f run.

=========== ========== ========== ===================================================================
Step        Before (s) After (s)  Result after the changes
=========== ========== ========== ===================================================================
lint        67         67         pass
elab        54         54         pass
test        7,877      not run    estimated at about 6,800 s, r1, small and r8 checked
coverage    48         not run
formal      2,724      1,386      16 runs pass, with the same depth and cover lines as before
mutants     5,062      2,137      27 killed, M20 equivalent, M10 and M34 waived, as before
=========== ========== ========== ===================================================================

Three changes give these savings, and none of them changes a test, a build, a proof depth or a mutant.

- Every Verilator build compiles through ccache, which ``.ci/run`` installs when it is missing and keeps in
  ``build/ccache``, empty at the start of a run. A mutant bench then compiles only the files that its mutation
  changes, and the control benches of ``make mutants`` reuse the objects of the unit benches of ``make test``. The
  mutant copies build the tag bench with relative paths, because the absolute path of a copy would otherwise appear in
  the generated code. In the run above, 687 of 922 compiles came from the cache, and every mutant was still killed by
  the same check as before. The control benches started with an empty cache there, while in ``.ci/run`` they find the
  objects of ``make test``, except those of the tag bench.
- The hazard runs and the two-entry target run of the MSHR proof use Glucose (``abc bmc3 -g``). The two-entry hazard
  run fell from 1,450 s to 313 s and the target run from 575 s to 425 s, both still to 18 frames.
- ``formal/run.sh`` starts the proofs longest first.

Each part was also measured on its own with ``JOBS=2``.

========================================================= ======================= =================================
Part                                                      CPU (s)                 Note
========================================================= ======================= =================================
default harness build with coverage                       438                     Verilator 20, model 215, harness
                                                                                  and tests 180, runtime 23
r1 harness build after the default one, one cache         278                     38 of 97 compiles from the cache,
                                                                                  the default build 452
small harness build after those two                       196                     38 of 78 compiles from the cache
r8 harness build after those three                        330                     38 of 103 compiles from the cache
salt benches, default build, without ccache               159                     153 of it C++ compiles
salt benches in a mutant copy, from the cache             16                      23 with M26, which recompiles
                                                                                  one file and is killed
mutant benches, empty cache                               119, 192, 109, 40, 108  up, tag, MSHR, data path, salt
the same benches in a second copy                         10, 127, 88, 7, 14      tag still with absolute paths
tag bench build in a second copy                          131, 39                 testbench path absolute, every
                                                                                  path relative
========================================================= ======================= =================================

The makefiles of the MSHR and tag benches compile at ``-O0``, and most of the time of these benches from the cache
is simulation.

Some candidates saved nothing and were left out. ``OPT_FAST=-Os`` for the harness build took 458 s against 438 s.
``-O1`` for the tag and MSHR benches raised their runs with an empty cache from 192 s and 109 s to 418 s and 348 s.
Whether the faster simulation would repay that in the mutant runs, where most objects come from the cache, was not
measured. CaDiCaL (``abc bmc3 -c``) was slower than the default solver on the hazard run, and Bitwuzla and
Boolector gave the MSHR covers no gain over Yices.

The five unit benches of ``make test``, run on their own on two slots with an empty cache, took 1,654 s and passed,
with 143 of their 464 compiles taken from the cache. The estimate for ``make test`` assumes that the top-level tests
cost what they did before. It takes off about 500 s for the Verilator runtime, which the 32 unit bench builds now
compile once for each set of compiler flags instead of once each, and about 600 s for the harness objects that the r1,
r2, r8 and small builds take from the default build. Two cores then need about 10,500 s of CPU time, or about 88
minutes, which is inside the two-hour limit of a CI run but not by a wide margin. That figure is an estimate, not a
measurement. The harness builds (about 1,600 s with the cache) and the top-level simulations take most of what is
left.

Gate-level simulation
---------------------

``make gls`` (``dv/gls/run.sh``) simulates the netlist of the 256 KiB build from ``make synth`` in Icarus with the
ASAP7 cell models and the macro models of ``dv/gls``, and ``CHT_GLS_NETLIST`` names another netlist. The testbench
``dv/gls/cht_gls_tb.sv`` is compiled twice and both runs go in parallel. The target fails when either run fails, cannot
be compiled or runs past ``CHT_GLS_TIMEOUT`` (1,800 s by default).

========= ============================================= ======================================================
Run       Start state                                   Pass condition
========= ============================================= ======================================================
xcheck    every flop and macro row unknown (library     every control output known from the release of reset
          flop model)                                   to the end of the test
smoke     every flop and macro row random (flop model   every response as expected and every control output
          of ``dv/gls``)                                known, to the end of the test
========= ============================================= ======================================================

The control outputs are the AXI valids and readies of both ports, PREADY, PSLVERR, the interrupt and the TRNG ready. The
B and R payloads must also be known while their valid is asserted. ``i_rst_n`` is low at the first two rising clock
edges.

The test reads the ID register, polls ``STATUS.INIT_DONE``, and then runs a directed part and a random part. The
directed part writes eight whole lines and reads them back, reads eight misses, and makes a partial write and narrow
reads of one line. The random part makes 200 reads and writes (``+random_ops``) over 24 lines. Each is one or two beats
long and starts at either beat, and a quarter of the writes have random strobes. The testbench keeps its own copy of
every line, made from the memory model's initial pattern and every write it issued merged by strobe, and compares every
R beat with it. It also checks the ID, response and last flag of every B and R beat, and the length, size, burst,
address and ``WLAST`` of every downstream burst. The memory model answers reads in order after six cycles. Each run ends
by printing what it compared.

The result of ``make gls`` is given with the measured results in the README.

On the netlist of an earlier revision the X check failed. Unknown values reached the registered decision and the MSHR
entry states at cycle 2 from the decide-stage registers of the tag pipeline and the payload registers of the MSHR file,
which are not reset, and some MSHR entry states stayed unknown through reset because synthesis had re-encoded them
one-hot and merged the reset into their next-state logic. The MSHR file now masks its input payloads with their valid
bits, resets the fields its status reads, and keeps its state registers in their binary encoding.

MSHR file split
---------------

``rtl/cht_mshr.sv`` was split into ``cht_mshr`` and ``cht_mshr_offer`` (the AR, FILL and REPLAY offers).
``formal/cht_mshr_split.tcl`` checks the split with Yosys against the unsplit file of commit 89fce47 at the default
build: both designs are flattened with their assertions removed and their RAMs mapped to flops, the nets that moved
under ``u_offer`` are matched by name, and ``equiv_make``, ``equiv_simple -seq 2``, ``equiv_induct -seq 1`` and
``equiv_status -assert`` proved all 43,594 equivalence cells (699 s). This shows that from equal states every output and
every matched net stays equal. It is a one-time check and is not part of ``make formal``.

The target service was then moved from ``cht_mshr`` into ``cht_mshr_serve``. ``formal/cht_mshr_serve_split.tcl``
checks that move in the same way against ``rtl/cht_mshr.sv`` of the commit before 6ed4633, with 8 MSHRs and 2 domains
to keep the run short. Run with the MSHR files of 6ed4633, it proved all 13,178 equivalence cells (168 s). It is also
a one-time check. The offers were later driven from flops, which gave the offer module inputs that the older file does
not connect, so the check no longer applies to this revision's files and the offer change rests on the MSHR file's
assertions and proofs.

Timing checks
-------------

``make synth``, ``make unit-check`` and ``make pnr`` time every port, ``i_rst_n`` included, and check what they time
with ``syn/constraint_check.tcl``. Each fails when a data port lacks a minimum or a maximum delay for either edge, or
when an endpoint is reached by no constrained path (OpenSTA ``check_setup``). The log names every such port and
endpoint, and gives the paths from ``i_rst_n`` on their own. ``make synth`` checks both the synthesized and the buffered
netlist, ``make unit-check`` the buffered unit, and ``make pnr`` the routed unit in its sign-off report.

Unit checks
-----------

``make unit-check UNIT=name`` (``syn/unit_check.sh``) synthesizes one unit of the 256 KiB build with the layout's own
configuration and times the netlist against ``syn/pnr/unit.sdc`` after buffering, before placement. It prints the unit's
cells, worst setup and hold slack and the worst slack of every failing group of endpoints, and it fails above 40,000
cells or on an untimed port or endpoint. It takes ten to fifteen minutes a unit and is the check to run before a layout
is started. Negative slack is printed but does not fail it, because wires are not known before placement.

Layout
------

``make pnr`` lays out the units of the 256 KiB build with the flow and the port budgets described in
:doc:`microarchitecture` (Layout). ``syn/pnr/check_layout.py`` writes one line per unit to ``build/pnr/UNIT/check.txt``
and ``syn/run_pnr.sh`` collects them in ``build/pnr/summary.txt``. A unit fails when its flow stops, runs past
``CHT_PNR_TIMEOUT`` (8 hours by default), leaves an untimed port or endpoint, or leaves a report or section that the
check cannot read. The results of each unit, with the revision it was laid out from, are given with the measured results
in the README.
