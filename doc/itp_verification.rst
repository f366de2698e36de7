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

Not yet run
-----------

The block has no formal proofs, no coverage run and no gate-level run, so no
figure of those is claimed here.
