Design review
=============

The architecture plan was reviewed before any RTL was written, by working
concrete cases through it. The cases covered operations meeting on one state,
full queues, errors and resets in mid-operation, and the budgets recomputed. A
second pass over the plan added rows R12 to R15. Each row below is a case that
failed on the plan as first written, with its fix and the test or run that
covers it. Tests are named as in ``dv/mk/*.mk``, and run by ``make test``
unless the row names ``make targets`` or ``make formal``.

Faults found
------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Commit ready counted only free update-queue entries. With one lane
       starved and every commit training at two a cycle, the queue reached
       16 while two accepted commits were still to be pushed, and two updates
       were dropped after R, G and path had already moved on.
     - serious
     - Ready comes from a credit count, which is the free entries less the
       commits in T0 and T1, and is low below two credits.
     - ``uq_full``, ``uq_full_small``, ``trn_unit`` (starved lane, queue full), the bound assertion that a push never meets a full queue, and the bounded proof of the queue bound and of exactly-once ops (``make formal``)
   * - R2
     - Head and tail were 6-bit indexes. With 64 branches in flight the ring
       read empty, ready rose and the next block overwrote the two oldest live
       entries, and a resolution of the oldest was ignored as not live.
     - serious
     - 7-bit head and tail, liveness by age against the occupancy, rollback
       sets the occupancy to the winner's age plus one.
     - ``ring_full_redirect``, ``ring_full_flush``, ``dual_misp``, ``ring_full_redirect_small``, ``dual_misp_small``, ``trk_unit``, and the bound assertion that occupancy never exceeds 64
   * - R3
     - A redirect in a cycle with no accepted request (ring full or front end
       idle) left the checkpoint unused, so the next block was predicted from
       the wrong-path SR. A corrected block with no valid slot did the same.
     - serious
     - At the end of the cycle after the redirect, SR and SG load the
       checkpoint, or the selected candidate when P1 holds branches, unless a
       newer redirect or a flush arrives.
     - ``redirect_noreq`` (redirect with no request, then a block with no valid slot) and ``ring_full_redirect``, with the scoreboard checking the next y values and SR
   * - R4
     - A flush together with two commits, and a request in the next cycle: SR
       loaded from the R register missed those two commits.
     - minor
     - SR and SG load the next-state values of R and G.
     - ``flush_commit2``
   * - R5
     - Lanes started one op a cycle and needed an idle sub-bank for both the
       read and the write. Right after the clear sweep every branch trains, the
       lanes fell behind, the queue filled, retire stalled and fetch stalled.
       A one-block loop reading sub-bank s every cycle starved a lane whose op
       targets another row of s.
     - serious
     - Lanes became write-back buffers. Held weights take ops of either sign
       at once, same-sign ops on a waiting weight merge, reads and writes ride
       prediction reads of the same row with forwarding, and every idle
       sub-bank can be used.
     - ``one_block_loop`` (under the cycle watchdog), ``uq_full``, ``same_weight``, ``wgt_unit``, and the retire stalls on the program traces (``make targets``)
   * - R6
     - Two commits of a loop queued two +1 ops on one weight while the lanes
       could run up to 16 update-queue entries apart, so one read could return
       v, v+1 or v+2, and each term of y could lag differently. An old-or-new
       rule could not check y exactly.
     - serious
     - Each op is reported as it takes effect (lane, queue entry), the
       specification states which requests see it, and a bound monitor feeds
       the report to the model.
     - ``same_weight``, ``saturate``, ``redirect_train_row``, and every test, which checks each y against the take-effect report
   * - R7
     - The plan said lanes never stall requests, but its own deadlock escape
       (full queue, then full ring) stalls fetch.
     - minor
     - The wording was fixed to state that chain as the only way lane
       back-pressure reaches fetch.
     - ``one_block_loop``
   * - R8
     - Registered ready with the ring nearly full: a redirect frees entries but
       the corrected block offered in the redirect cycle was refused.
     - minor
     - Superseded by R14.
     - ``ring_full_redirect`` (see R14)
   * - R9
     - A predictions counter was required but only committed branches were
       counted.
     - minor
     - NPRED counter of answered slots added.
     - ``apb_regs``, ``csr``
   * - R10
     - The update entry was sized 10 + 31 x 11 bits, leaving the bias op
       without a sign bit.
     - minor
     - 32 x 11 = 352 bits.
     - every top-level test (exactly-once accounting of each op), ``trn_unit``
   * - R11
     - The throughput test's back-end latency was unstated. At a 50-cycle mean
       the usable ring caps fetch at about 0.91 blocks a cycle.
     - minor
     - The throughput test commits within a mean of 45 cycles and never stalls
       commit.
     - ``throughput`` and ``throughput_disabled`` (``make targets``)
   * - R12
     - An unshared op costs two accesses and a lane used at most two idle
       sub-banks a cycle, so a lane completed 1.0 op a cycle, below the
       budgeted 1.35. Training branches whose rows are not read again fill the
       queue in about 53 cycles at 1.3 commits a cycle.
     - serious
     - The write-back buffer of R5 applies ops of either sign to held weights
       without an access, takes two ops a cycle, and uses every idle
       sub-bank.
     - ``one_block_loop``, ``uq_full``, ``wgt_unit``, and retire stalls under 1% on every program trace (``make targets``)
   * - R13
     - A redirect that is not a conditional-branch misprediction (an indirect
       target miss or a BTB miss between branches t and t+1) had no recovery.
       A resolution restores only the opposite direction, and a flush also
       squashes the older live branches, so fetch could hang with the head
       stuck.
     - serious
     - A squash-after port was added. The ring keeps a second checkpoint with
       the predicted direction, and a squash-after of t restores it in one
       cycle like a misprediction. With no older live branch the core uses
       flush.
     - ``squash_after``, ``random_recovery``, ``random_recovery_small``, ``trk_unit`` (squash-after of a branch whose misprediction won)
   * - R14
     - With 63 live branches and registered ready low, a misprediction at age
       5 frees the ring, but the corrected block offered in the redirect cycle
       was accepted one cycle late.
     - serious
     - In a redirect cycle ready is also high when the winner's age is at most
       RING - 3. This adds one input-to-output path, which the SDC budgets.
     - ``ring_full_redirect``, ``ring_full_redirect_small``, and the zero-bubble figure printed by every test
   * - R15
     - The asynchronous reset was released unsynchronized. Released near a
       clock edge, units could leave reset one cycle apart and the clear sweep
       start could be missed.
     - serious
     - A two-flop reset synchronizer with asynchronous assertion drives every
       unit. Recovery and removal are timed from its output.
     - ``reset_midtraffic`` (reset released mid-cycle, outputs checked in both synchronizer cycles), ``random_start``, and the layout of ``make pnr``, which times recovery and removal from the synchronizer output once its tree is built

Cases that held
---------------

These were worked through on the plan and needed no change:

* the SR recurrence and candidate indexing against the paper, and y of slot 1
* checkpoints for slot 0 and slot 1, and training indexes for one and two
  commits in a cycle
* R advanced from prediction-time weights
* ring RAM write-before-read spacing, and the read ports of the parity banks
* the SUM_W range (32 weights of at most 128 fit in 14 bits)
* two mispredictions in one cycle in either age order with the head wrapped
* resolution and commit of one branch in one cycle, and redirect plus flush
* enable and THETA changed in mid-traffic
* the P0, P1, recovery and commit timing budgets

Training lane redesign
----------------------

The lane design of "Pinite-BPU microarchitecture" (shared step and settle
units, one first-op index per waiting entry, the take and arrival report, and
the registered op stage) was reviewed the same way, from the documents alone,
before its RTL was merged. Rows L1 to L6 are the faults found, each shown with
a failing case on the design as first written.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - A waiting entry rides a prediction read of its row in cycle c, and the
       loop reads the row again in c+1. The entry, still waiting, rides again,
       and the second value arrives in c+2 with count 0, undoing the settled
       +1. If the entry had become clean, a new row allocated in it would take
       the old row's data.
     - serious
     - Only a waiting entry whose read is not in flight rides a read or is
       named by a want, and only a waiting entry settles and reports arrival.
     - ``one_block_loop``, ``wgt_unit``, and the checker assertions of one
       arrival per waiting entry and per sub-bank
   * - L2
     - Every entry but one dirty, and that entry clean at +20. Op 0 steps it
       at once while op 1 misses and replaces it, so the step is lost (and the
       mirror case with op 0 replacing the entry of op 1). Two misses in one
       cycle could pick one victim.
     - serious
     - The victim of op 1 excludes the entries op 0 matches or allocates, op 1
       is not taken when op 0 can only replace the entry of op 1, and a cover
       fill allocates only in a cycle with no op allocation.
     - ``wgt_unit_small`` (two entries), ``uq_full_small``, ``same_weight``,
       and the weight-value checker on every prediction read
   * - L3
     - A cover fill of a row that a waiting entry already holds, or that an op
       allocates in the same cycle, puts one row in two entries, so two values
       arrive on one sub-bank and the forwarding select is no longer one-hot.
     - serious
     - Cover fill only for a row with no valid entry, in a cycle with no op
       allocation.
     - ``one_block_loop``, ``redirect_train_row``, and the checker assertion
       of distinct rows in a lane
   * - L4
     - A write-back of entry 3 (+6) in the cycle an op steps it to +7 left the
       entry clean at +7 with +6 in the sub-bank. Once replaced, a read
       returned +6.
     - serious
     - Dirty stays set when an op changes the value in the write-back cycle.
     - ``same_weight``, ``saturate``, and the weight-value checker on every
       prediction read
   * - L5
     - A cover entry (count 0) with op 0 (+1) and op 1 (-1) on its row in one
       cycle: the sign rule did not say which sign op 1 is compared with.
     - minor
     - Op 1 compares with op 0's sign and waits when they differ.
     - ``same_weight``, ``wgt_unit``
   * - L6
     - A per-sub-bank cover register that outlives its entry would hand the
       sub-bank to the lane while the read has no lane value.
     - minor
     - The cover is dropped in the cycle its entry is claimed for another row,
       and is set only on an entry that holds its value and is not claimed in
       that cycle.
     - ``one_block_loop``, ``wgt_unit``

These cases held:

* saturation of held and waiting weights of both signs
* the visibility of an arrival and of an op taken at once
* the freeing rule (first index at least the oldest entry in use, two freeings
  in one cycle, no early free, progress with a full lane)
* the op stage order and the earliest take
* the clear sweep and reset in mid-traffic
* the rebuilding of the take-effect cycle of each op from the report,
  including an op deferred in the arrival cycle of its entry

Commits without a live tag and register reads
---------------------------------------------

Two faults were found at the ports of the released design (rows C1 and C2).
The specification change that repairs them covers commits without a live tag,
traffic held across a reset, the read cycle of the registers, the timing of
UQ_LEVEL, the allocation cycle, the visibility bound and the ring-room rule.
It was reviewed the same way, from the requirements and the specification
alone, and rows C3 to C8 are the faults found in it as first written.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Tags 0 to 9 live, and a commit of tag 0 presented as ``rst_n`` falls
       and held through the reset and the 256-cycle sweep. It transferred in
       the first cycle after the sweep, moved the head and took the
       occupancy from 0 to 127, so ``pn_req_ready_p0`` stayed low until a
       flush, and it pushed an update built from the stale ring entry 0.
     - serious
     - A commit slot takes effect only when a tag is live for it (slot 0 with
       one live, slot 1 with two), from two flags registered from the next
       occupancy. An ignored slot moves no pointer, pushes nothing and is not
       counted. The protocol and invariant checkers count only such slots.
     - ``reset_held_commit``, ``reset_held_commit2``,
       ``reset_held_commit_small``, ``trn_unit``, ``trk_unit``, and the
       checker assertions that a commit fires only on a live tag
   * - C2
     - A read of STATUS with its setup phase in the last sweep cycle returned
       SWEEP_BUSY = 1 in the first cycle in which both readies are high,
       because read data was loaded from the registered sweep flag.
     - minor
     - Read data is the value that a register holds in the access cycle.
       STATUS is formed from the next sweep flag and the next queue level.
     - ``status_sweep_end``, ``apb_regs``, ``csr``, and the checker assertion
       on every STATUS read
   * - C3
     - A resolution of a tag from before a reset, presented in a sweep cycle,
       was ignored by the reset rules and still listed as a protocol error,
       so a reset test with events in flight had to fail or break the
       specification.
     - serious
     - Events of branches live at a reset are an error only once the first
       branch after the reset is allocated.
     - ``reset_held_events`` and the protocol checker
   * - C4
     - Tags 3, 4 and 5 live, and a squash-after of 3 with commits of 3 and 4
       in one cycle. Slot 1 took effect and trained although 4 was squashed,
       and no rule flagged it. A commit held through a flush could later
       train a new branch on the reused tag.
     - minor
     - A commit of a branch younger than the winner of its cycle, or of a
       branch squashed in an earlier cycle, is a protocol error.
     - the protocol checker, ``flush_held_commit``
   * - C5
     - A commit held through the sweep: the retire-stall rule counted 256
       stall cycles while the reset rules called the commit not counted, and
       the register tables counted commits accepted, which includes ignored
       ones.
     - minor
     - An ignored commit is not counted in NCMT or NMISP, and its sweep
       cycles are retire stall cycles. The tables count commits that take
       effect.
     - ``reset_held_commit``, which reads NCMT, NMISP and NSTALL
   * - C6
     - 61 branches live in cycle x - 1, an acceptance and two commits there:
       the ring-room sentence said ready falls in cycle x, while the rule
       gives 59 + 2 <= 62 and ready high.
     - minor
     - The live branches are counted at the start of the cycle after the
       acceptance.
     - ``ring_room_31``, ``ring_room_32``, and the ring-room check in every
       cycle of the loop-walk runs
   * - C7
     - A commit accepted in cycle 10 has its op reported no earlier than 12,
       so blocks accepted in 11 and 12 must read the old weight, but the
       visibility window allowed either value from cycle 11.
     - minor
     - Either value is allowed from two cycles after the T1 cycle.
     - the exact y check of every test, which applies each op in its report
       cycle
   * - C8
     - The free rule waited for "its older entry". The first update after
       reset has none, and with UQ = 4 the entry before update 1 can already
       hold update 4, so the rule never frees update 1.
     - minor
     - An entry waits for the update pushed just before it, if any.
     - ``status_sweep_end`` and every STATUS read, which compare UQ_LEVEL
       exactly

These cases held:

* commits held on one and on both slots through a reset and the sweep, and a
  slot 1 commit with one live tag
* a commit in the cycle of a flush, and of a redirect or squash-after of its
  own branch
* STATUS reads across the sweep end, and a setup phase in reset with the wait
  state after it
* UQ_LEVEL around a push and a free, two frees in a cycle, and a younger
  entry that completes before an older one
* the ring-room bound at latencies 31 and 32, also at RING = 8
* the upper visibility bound, because an op is reported before its entry is
  freed, and the entry is freed before the update UQ places later is pushed

Pinite-ITP
----------

The plan of Pinite-ITP was reviewed before its specification was written, and
the specification ("Interface specification", chapter Pinite-ITP) was reviewed
again before its RTL, by working cases through it cycle by cycle and by
running the lookup and training rules in a small software model. Rows I1 to I7
come from the plan, rows I8 to I11 from the specification. Tests are named as
in ``dv/mk/itp_*.mk``, and run by ``make test`` unless the row names
``make targets`` or ``make synth_itp``.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - I1
     - A chunk that entered SPH only at the end of P1 was missing from the
       lookup of the block accepted right after an indirect block, while the
       checkpoint written at allocation already held it. Training recomputed
       indices from the checkpoint and wrote entries the lookup had never
       read, so a threaded interpreter trained almost nothing.
     - serious
     - No lag. The chunk of the block in P1 is XORed into the P0 addresses,
       so the lookup history of every branch is its checkpoint, and the ring
       keeps the lookup folds, so training writes the entries that were read.
     - ``itp_back_to_back`` (scoreboard exact on every entry written), and the
       accuracy target on threaded traces (``make targets``)
   * - I2
     - With a lag counted in cycles, a corrected block after a redirect, or
       any block after a front-end gap, looked up with a history alignment
       that normal flow never produced, and started a chain of untrained
       lookups.
     - serious
     - The lookup history is defined by block order on the path, not by
       cycles (section History by cycle).
     - ``itp_gaps_redirects``, ``itp_random_recovery``, and the accuracy target
       with gaps and redirects (``make targets``)
   * - I3
     - Selecting a raw checkpoint after the winner is known and folding it
       needs about 2.5 ns after inputs that arrive at 0.75 ns.
     - serious
     - Entries keep their checkpoint folds. Each resolution port reads its
       own entry by its own tag in parallel with the winner select, the chunk
       of the target is XORed in last, and the winner picks among ready
       candidates.
     - ``make synth_itp``, with the worst paths listed in "Pinite-ITP
       microarchitecture", section Timing
   * - I4
     - The redirect term of request ready copied from Pinite-BPU (winner age
       at most RING - 3) assumed two-branch blocks. With 31 live, a block in
       P1 and the youngest redirecting, the corrected block fits but was
       refused.
     - minor
     - The term allows a winner age of at most RING - 2, since a block holds
       one branch (refined by I10).
     - ``itp_ring_full_redirect``, ``itp_ring_full_redirect_small``
   * - I5
     - A winning redirect and the commit of the same branch in one cycle
       shifted the answered chunk into CPH, so a later flush loaded a history
       that differed from the surviving path.
     - minor
     - The corrected chunk is bypassed into CPH.
     - ``itp_redirect_commit_flush``, ``itp_random_recovery``
   * - I6
     - Several in-flight instances of one context each train from their own
       prediction-time copy, so later writes undo earlier ones.
     - minor
     - Kept as the specified rule, which the model follows exactly. Avoiding
       it needs a second read port on every table.
     - ``itp_inflight_same``, and the accuracy target (``make targets``)
   * - I7
     - After a reset in mid-traffic, a commit that the core held across the
       reset reached an empty ring, and a counter-based ring underflowed to
       full, so request ready stayed low.
     - minor
     - Resolutions, squash-afters and commits whose tag is not live are
       ignored, commits included.
     - ``itp_reset_midtraffic``, ``itp_first_cycle``
   * - I8
     - Two contexts of one jump that share a T2 index but not a tag, and miss
       in T1, allocated T2 in turn. Each found u = 0 at the other's new entry
       and overwrote it, so neither reached T3 or T4. The software model of
       the rules reached 56 to 80% on loops of 128 and 256 opcodes.
     - serious
     - A miss allocates in the two shortest longer tables with u = 0, still
       one write a table. The same model then reached 98 to 100%.
     - ``itp_alloc_u_full``, ``iupd_unit``, and the accuracy target on the
       interpreter traces (``make targets``)
   * - I9
     - A late redirect of a squashed branch arrived after its tag had been
       allocated again, so it rolled back the new branch and loaded a history
       the front end never followed. A resolution held across a reset did the
       same after the first allocation.
     - serious
     - Events of a squashed or pre-reset branch are protocol errors, which the
       back end must drop. The block still ignores events on tags that are
       not live.
     - the protocol checker in every top-level test, and
       ``itp_reset_midtraffic``
   * - I10
     - With the ring full, a redirect of the youngest branch in a cycle with a
       commit left room for the corrected block, but the redirect term was
       low, so the block waited a cycle.
     - minor
     - The term is high when S - K <= RING - 1, with K the commits of the
       cycle, which also covers every squash-all.
     - ``ircv_unit``, ``itp_ring_full_redirect``
   * - I11
     - The throughput target named only a mean latency. A rare long-held
       branch with short ones around it keeps the mean at 45 cycles and still
       fills the ring.
     - minor
     - The target places indirect blocks independently and draws the cycle
       from which each branch may commit uniformly from 24 to 54 cycles after
       acceptance, which in order gives the mean of 45.
     - ``itp_throughput`` (``make targets``), ``itp_work_throughput_cut``

Pinite-MDP
----------

The plan of Pinite-MDP was reviewed before its specification was written, and
the specification ("Interface specification", chapter Pinite-MDP) was reviewed
again before its RTL, by working cases through it cycle by cycle against a
1R1W memory that returns unknown data for a word written in the cycle of its
read. Rows M1 to M5 come from the plan, rows M6 to M9 from the specification.
Tests are named as in ``dv/mk/mdp_*.mk`` and run by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - Store 9 tracked, tail 10, and a group {load of set X, store 10, store
       11} in D1 when a squash with F = 11 arrives. Killing the whole D1
       group lost a surviving load and store, and "drop F to the tail" with
       F one past the tail wrapped to every tag, so store 9 was dropped and a
       later load of set X did not wait.
     - serious
     - A squash in cycle t is older than every operation accepted in t - 1,
       which holds because a squash comes from an executed operation, and the
       protocol checker asserts it. The squashed count is (tail + 1 - F) mod
       2^STAG_W, so F = tail + 1 drops nothing.
     - ``mdp_squash`` and ``mdp_squash_small`` (F = tail + 1, F = tail and
       F = oldest tracked, each with a group in D1 and in D0, and tag wrap),
       the protocol checker in every test, and the message model of
       ``make model``
   * - M2
     - A reset of the block alone in mid-traffic lost the groups accepted in
       the two cycles before it, the core waited for answers that never came,
       and the data invariant failed on stores dispatched before the reset.
     - serious
     - The specification states that a reset loses every unanswered group and
       that the core takes an operation still waiting when ready falls as
       answered with no wait. Issues of stores from before the reset are
       ignored, and the invariant counts stores since the last reset or flush.
     - ``mdp_reset_traffic`` and ``mdp_reset_traffic_small`` (issues and
       squashes of stores held across the reset, and every port used in the
       first cycle after reset), and the message model
   * - M3
     - CLEAR_LOG2 = 5 asked for a sweep every 32 cycles, longer than a sweep,
       so sweeps ran back to back. Lowering the value below the running count
       could delay the next sweep until the timer wrapped.
     - minor
     - CLEAR_LOG2 is 0 or 10 to 30, a smaller non-zero write is taken as 10,
       the interval runs from the last write of the last sweep, and a write
       restarts it.
     - ``mcsr_unit`` (every value and both restarts), ``mdp_clear_log2`` and
       ``mdp_log2_traffic`` (CLEAR_LOG2 = 10 with violations queued across
       sweeps)
   * - M4
     - A CTRL.CLEAR write started a sweep between the reads and the writes of
       a violation, whose writes then landed after the sweep and left a table
       that neither order gives.
     - minor
     - A sweep starts only when no violation occupies the training pipeline,
       and queued violations wait until it ends.
     - ``mdp_clear_in_training`` (CTRL.CLEAR in each cycle of a violation's
       training, with every table write checked)
   * - M5
     - With ENABLE at 0, a store of set X was tracked in set X behind a
       pending store of X that it never waited for, so a load of X waited only
       for the younger store once ENABLE returned.
     - minor
     - While ENABLE is 0, every operation is looked up with no set, so stores
       are tracked with no set.
     - ``mdp_enable_pending``
   * - M6
     - A reset section that said squashes of stores from before the reset are
       ignored, against a squash section that removes every tracked store
       from F to the tail. With stores 32 and 33 dispatched after the reset
       and a squash from F = 30, the first reading kept two squashed stores
       tracked, and a later load named a store that never issues.
     - serious
     - A squash after a reset removes every tracked store from F to the tail,
       whether or not F names a tracked store. Only issues of stores from
       before the reset are ignored.
     - ``mdp_reset_traffic`` and the random mixes with resets, whose back-end
       model squashes from operations dispatched before the reset
   * - M7
     - A violation accepted in cycle 99 and a sweep requested in cycle 100.
       The schedule let the violation start in 100 and finish first, while
       the meeting-points table held every queued violation for the sweep.
       The two readings left different tables from cycle 618.
     - minor
     - Violations that have not started by the request cycle wait for the
       sweep, and one that starts in the request cycle finishes first.
     - ``mdp_clear_in_training``, ``mtab_unit``
   * - M8
     - An APB transfer whose access phase fell in the first cycle after reset
       completed in cycle 0. The read value of NVSTALL and the cycle in which
       an ENABLE write took effect depended on which of the two cycles was
       the access cycle.
     - minor
     - The access cycle is the cycle in which a transfer completes, and no
       counter counts before cycle 0.
     - ``mdp_reset_traffic`` (a register read offered in the first cycle after
       reset), ``mcsr_unit``
   * - M9
     - ``pn_mapb_prdata`` and ``pn_mapb_pslverr`` were specified only in
       the cycle of a completing transfer, so an exact scoreboard could not
       judge them in idle cycles.
     - minor
     - Both are zero except in the access cycle of a read or of a failing
       transfer.
     - the scoreboard of every top-level test, which checks both in every
       cycle
