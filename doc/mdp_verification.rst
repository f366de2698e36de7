Pinite-MDP verification
=======================

Protocol models
---------------

Two Murphi models check the rules of the Pinite-MDP chapter of "Interface
specification" and the pipeline of "Pinite-MDP microarchitecture". They were
written from those documents before the store tracker RTL. ``make model``
checks both with Rumur, outside CI, and fails when Rumur is missing or a
verifier reports an error.

Both models use the smallest size at which requests collide: dispatch groups
of two slots, two load PCs, two store PCs, two store sets, two issue ports and
a store queue of three. A store tag is {wrap, index} counted modulo 6, with
the index equal to the tag modulo 3, so tags wrap and every tracker entry is
reused. Idle fields are undefined, and tags are rotated after each cycle,
because tag order only depends on differences.

Message model
~~~~~~~~~~~~~

``dv/model/mdp_msg.m`` holds the core and the block, one step a clock cycle
of the ports. The core keeps up to four operations in program order with
their store tags. In each cycle it takes the answer, issues up to two
operations whose waits are met, squashes or flushes, and dispatches a group
of one or two operations with consecutive tags. Loads may issue as soon as
they are told not to wait. Addresses are abstract: load PC 0 overlaps store PC 0,
and load PC 1 overlaps both store PCs. A store that issues after an
overlapping younger load has issued is a violation. The core then reports the
pair and squashes from the load, with F the first store younger than it.
Branch squashes may fall at any point older than the group in D1. A reset of
the block alone can come at the start of any cycle out of reset. The core then takes every
operation still waiting for its answer as answered with no wait, and it goes
on issuing and squashing the stores dispatched before the reset.

The block follows the chapter at the transaction level: the table of four
entries, the D1 and D2 registers, kills, the tracker by store-queue index with
its tail, the search that leaves out the issues of its cycle, the in-group
chain, and the merge rule, applied when a violation is accepted. A reset
clears the table and keeps the ports low for two cycles.

We check:

* Ownership. Every answer names a tracked store of the operation's set that
  is older than the operation;
* Order. Every answer equals the youngest older store of the set that the
  core has not issued and that entered the tracker since the last reset or
  flush;
* Data. Between cycles the tracker holds exactly those stores of the core,
  with the sets they were looked up with, all within SQ below the tail;
* Deadlock. Every wait names an older store that the core has not issued, so
  the oldest unissued operation is never blocked;
* Messages. An answer in a cycle without an expected group, a missing answer
  or answer slot, a squash of more than SQ stores, a tag that does not follow
  the tail and a store on a tracker entry still in use are errors.

Pipeline model
~~~~~~~~~~~~~~

``dv/model/mdp_pipe.m`` has one rule a clock cycle and holds every register
of D0, D1, training and the sweep. The table has two words of two lanes.
Load PC 0 and store PC 0 share word 0, and load PC 1 and store PC 1 share one
entry of word 1, so a violation can change one entry, two entries of one
word, or two words. A D0 read of a word written in the same cycle returns
the old word. D1 applies the write bypass, the lane select, the ENABLE and
sweep gating, the tracker search that leaves out the issues of its cycle with
the select of the microarchitecture (the nearest candidate at or below the
tail index, else the highest index above), the in-group chain and the kill.
Training has a queue of two with the registered ready, the start rule, the
reads in s and s + 1 with forwarding of every newer write, the merge in
s + 2 and the writes in s + 3 and s + 4. A sweep request is taken in its
request cycle, the sweep waits while a violation is in the training pipeline
and writes the two words in the next two cycles. The table holds stale
entries until the sweep after reset.

Two start states are explored in one run:

* Tracking. The table holds PC 0 in set 0 and PC 1 in set 1, and ENABLE
  toggles give stores with no set. Every pattern of group slots is
  dispatched, with zero, one or two issues (one tag on both ports included),
  a squash with F from the next tag down to three below it (F = tail + 1,
  F = tail and F = the oldest store among them, with groups in D0 and D1)
  and flushes, an issue and a squash in one cycle included.
* Training. Violations of three PC pairs, clear requests, ENABLE toggles and
  lookups by a load of either PC, a store of PC 0 or both, with one store in
  flight at most.

We check:

* every lookup against the table that the group sees, that is, every write
  made in its D0 cycle or earlier, gated by ENABLE and the sweep;
* every answer against the rule of the chapter for the group's sets and the
  stores the core has answered and not issued, and that the named store is
  still tracked in the answer cycle, belongs to the set and is older;
* the tracker against the core's stores, as in the message model;
* every training write, in its cycle, word, data and mask, against the merge
  rule applied at the violation's start to the table left by the earlier
  violations and sweeps, at most one write a cycle, and the table against
  that reference whenever training and sweeps are idle.

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

* In the pipeline model, stores are tracked only while the table is still,
  and training runs with one store in flight. The two meet only in the set
  that a lookup returns, which both runs check.
* The register slave, the clear interval and CLEAR_LOG2 are not modelled. A
  clear request stands for ``pn_mcsr_clear_req``.
* The violation queue has two entries, not four. The message model has no
  ENABLE, no sweep other than the clear at reset, and no empty groups.
* A squash and a flush in one cycle, and a reset during the first cycle after
  reset, are not generated.
* A memory that returns the new word for a read in the cycle of a write is
  not modelled. The bypass replaces the whole word, so the returned value
  cannot matter.

Results
~~~~~~~

Measured by ``make model`` with two verifier threads:

=============  ==============  ========
model          states          run time
=============  ==============  ========
mdp_msg        5,476,073       150 s
mdp_pipe       189,632         97 s
=============  ==============  ========

No counterexample to the chapter was found. Test mutations of the models
were caught: a search that does not leave out the issues of its cycle, no
kill on a squash, a wrong youngest select, no write bypass, no training
forwarding, starts one cycle apart and a sweep that starts during training.

Decisions
~~~~~~~~~

The chapter left these points open when the models were written. The models
assume them, and the chapter now states them:

* A squash while the tail is unset removes nothing, because the tracker is
  then empty, and sets the tail to F - 1.
* Issues, squashes and flushes are taken in the first cycle after reset,
  although the readies are still low.
* The answer due in the cycle of a squash or flush is given, and the core
  drops the slots that it squashes.
* A store holds its tag from dispatch until the core frees its store-queue
  entry in program order. A store that issues before an older one therefore
  still counts towards the SQ stores in flight.
* A violation can start in the cycle of a sweep request, because the sweep is
  pending only from the next cycle. The sweep then starts after that
  violation's last write.

Testbench
---------

The top-level testbench (``dv/tb_mdp``) is class based and runs in the
simulator with every bound checker on. Its reference model
(``pn_mdp_model.svh``) was written from the Pinite-MDP chapter of "Interface
specification" without reading the RTL. It keeps program order by a sequence
number, the table as a plain array and the training schedule and sweeps by
cycle, and every cycle it checks every output of the block exactly: both
readies, every answer field, the APB outputs and the table write on the table
write interface ("Pinite-MDP microarchitecture", section Table write
interface), word, mask and data.

* The dispatch model offers groups of one to four operations (2.5 on
  average) with gaps, any slot pattern and consecutive store tags, either at
  random over a small set of PCs or from a trace.
* The back-end model of the load-store unit issues operations after random
  address and data delays, honours every wait (store waits too), issues up
  to two stores a cycle, detects memory-order violations from the addresses,
  reports them with the violation port held until accepted, squashes from
  the violating load and refetches, and adds branch squashes, exception
  flushes and resets of the block alone.
* The protocol checker (``dv/sva/pn_mdp_proto_chk.sv``) flags every protocol
  error of the chapter at the ports and checks the output rules. Each unit
  has a bound checker of its own (``dv/sva/pn_m*_chk.sv``).

Tests
-----

The tests run under ``make test`` with fixed seeds.

===========================  =================================================================
test                         what it drives
===========================  =================================================================
mdp_model_selftest           the model alone, against hand-worked cases, and seven wrong
                             outputs that it must flag
mdp_random_mix (4 seeds)     random traffic with issues, squashes, flushes, violations,
                             ENABLE toggles, APB traffic and resets in traffic
mdp_squash                   F = tail + 1, F = tail and F = oldest tracked, each with a group
                             in D1 and in D0, tag wrap under squash, a squash of SQ stores
mdp_reset_traffic            resets in traffic with issues and squashes of stores held across
                             them, and every port used in the first cycle after reset
mdp_clear_log2               the CLEAR_LOG2 clamp and restart, sweeps at CLEAR_LOG2 = 10
mdp_clear_in_training        CTRL.CLEAR written in each cycle of a violation's training
mdp_enable_pending           ENABLE 0 with a pending store of a set, then a store of the set,
                             ENABLE back to 1 and a load of the set
mdp_group_one_set            a group of four operations of one set
mdp_chain                    stores chained in a set across and within groups
mdp_issue_race               a store issuing in the D1 cycle and in the answer cycle of a
                             load of its set
mdp_vio_entries              violations of each merge case, two entries in one word, and L
                             and S at one index
mdp_vio_back_to_back         back-to-back violations on overlapping entries
mdp_sweep_vio                a sweep while violations wait
mdp_log2_traffic             CLEAR_LOG2 written in traffic
mdp_enable_traffic           ENABLE toggled in traffic
mdp_apb_regs                 APB back to back, unmapped and misaligned addresses, writes to
                             read-only registers
mdp_counters                 every counter, with write-clear and an event in the same cycle
mdp_squash_flush             a squash and a flush in one cycle with a group in D1
mdp_issue_squash_race        an issue of a store that the squash of the same cycle covers,
                             and of one that it does not cover
mdp_log2_at_interval         a CLEAR_LOG2 write in the cycle in which the interval ends
mdp_random_small (3 seeds)   random traffic at SLOTS = 2, SSIT_W = 4, SSID_W = 2, SQ_W = 2,
                             also mdp_squash_small and mdp_reset_traffic_small
mdp_random_start (2 seeds)   random traffic from a random state of every register of the block
mdp_work_*_cut               the throughput, intake and accuracy runs of the trace bench,
                             shortened
===========================  =================================================================

The units have testbenches of their own, each against a behavioural model in
the testbench: ``mtrk_unit`` (the store tracker, with runs near capacity),
``mtab_unit`` (with and without the macro models, which return unknown data
for a word read in the cycle it is written), ``mtrn_unit``, ``mcsr_unit`` and
``mreq_unit``, at full and small size and from a random start.

The trace bench (``dv/tb_mdp/work``) runs the traces of "Workloads and
measured targets", section Pinite-MDP workloads, through the dispatch and
back-end models with the scoreboard on every answer, and prints the target
figures. ``make targets`` runs them in full.

Mutants
-------

The mutant table (``dv/mutants/mutants.tsv``) holds 30 Pinite-MDP rows, M71
to M101 without M79, drawn by ``dv/mutants/draw.py`` across the five units in
proportion to their lines, half of each unit's rows on control lines. Each row
runs against the unit test of its unit. M79 left the table because it does not
build. ``make mutants`` gives 29 rows killed and M72 proved equivalent with
SymbiYosys (``dv/mutants/equiv/m72.*``, by k-induction on a miter of both
copies at the delivered size). M72 drops the term that keeps entries at or
below the tail index out of the leaves of the entries above it. Such an entry
is then a leaf of both groups, and the tree, which prefers the group at or
below the tail, picks it from there, so no output changes.

Coverage
--------

``make coverage`` measures Pinite-MDP with Verilator and reports it apart from
the other two blocks (``build/cov/mdp``). It builds the top-level testbench at
the delivered size and at the small size (SLOTS = 2, SSIT_W = 4, SSID_W = 2,
SQ_W = 2, VQ_W = 2), and the unit testbenches of the tracker, the training,
the table and the register unit at the delivered size. It runs 29 top-level
tests with the names and seeds of the simulator runs (``model_selftest`` is
left out because it drives no RTL) and each unit testbench once.

The unit testbenches are built only for checker covers that no legal
top-level stimulus reaches: an issue in the entry cycle of its own store, an
issue and a squash of one store, the training forwards of a violation that
started four cycles earlier, a clear request while a sweep is pending, and an
interval request that a running sweep drops or that a CLEAR_LOG2 write beats.

Results
~~~~~~~

=============  ========  ========  =========
unit           lines     branches  toggles
=============  ========  ========  =========
pn_mreq        3/3       8/8       390/390
pn_mtab        22/22     14/14     932/932
pn_mtrk        32/32     18/18     4510/4510
pn_mtrn        18/18     54/54     2346/2346
pn_mcsr        45/45     24/24     274/274
pn_mdp         none      none      800/800
=============  ========  ========  =========

``pn_mdp`` holds only instances and continuous assignments, so it has no line
or branch points. The RAM wrapper and the reset synchronizer are covered in
full as well. No line or branch is excluded. Toggle coverage leaves out data nets (indices,
the violation queue, memory words, APB data and STATUS, the event counters and
the interval timer) and 16 constant bit ranges, each listed with its reason in
``dv/cov/exclusions.txt``.

Cover points
~~~~~~~~~~~~

For this block the report requires every cover property of the bound checkers
(56) and every cover point that the scoreboard counts (67) to be hit, and it
fails otherwise. One is waived: ``protocol_error`` counts broken port rules,
which stop a top-level run. The directed tests ``mdp_squash_flush``,
``mdp_issue_squash_race`` and ``mdp_log2_at_interval`` reach the squash in a
flush cycle, the issue of a store in the cycle that squashes it and the
CLEAR_LOG2 write in the cycle that the interval ends.

The Pinite-MDP part adds six builds and 33 runs. With the 30 runs it had
before the three directed tests joined, it took 2.3 minutes of wall-clock
time with ``COV_JOBS=3``.

Formal
------

``make formal`` runs the Pinite-MDP proofs on the whole block at SLOTS = 2,
SSIT_W = 4, SSID_W = 2, SQ_W = 2 and VQ_W = 2, with the memories in their
behavioural form. The properties are written once, in the checker
``dv/sva/pn_mdp_inv_chk.sv``. It is bound into ``pn_mdp``, so its concurrent
assertions run in every top-level test at both sizes, and the harness
``dv/formal/mdp_blk/pn_mdp_formal.sv`` asserts the same conditions as
immediate assertions. The checker holds a shadow of the specification with
its own index and new-SSID folds:

* the tracker as one flag a tag, with the set each store was looked up with,
  and the tail;
* the answer rule of "Dispatch and answer", applied to the sets that the
  group's lookup returned;
* the violation queue, its ready, the start rule and the sweep sequencer;
* the merge rule, applied to the table at each start, and the table as the
  schedule writes it in s + 3, s + 4 and the sweep cycles.

The harness assumes only the rules of "Protocol errors": consecutive store
tags from the tail, no store onto an entry still tracked, squashes of at most
SQ stores and never younger than the first store in D1, and issues only from
the answer cycle on and only once. Reset is taken in the first cycle and may
come again at any time. ENABLE and the sweep requests are taken from
``pn_mcsr`` as free inputs, so the register slave and the clear interval are
not part of these proofs.

================  ============================================================
assertion         property
================  ============================================================
``ok_answer``     answer valid, slots, waits and tags equal the rule: the
                  nearest earlier store slot of the set, else the youngest
                  tracked store of the set that does not issue in D1, else
                  none
``ok_tracker``    every tracker entry equals the shadow: tracked, wrap, set
                  and SSID
``ok_window``     every tracked store lies within SQ below the tail
``ok_tail``       the tail equals the shadow's while the tail is set
``ok_ready``      the violation ready equals the queue level rule
``ok_level``      the queue level equals the shadow's, so no violation is
                  lost or taken twice
``ok_start``      starts are made exactly in the cycles of the start rule
``ok_read``       the training copy is read at L's word in s and S's word in
                  s + 1
``ok_write``      every table write, training or sweep, has the cycle, word,
                  whole data and mask of the shadow
``ok_swept``      after the last write of a sweep no entry is valid
``ok_lookup``     every slot's set and SSID equal the table with every write
                  made in its D0 cycle or earlier, gated by ENABLE and the
                  sweep
================  ============================================================

Every ``.sby`` file has the tasks ``bmc`` and ``prove``, and all but
``schedule.sby`` a task ``cover``. CI runs every ``bmc`` task and the
``prove`` tasks of ``answers.sby`` and ``schedule.sby``. A step of the proof is
one clock cycle. Step 0 is in reset, the synchronizer releases in step 3, and
cycle 0 of the specification is step 4.

Except in ``answers.sby``, the read data of every copy is cut and driven by a
memory model in the harness. It returns the word as written, except for a
read of a word written in the same cycle, which returns any value, so no
result depends on what a memory returns for such a read.

* ``answers.sby`` checks ``ok_answer``, ``ok_tracker``, ``ok_window`` and
  ``ok_tail``. The table outputs are cut, so the sets of every slot are free
  in every cycle and the result holds for any table. The task ``prove``
  (abc pdr) proves them unbounded in about 3 seconds. ``bmc`` runs them to
  depth 20 in about 3 seconds. ``cover`` reaches a full tracker squashed
  whole, a full tracker after a tag wrap with an answer, an issue and a squash
  of one store, an answer that leaves out a store issuing in D1, and an
  in-group chain, all by step 8.
* ``schedule.sby`` checks ``ok_ready``, ``ok_level``, ``ok_start``,
  ``ok_read`` and ``ok_swept``. The task ``prove`` (abc pdr) proves them unbounded in about
  35 seconds, and ``bmc`` runs them to depth 20 in about 2 seconds.
* ``training.sby`` checks ``ok_write``. ``bmc``
  runs it to depth 16 (cycle 11) in about 90 seconds. That depth covers the
  reset sweep, three back-to-back violations with all their writes, and a
  full queue held by a sweep request, which ``cover`` reaches by step 10
  together with a start from a full queue, a two-word write and a sweep
  request during training. A sweep that ends with violations queued after a
  trained one is reached in step 14.
* ``lookup.sby`` checks ``ok_lookup``. ``bmc`` runs it to depth 15 (cycle 10) in about 70 seconds, which
  reaches lookups against the reset sweep and the writes of three
  violations. ``cover`` reaches a lookup that meets a training write in its
  D0 cycle, and one in its D1 cycle, by step 10. A separate run to depth 16
  passed in about 4 minutes.

``ok_write`` and ``ok_lookup`` are bounded only. abc pdr on ``training.sby``
had reached frame 9 without a result after 10 minutes, and ``prove`` was not
run on ``lookup.sby``, whose property rests on the same writes. k-induction
would need lemmas on the write plan and the table contents that we have not
written.

Faults planted in copies of the RTL were found: a search that does not leave
out the issues of its cycle (``bmc`` and ``prove`` of ``answers.sby``), no
squash clear (``answers.sby``), no write bypass of the dispatch copies
(``lookup.sby``), no forwarding of the write in flight to the store's word
(``training.sby``), starts one cycle apart (``training.sby`` and
``schedule.sby``) and sweep writes that carry training data (``prove`` of
``schedule.sby``).

The checker passed in the simulator in the full-size tests random_mix,
random_start, reset_traffic, clear_in_training, enable_traffic,
vio_back_to_back, sweep_vio and issue_race and in the small-size tests
random_small, squash_small and reset_traffic_small. Under Verilator it passed
random_mix at both sizes, and squash and reset_traffic at the small size.
