Pinite-ITP verification
=======================

The top-level testbench drives ``pn_itp`` through its ports from class models
of the front end and the back end, and compares every response, both readies
in every cycle, every register read and every table write with a reference
model of the Pinite-ITP chapter of "Interface specification". The model and
the tests were written from that chapter and the documented unit interfaces,
without the RTL bodies. Unit testbenches check each unit against a model of
its own, and bound checkers carry the assertions of every unit and of the
ports into every test.

Structure
---------

The testbench is plain SystemVerilog classes in ``pn_itp_tb_pkg`` with a
virtual interface (``pn_itp_if``) and one clocking block. It also builds in
Verilator 5 with ``--timing``.

============================  ===================================================
file                          contents
============================  ===================================================
``dv/tb_itp/tb_itp_top.sv``   the block, its interface, and a tap of the
                              documented table-write interface
``pn_itp_model.svh``          the algorithm, the cycle rules of the chapter
                              (history by cycle, apply cycles, readies,
                              counters) and the tables
``pn_itp_sb.svh``             scoreboard on responses, readies, registers and
                              table writes
``pn_itp_fe.svh``             front end: blocks with and without an indirect
                              branch, random gaps, corrected blocks offered in
                              the redirect cycle, bubble count
``pn_itp_be.svh``             back end: resolutions out of order after random
                              delays, redirects, squash-afters, squash-alls,
                              flushes, commit stalls, traffic held across reset
``pn_itp_apb.svh``            APB3 driver
``pn_itp_tests.svh``          random and directed tests
``dv/tb_itp/work/``           trace bench on the same package, with the
                              last-target table
============================  ===================================================

The model counts an added bubble whenever a corrected block offered in a
redirect cycle is refused although the ring leaves room for it. Each test
passes only when the scoreboard compared a minimum number of answers with no
mismatch, and each directed test also checks that its scenario was reached.

Checkers
--------

================================  =================================================
checker                           assertions
================================  =================================================
``dv/sva/pn_itp_proto_chk.sv``    port handshakes, no transfer in reset or the
                                  sweep, responses two cycles after acceptance,
                                  both readies against their formulas, APB,
                                  every protocol error, meeting-point covers
``dv/sva/pn_itp_inv_chk.sv``      ring and queue bounds, one push per training
                                  commit and one apply per push, the winner, SPH
                                  and its folds against an independent fold, CPH
                                  with the corrected chunk, the exact table writes
``dv/sva/pn_i*_chk.sv``           one checker per unit on its own signals
================================  =================================================

Tests
-----

``make test`` runs these Pinite-ITP tests, with the seeds in ``dv/mk``:

* unit tests ``itab_unit``, ``itrk_unit``, ``ircv_unit``, ``iupd_unit``,
  ``ireq_unit`` and ``icsr_unit``, each also at the small size, and the
  macro-model builds and random start states where the unit has them;
* random tests ``itp_random_mix`` (three seeds), ``itp_random_recovery`` (two),
  ``itp_random_small`` (two), ``itp_random_recovery_small`` and
  ``itp_random_start`` (two, from random register contents);
* directed tests, one for each case named below;
* short trace runs ``itp_work_throughput_cut``, ``itp_work_accuracy_cut``,
  ``itp_work_events_cut`` and ``itp_work_program_cut``.

======================================  ===================================================
test                                    case
======================================  ===================================================
``itp_back_to_back``                    indirect branches in back-to-back blocks
``itp_ring_full_flush``                 a flush with the ring full
``itp_ring_full_redirect``              ring at RING - 1 and RING with a block in P1,
                                        redirect and squash-after of the youngest, with
                                        and without a commit (also at the small size)
``itp_dual_redirect``                   two redirects in one cycle in both port orders
                                        (also at the small size)
``itp_redirect_commit_flush``           a redirect and the commit of one branch in one
                                        cycle, then a flush and lookups
``itp_squash_all``                      squash-all with nothing live and with commits in
                                        its cycle (also at the small size)
``itp_redirect_p1``                     a redirect while P1 holds an indirect block
``itp_lookup_update``                   a lookup and an update of one entry in one cycle
``itp_alloc_u_full``                    allocation with every longer u bit set (small
                                        size)
``itp_ctr_u_limits``                    ctr and u at both limits
``itp_inflight_same``                   several in-flight instances of one context
``itp_enable_traffic``                  CTRL.ENABLE changed in traffic
``itp_apb_regs``                        registers, back-to-back transfers, errors, WC
``itp_reset_midtraffic``                reset with ten tags live, traffic still presented
                                        after the sweep
``itp_first_cycle``                     an APB access and a request in the first cycle
                                        after reset
``itp_gaps_redirects``                  random front-end gaps with redirects
``itp_uq_full``                         update queue at its credit limit
``itp_commit_order``                    commits out of order and slot 1 without slot 0,
                                        which are ignored
``itp_model_selftest``                  hand-worked hashes, training steps and winner
                                        cases against the model
======================================  ===================================================

``make targets`` runs the full trace runs of the four targets
(``doc/workloads.rst``, section Pinite-ITP workloads).

Mutants
-------

Thirty rows of ``dv/mutants/mutants.tsv`` (M40 to M49 and M51 to M70) are
deliberate test bugs in the six Pinite-ITP units, drawn by
``dv/mutants/draw.py`` with about half on control lines. Each runs against its
unit test. M50 left the table because it does not build. M48 sits in a branch
of ``pn_itab`` that only the small size builds, so it runs against
``itab_unit_small``. M49 is waived (README, Known issues). Every other row is
killed.

Formal
------

``make formal`` runs the Pinite-ITP proofs at T0_W = 3, NT = 2, TAB_W = 3,
RING_W = 2 and UQ_W = 2, on the whole block with free port inputs. The
assumptions state only the protocol of the core: resolutions and commits
after the response of their branch, one resolution a branch, commit targets
equal to redirect targets, no winning event with fewer survivors than the
commits of its cycle, APB3, and resets at any time.

``dv/formal/itp_rcv`` checks recovery through the shadow checker
``dv/sva/pn_itp_rcv_formal_chk.sv``, which also runs in every top-level test.
It rebuilds the path from the ports alone, with its own chunk and fold
functions, and keeps the chunk of every live tag and the committed history.

=====================  ==========================================================
assertion              property
=====================  ==========================================================
``ok_sph_recovery``    after a winning event, and after a flush and its reload
                       cycle, SPH and its folds equal the history along the
                       surviving path
``ok_sph_path``,       the same in every cycle but the one right after a flush
``ok_fold_path``
``ok_rollback``,       rollback, survivors, corrected chunk and the redirect term
``ok_keep``,           are those of the event the specification names as winner
``ok_fix``,
``ok_room``
``ok_ready``           request ready as a whole
``ok_response``        response valid, slot and tag
=====================  ==========================================================

The task ``prove`` closes all of them by k-induction in about 20 seconds, with
the table read data left free, which proves them for any table contents, and
``bmc`` runs them to depth 20. Reset, the synchronizer and the eight-cycle
sweep end at cycle 11, so depth 20 reaches a full ring with each kind of
recovery and the update queue at its highest level, which the task ``cover``
shows on the real tables (by hand, outside CI). Twelve faults planted in
copies of the RTL, among them a missing corrected-chunk bypass into CPH, each
made ``bmc`` fail.

``dv/formal/itp_upd`` checks training against a shadow in its harness: the
ring and the commits that take effect, worked out from the ports, a queue of
the committed branches pushed in their T1 cycle while ENABLE is 1, with the
lookup each one read and its actual target, and the u bits as every earlier
update left them.

==============================================  ===============  =====================
property                                        task             mode
==============================================  ===============  =====================
the commits that take effect are the takes,     ``training``     ``prove``, unbounded
and the queue level equals pushes less          ``prove``        (abc pdr, about 10 s)
applies and never exceeds UQ
one write set a cycle exactly while the queue   ``training``     ``bmc``, depth 13
holds an update, and its indices, tags,         ``bmc``
tables and targets are those of the branch at
the head of the shadow queue, so no update is
lost or duplicated
ctr written as the recorded ctr stepped with    ``saturate``     ``bmc``, depth 12
saturation (0 for a new entry), never 3 to 0    ``bmc``
or 0 to 3, and u bits by the rule or held
==============================================  ===============  =====================

The bounded tasks start the tables from any contents, since they cut the
clear sweep, and reach a full ring with a recovery at cycle 8 and the deepest
queue at cycle 10. Depth 13 checks every cycle through 11, and depth 12
reaches a provider at ctr 3 and at ctr 0 and a blocked allocation at cycles 7
and 8, which the ``cover`` tasks show (by hand, outside CI). The identity and
saturation properties did not close unbounded within five minutes. Every one
of them is also a concurrent assertion of ``pn_itp_inv_chk``, ``pn_iupd_chk``
or ``pn_itab_chk``, which run in every simulation. Twenty-one faults planted
in copies of the RTL were each caught.

Coverage
--------

``make coverage`` builds the Pinite-ITP testbench in Verilator at the full and
the small size, and the table and update unit testbenches, runs the tests that
add coverage, and reports Pinite-ITP apart from Pinite-BPU
(``build/cov/itp``). Every Pinite-ITP unit reaches 100% of the lines,
branches and control-net toggles that Verilator instruments. Data nets and
constant bits are left out by the rules of ``dv/cov/exclusions.txt``, each
with its reason. ``itp_stall_counter_write`` was added to reach a counter
write in a stall cycle.

Gate level
----------

``make pnr`` runs ``random_mix`` (seed 102) on the synthesized netlist of the
whole block, with ``pn_itab`` kept as a module so that its table writes stay
named for the scoreboard, from unknown register and memory contents.
``dv/gl/pn_itp_known_chk.sv`` checks that the six control outputs are known
in every cycle after reset. The unit and invariant checkers read internal
signals and do not run on the netlist.
