Pinite-BPU verification
=======================

The top-level testbench drives ``pn_bpu`` through its ports from class models
of the fetch unit and the back end, and compares the responses, the register
reads and the recovered partial sums with a reference model of
"Pinite-BPU interface specification". The model reads the design only through
the take-effect report and the observed registers listed below. Unit
testbenches check ``pn_sum``, ``pn_trk`` with ``pn_rcv``, ``pn_trn``,
``pn_wgt`` and ``pn_csr`` against models of their own, and bound checkers
carry the assertions of each unit into the tests.

The testbench is plain SystemVerilog classes in ``pn_tb_pkg`` with a virtual
interface (``pn_bpu_if``) and one clocking block. It runs in the simulator
named in ``tools/README.rst`` and also builds in Verilator 5 with ``--timing``
for coverage. Per-cycle payloads are drawn with ``$urandom`` within the legal
ranges, because ``randomize()`` is slow in Verilator. The solver draws only the
traffic knobs of the random tests.

Structure
---------

In each cycle the environment (``pn_env.step``) samples the ports through the
clocking block and the bound monitors, lets the model process the cycle and
lets the stimulus classes see what happened. It then plans and drives the
inputs of the next cycle.

================  ==========================================================
class             role
================  ==========================================================
pn_model          reference model of the algorithm and of the port timing
pn_scoreboard     checks, error counts and cover points
pn_fetch          fetch and BTB model, blocks of 0, 1 or 2 slots
pn_backend        back end with resolutions, squash-afters, commits, flushes
pn_apb_driver     APB3 master, queued transfers back to back, background traffic
pn_env            the cycle loop, reset, drain and the final report
pn_tests          the tests, selected by ``+TEST=<name>``
================  ==========================================================

``dv/tb/pn_obs_bind.sv`` binds three small monitors. The one in ``pn_wgt``
rebuilds, from the take and arrival report and the queue entries of the op
stages, the set of ops that take effect in each cycle, by bank and update
entry. The ones in ``pn_sum`` and ``pn_trn`` copy ``pn_sum_sr_q``,
``pn_sum_hist_q``, ``pn_trn_r_q`` and ``pn_trn_g_q``. They write into
``pn_obs_pkg`` at the falling edge, and a test fails if a monitor is not bound.

``dv/sva/pn_bpu_proto_chk.sv`` is bound into ``pn_bpu`` and flags each protocol
error of the interface specification (section Protocol errors) and the APB3
handshake rules. It follows the live tags from the responses and the events,
and applies these rules:

* A resolution or squash-after of a tag that is not live is flagged, except
  for a tag that was live at a reset, presented before the first branch after
  that reset is allocated. The checker keeps the tags live at a reset until
  that allocation, also across further resets, and learns of the allocation
  from the response in s + 2. Such a resolution is still flagged when its
  branch was resolved before the reset.
* The tag, resolution and outcome of a presented commit slot are checked only
  when a tag is live for that slot, counting the tags answered in the cycle,
  because a slot without one is ignored.
* A commit slot younger than the winner of a redirect of the same cycle is
  flagged, whether or not it transfers. A flush has no winner, because it
  wins over the redirect.
* A commit slot that has been valid without a break since reset is flagged
  once a branch has been allocated after the reset, as a commit of a branch
  from before the reset.
* A commit slot presented with ready low in a flush cycle, or younger than
  the redirect winner, names a squashed branch. It is flagged in every later
  cycle in which it is still valid without a break, a transfer included.

``dv/tb/tb.f`` also lists the unit checkers of ``dv/sva``, so
their assertions run in all top-level tests. ``dv/sva/pn_bpu_inv_chk.sv`` is
bound into ``pn_bpu`` as well and checks the invariants of the whole block
against a shadow (see Formal), so the top-level tests also run the properties
of the whole-block proofs.

Reference model
---------------

The model keeps the weight table (H + 1 banks of N rows, zero after reset),
SR and SG, R, G and path, the live branches in age order, the update queue and
the registers. Each live branch holds its row, y, d, SR and SG before it and
the weights it read in all banks. A cycle is processed in this order:

#. The APB access of the cycle. A read is compared with the value that the
   register holds in the access cycle, which is the model's state before it
   processes the cycle. A write to CTRL or THETA takes effect at once, so it
   governs the block accepted and the commits accepted in the same cycle.
#. The response of the cycle is compared with the block predicted in the
   previous cycle.
#. The events of the cycle. A flush applies the commits of the cycle, squashes
   all live branches and sets SR and SG to R and G. Otherwise the oldest
   mispredicting live resolution or live squash-after wins (a misprediction
   beats a squash-after of the same branch). It squashes the younger branches,
   kills the block accepted in the previous cycle and restores SR and SG, and
   then the commits retire. Without a redirect the block accepted in the
   previous cycle is predicted. A commit slot takes effect only when a tag is
   live for it at the start of the cycle (one for slot 0, two for slot 1).
   An ignored slot trains nothing, leaves R, G and path alone and is not
   counted.
#. The block accepted in this cycle takes its weights from the table as it
   stands, which holds the ops reported up to the previous cycle.
#. The ops that the weight-store monitor reports for this cycle are applied,
   oldest update first. Queue entries are freed, and the updates of the
   commits of the previous cycle then enter the queue.
#. The counters take the events of the cycle. NPRED counts the slots of the
   response, NCMT the commits, NSTALL the retire stall and NMISP the
   mispredicted commits of the previous cycle. A counter written in this cycle
   is zero instead.

The restore walks from R and G along the surviving live branches, with the
weights that branch read and the direction its path kept, and checks the
result against the checkpoint of the branch. A commit that trains pushes one
update of H + 1 ops, and the n-th update since reset is entry n mod UQ. The
update enters its entry at the end of its T1 cycle, because its first op can
be reported in the following cycle, and the entry must be free by then. An
entry is freed in the first cycle after the report of its last op in which
the older entry is freed too, in queue order and at most two a cycle. Each
reported op is checked against its entry. It must be pending, must not pass
an older op on the same weight, and must come no earlier than two cycles after
its commit. All pushed ops must be reported before the test ends.

STATUS is checked exactly in every read. SWEEP_BUSY is 1 in each cycle before
the first cycle after the sweep. UQ_LEVEL counts the updates pushed and not
freed up to the cycle before the access cycle.

Commit ready
------------

The specification fixes when ``pn_cmt_ready`` must be low, which is whenever
accepting two more commits could overflow the update queue. Apart from the
first cycle after the sweep it does not say when ready must be high. The model
keeps the queue by the rules above and checks each cycle after the sweep:

* Ready high in cycle c. Two commits accepted in c, both training, must find
  their entries free at the end of their T1 cycle c + 1, counting the updates
  of the earlier commits and the entries freed up to c + 1. A failure is an
  overflow that the ports could really have caused, so the check flags only
  real faults. It cannot see an overflow that another request stream would
  have caused by delaying a report, because it follows the reports of the run.
* Ready low in cycle c. We require ready high when the commits of cycles
  c - 2 and c - 1, all counted as training, and two more would find their
  entries freed by cycle c - 2. This is a bound, not
  the specification. A register that takes the report of cycle c - 1 into
  account could raise ready one cycle earlier, and the model counts such
  cycles as ``cmt_ready_low_within_slack``. The slack is
  ``pn_model.cmt_ready_slack`` (1).

The cover point ``cmt_ready_on_recent_free`` counts cycles in which ready was
high while an entry that two more commits needed had been freed in the last
three cycles, so the first check runs near its edge.

Checks
------

=====================  ==================================================================
check                  rule
=====================  ==================================================================
response               valid, slot valid, taken, y and tag of every answered slot, and
                       hist, in every cycle
SR and SG registers    equal to the model in every cycle whose previous cycle had no
                       redirect or flush, so also two cycles after every recovery
R and G registers      equal to the model's R and G after the commits of two cycles
                       earlier
training               each op reported once, in order on one weight, not before the
                       cycle after T1, and none left at the end
update queue           no push onto an entry with ops pending
ring                   no block answered with more than RING branches live
request ready          low in reset and the sweep, high in the first cycle after the
                       sweep, high when the live branches and two for a block in P1
                       leave room for two more, and high in a redirect cycle whose
                       winner age is at most RING - 3
commit ready           low in reset and the sweep, high in the first cycle after the
                       sweep, and in later cycles as described under Commit ready
reset                  every output zero while in reset, including the two synchronizer
                       cycles, and PREADY high outside reset
registers              read data and PSLVERR of every access, every counter read exactly
                       by the counting cycles of the specification, and STATUS exactly
                       in every read, also at the end of the sweep and with the queue
                       busy
=====================  ==================================================================

A test ends by draining (fetch stops, the branches resolve and retire, and
the ops are reported) and reads all registers. It prints
``TEST PASSED: <n> checks`` only with n > 0 and no error, and otherwise ends
with ``$fatal``. A cycle watchdog and a no-commit watchdog end a hung test.

Recovery measurement
--------------------

On each redirect the model counts whether the front end offered the corrected
block in the redirect cycle, whether it was accepted then, and whether it was
answered two cycles later. A bubble is a corrected block that was offered in
the redirect cycle and not accepted while the winner age was at most RING - 3.
Blocks refused with a fuller ring, and corrected blocks killed by an event of
the next cycle, are counted apart. Each test prints the figure.

Stimulus API
------------

``pn_fetch`` offers, in order of precedence, a block from ``force_q``, from a
``pn_block_source`` when ``source`` is set, from ``block_q`` when
``use_queue`` is set, or a random block (slot mix ``slot_weight``, addresses
from a hot pool with ``p_hot`` percent). In a redirect cycle it offers a new
block with ``p_corrected`` percent. A ``pn_block_source`` provides
``next(cycle, corrected)``, ``observe(sample)``, which runs in each cycle before
the back end takes the response, ``redirect(cycle, winner_tag, kept, flush)``
and ``done()``.

``pn_backend`` builds its list of live branches from the responses and
squashes it from the events it sees, as the specification states. A branch
takes the ``outcome`` of its block when ``outcome_set`` is set (a trace). Else
it is drawn with ``p_taken`` when that is not negative, and else it is d,
flipped with ``p_misp`` percent. A branch resolves ``delay_min`` to
``delay_max`` cycles after its response, out of order, up to two a cycle, and
retires in order up to two a cycle once resolved, holding commit valid through
a low ready. Directed tests use ``force_res``, ``force_sqa_valid``,
``force_flush``, ``force_commit`` and ``stale_tag``. An action whose branch was
squashed meanwhile is dropped and counted. ``hold_commit`` drives a given
commit in every cycle, through a reset too, until it transfers outside reset,
or up to the cycle ``raw_cmt_until`` when that is set. ``hold_events`` drives
given resolutions and a given squash-after in the same way up to a given cycle
(``raw_evt_until``), whatever the live branches are. The back end retires only
the slots that have a live branch.

``pn_apb_driver`` runs its queue of transfers in order and starts the next
setup phase in the cycle after an access phase, so transfers queued together
run back to back (``p_gap`` draws idle cycles between them). With
``p_background_pm`` set it starts, in that many idle cycles per thousand, a
burst of one to four reads of any register or of a bad address, a tenth of
them counter clears instead.

``pn_env`` adds ``no_random_events()``, ``run(n)``, ``run_until_done(limit)``,
``drain()``, ``apb_write``, ``apb_read``, ``apb_burst`` (transfers back to
back), ``reset_pulse`` and the run statistics ``n_cycles``,
``n_offered_not_ready``, ``n_retire_stall``, ``n_answered``, ``n_commits``,
``n_misp_commits`` and ``pn_backend.commit_latency``, which ``clear_stats()``
restarts. ``last`` holds the sample of the cycle that the last step
processed. ``read_all_registers`` reads the eight registers back to back.

Tests
-----

``make test`` runs the tests of ``dv/mk/*.mk``, 80 of them for Pinite-BPU
(the others are listed in the verification notes of Pinite-ITP and
Pinite-MDP). Two of the 80 are known failing, as the README lists, and do not
fail the step. A test passes when
its command exits 0 and its log holds a line starting ``TEST PASSED:``, within
a wall-clock limit (``TEST_TIMEOUT``, 600 s, unless the test sets its own).

The top-level tests are registered in ``dv/mk/tb.mk``. The tests
``random_mix``, ``random_recovery``, ``ring_full_redirect``, ``uq_full`` and
``dual_misp`` and ``reset_held_commit`` also run as ``*_small`` at H = 3,
LOG2N = 3, RING_W = 3, UQ_W = 2 and LANE_W = 1, where the ring, the update queue and the lanes fill
easily. ``random_mix_lane16`` runs ``random_mix`` with LANE_W = 4, so that a
lane size other than the delivered one stays tested. Each directed test also
requires its cover points, and fails if its case was never reached.

======================  ========================================================  =================================
test                    stimulus                                                  required cover points
======================  ========================================================  =================================
smoke                   short random traffic                                      none
random_mix              20,000 cycles in four phases, each with traffic knobs     none
                        drawn by ``randomize()`` (``pn_traffic_knobs``),
                        background APB reads and counter clears among them
random_recovery         heavy mispredictions, squash-afters, flushes, long        redirect_mispredict,
                        resolve delays, background APB traffic                    redirect_squash_after
random_start            random traffic from a random two-state start              none
slot0_taken             two-slot blocks with random outcomes between blocks of    slot0_taken_slot1_dropped,
                        eight addresses whose slot 0 always falls through or      block_two_answered
                        always jumps, run until both cases are counted
y_zero                  y = 0 after reset, then ENABLE = 0 and back               y_zero_taken, predict_disabled
neg_min                 one branch alternating, THETA at its maximum, so odd      saturate_at_min,
                        banks reach -128 and d = 0 adds its complement +127       neg_of_min_weight
theta_edge              THETA written to \|y\| or \|y\| - 1 of the next correct   train_y_equals_theta,
                        commit, also in the cycle of the commit                   no_train_y_theta_plus_one,
                                                                                  commit_in_theta_write_cycle
saturate                one branch taken, not taken, then mixed, every commit     saturate_at_max,
                        training, weights pushed past both limits                 saturate_at_min, max_weight_added
same_weight             one branch retiring two a cycle with mixed outcomes       same_weight_back_to_back(_opposite),
                                                                                  two_ops_one_weight_one_cycle
dual_misp               two mispredicting resolutions in one cycle, older on      dual_misp_older_port0/1,
                        either port, with the live tags wrapped                   dual_misp_wrapped_port0/1
res_consecutive         a younger misprediction, then an older one next cycle     misp_older_after_younger
res_commit              resolution and commit of the head in one cycle            resolve_commit_same_cycle(_misp)
redirect_flush          misprediction (and squash-after) with a flush             flush_with_redirect, flush_kills_p1
redirect_noreq          redirect with no request, then a zero-slot block          redirect_no_request,
                                                                                  zero_slot_after_redirect_no_request,
                                                                                  sr_checked_after_recovery
ring_full_redirect      ring filled, misprediction at an age of at most RING - 3  redirect_ring_full,
                        (ready high, corrected block accepted), at RING - 3       redirect_ring_full_accepted,
                        exactly, and above it                                     redirect_ring_full_age_limit/over
ring_full_flush         ring full stalling fetch when a flush arrives             flush_ring_full
flush_commit2           flush with two commits, a request next cycle              flush_with_two_commits,
                                                                                  request_after_flush
redirect_train_row      two hot addresses, every commit trains, redirects         redirect_request_training_same_row
squash_after            squash-afters alone, with a misprediction of the same,    squash_after_with_misp_same/
                        of an older and of a younger branch, and of a branch      older/younger,
                        whose misprediction already won                           squash_after_of_redirected_branch
uq_full                 every commit trains, two a cycle, fetch busy, flush       retire_stall, update_queue_full,
                        with the queue full                                       flush_update_queue_full
ctrl_midtraffic         ENABLE toggled and THETA rewritten in traffic             enable_changed, theta_changed,
                                                                                  predict_disabled, commit_disabled,
                                                                                  redirect_disabled
reset_midtraffic        resets in traffic (some with every commit training),      apb_first_cycle_after_reset,
                        after a redirect and in the sweep, and APB accesses       request_first_after_reset,
                        and requests in the first cycles after reset and after    request_first_after_sweep,
                        the sweep                                                 apb_first_cycle_after_sweep
apb_regs                reset values in the sweep, read and write, reserved       apb_bad_write, apb_bad_read,
                        bits, RO writes, PSLVERR, counters against the model,     apb_read_only_write,
                        counter writes in traffic, counter clears and reads       counter_read_quiet,
                        back to back in traffic among background reads            counter_read_event_last_cycle,
                                                                                  counter_read_back_to_back_with_write,
                                                                                  apb_back_to_back,
                                                                                  counter_event_lost_to_write,
                                                                                  status_read_in_sweep
one_block_loop          eight rounds of a one-block loop after other rows were    none (at least 300 updates pushed
                        trained                                                   in each round)
stale_events            resolutions and squash-afters of tags that are not        resolution_not_live,
                        live, also in the sweep on tags that were not live at     squash_after_not_live
                        the reset, which the checker must flag
reset_held_commit       ten one-slot blocks, tag 0 resolved, its commit           commit_ignored_after_sweep,
                        presented as rst_n falls and held through the sweep with  commit_presented_in_sweep,
                        a block in every cycle. It transfers in the first cycle   commit_ignored_no_live_tag
                        after the sweep and must be ignored. Ready must stay
                        high from the next cycle, NCMT and NMISP must read zero,
                        and the same rows are then trained. Later a commit of
                        a tag that is not live
reset_held_commit2      the same with both commit slots held, tag 1               as reset_held_commit,
                        mispredicted, and later a two-slot commit with one live   commit_slot1_ignored
                        tag
status_sweep_end        STATUS read with the access in the last sweep cycle, in   status_read_last_sweep_cycle,
                        the first cycle after it and back to back across it,      status_read_first_after_sweep,
                        then bursts of STATUS reads while every commit trains     status_read_uq_busy,
                                                                                  status_read_uq_changed,
                                                                                  uq_two_freed_one_cycle
sqa_commit              a squash-after and the commit of its branch in one        squash_after_commit_same_cycle,
                        cycle, on slot 0 and on slot 1                            squash_after_commit_slot1
reset_held_events       random traffic, then branches left unresolved. Two        commit_presented_in_sweep,
                        resolutions and a squash-after of live tags and the       commit_ignored_after_sweep
                        commit of the two oldest, resolved in r - 1, are
                        presented as rst_n falls for three cycles and held
                        through the sweep and cycles s and s + 1, with a block
                        in every cycle. They must all be ignored with no
                        protocol error, the first block must be answered with
                        tag 0 in s + 2, NCMT and NMISP must read zero, and
                        random traffic follows
flush_held_commit       every commit trains, and a flush falls in a retire        flush_commit_not_ready (20),
                        stall cycle. The commit presented with ready low is       flush_update_queue_full
                        squashed and must be dropped in the next cycle
model_selftest          hand-worked cases of the model at H = 3                   none (exact values)
======================  ========================================================  =================================

The random tests (``random_mix``, ``random_recovery``, ``random_start``,
``random_mix_small`` and ``random_recovery_small``) run on their own seed and
also on seeds 101, 102 and 103 as ``<test>_s<seed>`` (``dv/mk/seeds.mk``),
which adds 15 runs to ``make test``. ``random_start`` takes its random start
state from the same seed. ``make seeds SEEDS=50`` runs seeds 1 to 50 of each
of them outside CI (``SEED_FIRST`` moves the first) and lists the failing runs.
A seed that fails in CI is listed as ``<test>_s<seed>_KNOWN_FAIL`` until the
fault is fixed. No seed is listed at present.

``make test`` also runs seven trace tests, ``trace_sort``, ``trace_hash``,
``trace_interp``, ``trace_matrix`` and ``trace_lz`` on the first 20,000
branches of each program, ``threshold_1`` and ``throughput`` in full. They are
described in "Workloads and measured targets".

Unit tests
----------

Each unit testbench drives the ports of its unit, checks the outputs against a
model of its own and runs the bound checker of the unit. The testbenches of
``pn_sum``, ``pn_trk``, ``pn_trn`` and ``pn_csr`` also fail when a scenario
they count was never reached.

==========================  ==========================================================================
test                        what it checks
==========================  ==========================================================================
``sum_unit``,               ``pn_sum`` against an integer model of the recurrence, 100,000
``sum_unit_small``          cycles with extreme weights, y steered to zero, kills, restores,
                            flush loads and ENABLE changes, at the delivered and the small size
``trk_unit``,               ``pn_trk`` and ``pn_rcv`` against a queue model of the ring, with
``trk_unit_small``,         random traffic, many events a cycle, a slow back end that fills
``trk_unit_asap7``          the ring, a full ring redirected at its oldest and youngest branch
                            and flushed, a squash-after of a branch whose misprediction won,
                            and a fixed-latency back end at 1.3 branches a cycle that must see
                            no stall. The ``_small`` run is at the size of the proofs, and the
                            ``_asap7`` run uses the register-file macro model under
                            ``PN_ASAP7``.
``trn_unit``,               ``pn_trn`` against its own model with a model of the lanes, in
``trn_unit_small``          phases of random traffic, starved lanes behind a full column,
                            ENABLE clear, THETA changes, full lanes, resets with deferred ops,
                            and drains, at the delivered and the small size
``wgt_unit``,               ``pn_wgt`` against a plain weight array and an update queue model,
``wgt_unit_small``,         with random ops on hot rows, runs of opposite signs, saturation at
``wgt_unit_random_start``,  both ends, every sub-bank pair, a one-block loop holding two
``wgt_unit_lane16``         sub-banks, a reset in traffic and a loop-nest program. The
                            ``_small`` run has two-entry lanes, ``_random_start`` starts from
                            random register contents, and ``_lane16`` has sixteen-entry lanes.
``csr``, ``csr_small``,     ``pn_csr`` against a register model, with reset values, read and
``csr_random_start``        write, read-only registers, errors and counters, at the delivered
                            and the small size and from random register contents
==========================  ==========================================================================

Mutants
-------

``make mutants`` runs the planted faults of ``dv/mutants/mutants.tsv``, each a
one-line change to the RTL with the test that must catch it. ``dv/mutants/run.sh``
copies the project into ``build/mutants/<id>``, applies the change (finding the
line by its text when it has moved), builds it and runs the test. A mutant is
killed when its test fails. Rows leave the table only when their line is gone,
and later draws of ``dv/mutants/draw.py`` only add rows. The target fails
unless every row is killed or proved equivalent, with at most two rows waived.

M16 drops the commit fire from the registered outcome of a T1 commit, which
cannot change the behaviour because the outcome is used only with the valid
bit. Its test is a SymbiYosys proof (``dv/mutants/equiv/m16.sby``) that the
mutated ``pn_trn`` equals the original at H = 3, LOG2N = 3, RING_W = 3 and
UQ_W = 2, run afresh each time.

Gate level
----------

``make pnr`` ends with two top-level tests, ``random_mix`` and
``reset_midtraffic``, on the synthesized netlist of the laid-out configuration
(H = 7), from unknown register and RAM contents. ``dv/gl/tb_gates.f`` builds
the testbench with the protocol checker but without the unit checkers, which
read internal signals. ``dv/gl/shells.py`` wraps the kept modules ``pn_wgt``,
``pn_sum`` and ``pn_trn`` in shells with the parameters that the bound
monitors read. ``dv/gl/pn_bpu_known_chk.sv`` checks that the six control
outputs (both readies, response valid and slot valid, PREADY and PSLVERR) are
known in each cycle after reset. The tools' lines behind these runs are in
``tools/log_excerpts.rst``.

Limits
------

* Commit ready must be high only by the bound described under Commit ready,
  one cycle later than a register could manage, because the specification
  states only when it must be low.
* No simulation reaches a counter wrap at 2^32. The proof on ``pn_csr``
  (Formal) covers it.
* The first cycle of the power-up reset is not checked for zero outputs, nor
  for PREADY low by ``pn_csr_chk``. With a random two-state start the
  synchronized reset can start low and give no falling edge before the first
  clock edge.
* Cover points are counters printed by each test, not covergroups.

Coverage
--------

We measure coverage of ``rtl/*.v`` with Verilator, because the simulator
counts none. ``make coverage`` builds the top-level testbench and the register
unit's testbench (``dv/unit/csr/tb_pn_csr.sv``), each at the default
parameters and at the small size (H = 3, LOG2N = 3, RING_W = 3, UQ_W = 2, and
LANE_W = 1 for the top level), with line, branch, toggle and user coverage. It
runs every top-level test but ``model_selftest`` on a fixed seed (27 runs at
full size, ``random_mix`` on two seeds, and the five ``*_small`` tests) and the
register unit's test three times (full size, full size from a random start,
small size). It merges the results with ``verilator_coverage`` and writes an
annotated copy of the sources to ``build/cov/annotated``. ``dv/cov/report.py``
then prints a table per RTL file, the exclusions with the points each removed,
the cover properties of the checkers and the testbench cover points, and
writes the uncovered points and the list of data nets to
``build/cov/missed.txt``.

The target fails when any unit (RTL file) is below 90% in any of the three
measures, when a measure has no points at all, or when a run fails. It runs
four Verilator builds and 35 runs, ``COV_JOBS`` of them at a time. With
``COV_JOBS=3`` it took 10 minutes of wall-clock time and 21 minutes of
processor time.

Measures
~~~~~~~~

* A line point covers the statements of one block or ``case`` item of an
  ``always`` process or a function. A source line counts as covered when every
  point spanning it was hit. Continuous assignments and instances carry no
  line points, so ``pn_bpu.v`` has none.
* A branch point is one arm of an ``if`` (each ``else if`` included) or of a
  ``?:`` that Verilator instruments. These sit in procedural code too.
* A toggle point is one direction (0 to 1 or 1 to 0) of one bit of a net. It
  reaches every net, including those driven by continuous assignments and the
  wires between the units in ``pn_bpu.v``, so it is the measure of the
  continuous logic. Only control nets count (below).
* A point of a module with many instances (the lanes and the RAMs) counts as
  hit when any instance hit it, and the two sizes are merged the same way.

Control nets
~~~~~~~~~~~~

A control net decides what the logic does. Valids, readies, enables, kills,
hits, selects, one-hot and per-entry masks, tags, pointers, counts, levels and
states are control nets. A data net carries a value that is stored, moved or
added without steering anything, such as addresses and table rows, weights,
sums, history, checkpoints, APB and RAM data, and the event counters. Toggle
coverage counts control nets only.

The report applies this as a rule on net names. A net of three or more bits
is a data net when a word of its own name is one of the words of a ``toggle``
line in ``dv/cov/exclusions.txt``. The words are taken after the scope, the
unit prefix (``pn_sum_`` and the like), the stage suffix (``_p1``, ``_t0``,
``_q``, ``_d``) and trailing digits are dropped, so ``pn_trk_cmt_row_t1`` is a
data net (``row``) and ``pn_sum_live_p1`` is a control net. Nets of one or two
bits are flags and always count. The width is the widest seen in any build.

Toggles are taken on nets of up to 64 bits only (``--coverage-max-width
64``), because Verilator 5.052 miscounts the bits above 31 of a wider net and
reports toggles on a bit that is tied to zero. The nets this leaves out at the
delivered size are the weight rows, SR and R with their candidates and terms,
the checkpoint words, the RAM arrays, and the op entry and op columns of the
training unit. At the small size most of them are narrower and are measured.

Exclusions
~~~~~~~~~~

``dv/cov/exclusions.txt`` holds three kinds of lines, each with its reason,
and the report prints how many points each removed:

* A line range (file, first and last line). These are the ``PN_ASAP7``
  branches of the two RAM wrappers, which simulation never builds, so they
  hold no points.
* A ``toggle`` rule, listing the words that name data nets, one line per kind
  of data.
* A ``const`` line (file, net, bits), naming bits of a control net that the
  design ties to a constant, so that no stimulus can toggle them. These are
  the upper bits of the two allocation and commit counts in ``pn_trk`` (0 to 2
  held at pointer width) and one bit of the slot 1 checkpoint in ``pn_sum``.

Holes in control nets are closed by tests, never by exclusion.

Notes on Verilator
~~~~~~~~~~~~~~~~~~

The testbench builds in Verilator with width warnings only, and these are
waived because they come from integer arithmetic in the classes and checkers.
A control file (``dv/cov/coverage.vlt``) takes the points off the testbench,
its interfaces and the checkers, so that every toggle point lies on a design
net. Verilator draws other random numbers than the simulator, so a seed gives
another run there. Note that Verilator stops at the first ``$error``.

The register unit's testbench drives the APB bus at the falling edge and
samples the outputs of the slave through a clocking block, so that it gives the
same result in both simulators. Its model snapshots the counters inside the
step function of the model, because in Verilator 5.052 a plain copy of a class
member, written after the method call that updated it in the same ``always``
block, took the value from before the call.

Results
~~~~~~~

These are the results of ``make coverage`` (``build/cov/report.txt``), as
source lines, branch points and control-net toggle points hit, after the
exclusions:

=====================  ================  ================  =====================
unit                   lines             branches          toggles
=====================  ================  ================  =====================
``rtl/pn_bpu.v``       none              none              1360/1360 (100 %)
``rtl/pn_csr.v``       15/15 (100 %)     20/20 (100 %)     180/180 (100 %)
``rtl/pn_ram_1r1w.v``  1/1 (100 %)       4/4 (100 %)       6/6 (100 %)
``rtl/pn_ram_sp.v``    1/1 (100 %)       4/4 (100 %)       38/38 (100 %)
``rtl/pn_rcv.v``       1/1 (100 %)       8/8 (100 %)       1588/1588 (100 %)
``rtl/pn_req.v``       9/9 (100 %)       12/12 (100 %)     104/104 (100 %)
``rtl/pn_rst_sync.v``  1/1 (100 %)       2/2 (100 %)       10/10 (100 %)
``rtl/pn_sum.v``       22/22 (100 %)     6/6 (100 %)       1108/1108 (100 %)
``rtl/pn_trk.v``       30/30 (100 %)     42/42 (100 %)     1398/1398 (100 %)
``rtl/pn_trn.v``       12/12 (100 %)     42/42 (100 %)     13028/13064 (99.7 %)
``rtl/pn_wgt.v``       4/4 (100 %)       4/4 (100 %)       1262/1262 (100 %)
``rtl/pn_wgt_lane.v``  183/183 (100 %)   68/68 (100 %)     2019/2028 (99.6 %)
total                  279/279 (100 %)   212/212 (100 %)   22101/22146 (99.8 %)
=====================  ================  ================  =====================

The data rules removed 17,328 toggle points on 442 nets, and the constant bits
22 points. All testbench cover points and all cover properties of the
checkers were hit. Each test ends with the eight registers read back to back,
and the random tests and ``apb_regs`` start transfers back to back in traffic,
so ``c_back_to_back`` of ``pn_csr_chk`` is hit in each run. The holes left
are bit 4 of ``pn_trn_pending_q`` (sixteen ops pending in the column of one
lane) in some lanes of ``pn_trn``, and in ``pn_wgt_lane`` bit 4 of the
deferred-op counts (sixteen ops on one waiting weight) and the fall of the top
bit of ``pn_wgt_upper_q``.

Formal
------

``make formal`` runs SymbiYosys on the files ``dv/formal/*/*.sby`` at H = 3,
LOG2N = 3, RING_W = 3 and UQ_W = 2. Each file has a bounded task ``bmc``,
which CI runs (with ``abc bmc3``, or with ``smtbmc`` and Bitwuzla for wgt and
the whole block). The unbounded task ``prove`` (``abc pdr``) runs in CI for
sum, rcv and csr. A small wrapper instantiates the
unit, drives its inputs freely and constrains them only by the rules of the
interface specification. The properties of sum, trk and wgt are also
concurrent assertions in the bound checkers of those units, so the simulator
checks them in the tests at the delivered size.

=======  ==============================================  =====  ==============  ========
proof    property                                        depth  unbounded       bmc time
=======  ==============================================  =====  ==============  ========
trn      update queue bound and credits, op stage order  20     by hand, open   79 s
         and data, every op taken once, queue level
         equal to freeing by take effect and its next
         value one cycle ahead, commit slots fire only
         on a live tag (flags driven from an occupancy
         model)
sum      y, d, both candidates of both slots and the     8      proved (4 s)    4 s
         state after the edge follow the recurrence
         from the base, which is the checkpoint after a
         redirect
trk      the checkpoint read for a redirect winner is    16     by hand, open   32 s
         the word written at allocation (the flipped
         state, or the kept state for a squash-after of
         an entry whose flag is clear), occupancy at
         most RING, head and next tag as specified,
         live flags equal to the occupancy model
wgt      a tracked weight read by a block or written     6      by hand, open   281 s
         back equals its value with every op applied
         as one saturating step in the cycle the take
         and arrival report names, and the wait bits
         name the oldest deferred op
rcv      the oldest mispredicting live resolution or     8      proved (1 s)    1 s
         live squash-after wins, a misprediction beats
         a squash-after of its own branch, a flush
         beats both and clears the redirect, tags that
         are not live are ignored, and room, kill,
         restore and flush load are as specified
csr      every counter read returns the events of the    12     proved (42 s)   20 s
         earlier cycles since the last write, modulo
         2^32, a write winning over an event of its
         cycle, with PSLVERR low, and a STATUS read
         returns the sweep flag and queue level of its
         access cycle
=======  ==============================================  =====  ==============  ========

The times are wall-clock times from one ``make -j3 formal`` run, which took 7
minutes in all, including the whole-block proofs below. The ``prove`` tasks of
trn, trk and wgt are left out of ``make formal``, because they did not close
within 5, 10 and 7 minutes when run by hand.

Depth counts cycles from reset, so a depth of 16 covers reset and 15 cycles of
traffic.

Whole block
~~~~~~~~~~~

The files in ``dv/formal/bpu`` prove the invariants on ``pn_bpu`` itself,
with lanes, tracker, recovery and training together. They share one wrapper,
which drives all ports and reads the block with the invariant checker
``pn_bpu_inv_chk`` bound in, the same checker that runs in the top-level
tests. The checker keeps a shadow of the interface specification, built from
the ports and the listed inter-unit signals alone:

* For each live branch, by tag, the weights it read (``pn_wgt_w_p1``), its row
  hashed from the request address, y and d as the shadow computes them, and
  the direction its surviving path carries (d, flipped once its misprediction
  wins a redirect).
* R, G and path along the commits, advanced with the outcome and the weights
  the branch read.
* The winner of the events of each cycle by the rule of the specification,
  and the live branches that survive it.
* The update queue, with the H + 1 ops that each training commit pushes at the
  end of its T1 cycle, decided from y, d, the outcome, and CTRL and THETA as
  written on APB.
* A weight table, zero after reset, that applies each op as one saturating
  step in the cycle the take-effect report names, oldest update first.

The speculative state is R and G carried through the live branches with the
weights it read and the direction its path keeps, unrolled so that SR[k] is
R[k - m] plus the weights of the m youngest branches (for m live branches).
The checker states its properties as conditions (``ok_*``) and asserts each
with a one-expression concurrent assertion. The wrapper asserts the same
conditions as immediate assertions in the cycle they describe, because Yosys
checks a clocked assertion one cycle late, and removes the checker's own.

============ =============================================== ===== ========
proof        property                                        depth bmc time
============ =============================================== ===== ========
bpu/recovery SR and SG equal the shadow in every cycle that  13    162 s
             does not follow a redirect or flush, so two
             cycles after each recovery, every response
             (valid, slots, taken, y, tag, hist) is
             predicted from that state, at most RING
             branches are live, and ``pn_rcv_redirect``,
             its tag and keep flag match the winner of the
             shadow
bpu/training every op taken is an op of a pushed update      13    65 s
             that was not taken before, with the row and
             sign that the path and G of the commit give,
             every op that takes effect was taken and takes
             effect once, and no update is pushed onto an
             entry with an op still pending
bpu/weights  every weight a prediction reads, in every       15    272 s
             bank and for both slots, equals the shadow
             table, through the clear sweep and the first
             trained reads (see below)
bpu/saturate with the clear sweep cut, one tracked weight    14    405 s
             starts from any value and every read of it
             equals its value with each reported op applied
             as one saturating step (see below)
============ =============================================== ===== ========

They run with ``smtbmc`` and Bitwuzla, because ``abc bmc3``, run by hand, did
not finish 13 cycles of recovery within 15 minutes. No unbounded proof of the
whole block was attempted, because the relation between the shadow and the
ring RAMs is far beyond what ``abc pdr`` finds in minutes.

The bound follows from the first cycles after reset. Reset is in cycle 0, the
synchronizer in cycles 1 and 2, the sweep (N/4 = 2 cycles) in cycles 3 and 4,
and the first accepted block in cycle 5. Blocks of two branches accepted in
cycles 5 to 8 fill the ring (eight live branches) in cycle 10, and a
misprediction or squash-after of a full ring can win in that cycle. SR and SG
are then checked in cycle 12. The first commit can come in cycle 8, every
update entry is pending in cycle 11, and commit ready is low with a commit
waiting in cycle 10. A depth of 13 (cycles 0 to 12) is therefore the least
that reaches a full ring with a recovery and a full queue. The ``cover`` task
of ``bpu/recovery``, run by hand, shows each case reached, at the cycle given:

==============================================  =====
case                                            cycle
==============================================  =====
flush with branches live                        7
redirect by misprediction, by squash-after      8
two training commits in one T1 cycle            9
ring full (eight live branches)                 10
redirect with the ring full                     10
commit waiting on commit ready                  10
four update entries pending (queue full)        11
==============================================  =====

Training reaches the table later than that. A commit in cycle 8 is pushed at
the end of its T1 cycle 9, is in the op stage in cycle 11, and finds an empty
lane, so its first op takes effect when the old value arrives in cycle 12. A
block accepted in cycle 13 is the first to read the changed weight, in cycle
14. With the sweep cut, the tracked weight of bpu/saturate is first stepped in
cycle 11 and first read back in cycle 13. Cover statements added by hand to a
copy of the wrapper reached these cases at those cycles and no earlier. We
therefore run bpu/weights to a depth of 15 (cycles 0 to 14) and bpu/saturate
to a depth of 14 (cycles 0 to 13), so that each reaches its first read of a
trained weight. Longer runs of training, and weights pushed to a limit by
many ops, are checked in simulation by ``a_weight_read_0`` and
``a_weight_read_1`` of the invariant checker and by the weight-value checker
of ``pn_wgt_chk`` (tests ``saturate`` and ``neg_min`` push weights past both
limits). The bmc times above were taken with other jobs running on the
machine.

Notes on the environments:

* bpu keeps the port rules with the live branches of the checker. A
  resolution or squash-after names a live branch whose response went out in an
  earlier cycle, a branch resolves once and no two resolutions of a cycle
  share a tag. Commits carry the oldest live branches with the outcome of
  their resolution, requests keep the slot rules, and APB follows the APB3
  handshake. A branch younger than a mispredicting resolution or a
  squash-after of the same cycle is on the wrong path and does not commit in
  that cycle. Reset is held in cycle 0 only, and resets in traffic are left to
  simulation.
* In simulation the checker also requires every pushed op to take effect
  within 96 cycles without an accepted block (``a_effect_bound``), which the
  bound of the proof cannot reach, so ``pn_bpu_formal`` leaves it out.
* The whole-block proofs take the small lane, LANE_W = 1 (two entries).
* csr cannot preload a counter, because any write clears it. Its bounded task
  therefore starts from a free state. The unit never sees reset, so every
  register, the four counters included, holds any value at the start, and the
  harness takes each counter from its first read or write. Every later read
  must return that value plus the events since, modulo 2^32, so the wrap is
  checked from every starting value within the depth. Its cover task, run by
  hand, gives a trace in which a read after the wrap returns the wrapped
  value. The unbounded task starts from reset with the counters at zero and
  covers every reachable state, the wrap after 2^32 events included. An event
  input counts in its own cycle (``pn_trn_ev_misp`` is already one cycle after
  the commit), and the commit and mispredict counts are at most two.
* trk models the P1 register and the kill of the request pipeline, accepts a
  block only while ready would be high, and issues a redirect only for a live
  branch whose response has gone out, so no checkpoint is read in the cycle it
  is written.
* wgt checks one lane with LANE_W = 1 and its four sub-banks modelled in
  the wrapper. The row is symbolic, and the tracked weight starts from any
  value, so the saturation limits are reached at once. The clear sweep is left
  out, which starts the table from any contents. Read data of a sub-bank is
  free in each cycle that does not follow a read.
* The wgt bound is shallow and covers reset and five cycles of traffic. The
  checker assertions ``a_weight_value_0`` and ``a_weight_value_1``
  (``pn_wgt_value_chk``) compare every prediction read of every bank with a
  full table in simulation, which covers the longer histories.
* rcv leaves ring head, occupancy and directions free (occupancy at most RING)
  and lets resolutions and squash-afters name tags that are not live.
* The wgt harness reads the lane with the Verilog front end of Yosys, and the
  whole-block harness with ``read_slang``.
