# Pinite-BPU, Pinite-ITP and Pinite-MDP

This repository holds three blocks for an eight-wide RV64 core, each with its
own top, ports, registers and tests, and each usable without the others.
Pinite-BPU predicts the direction of conditional branches, and Pinite-ITP, its
first companion, predicts the targets of indirect jumps and calls (section
Pinite-ITP below). Both sit in the front end. Pinite-MDP, the second
companion, predicts memory dependences for the load-store unit (section
Pinite-MDP below).

This is release 1.2, which adds Pinite-MDP to release 1.1 (Pinite-BPU and
Pinite-ITP). In every block each listed feature is built and runs in the
tests, and no known issue corrupts a prediction, a table or a register or
leaves a port hung. The known issues at the end are performance findings and
limits of the proofs, the layout and the gate-level runs.

Pinite-BPU is a conditional-branch direction predictor for the front end of an
eight-wide RV64 core. It implements the fast path-based neural predictor of
"Fast Path-Based Neural Branch Prediction" (D. A. Jimenez, MICRO-36, sections
3.2.2 and 3.2.3) in Verilog-2005, for one 400 MHz clock on ASAP7.

```
   fetch block (P0)                                         response (P2)
        |                                                        ^
        v                                                        |
   +---------+  rows   +------------------------+ weights +----------+
   | pn_req  |-------->| pn_wgt                 |-------->| pn_sum   |
   | hash,   |         | 32 banks x 4 sub-banks |         | SR, SG,  |
   | ready,  |<--------| 32 training lanes      |         | y, d,    |
   | P1, P2  |  tags   +------------------------+         | candid-  |
   +---------+  room        ^ ops      | report           | ates     |
        ^                   |          v                  +----------+
   +---------+  ring data  +------------------------+        ^  ^
   | pn_trk  |------------>| pn_trn                 |--------+  |
   | ring,   |             | commit, R, G, path,    | R, G next |
   | ckpt    |-------------| update queue           |           |
   | RAMs    |  checkpoint +------------------------+           |
   +---------+--------------------------------------------------+
        ^                           ^
   +---------+                      |
   | pn_rcv  | resolutions,         commits
   +---------+ squash-after, flush

   pn_csr: APB3 registers and counters     pn_rst_sync: reset synchronizer
```

## Features

- 32 KiB of 8-bit weights, h = 31, 1,024 rows, in 32 independently addressed
  banks of four single-port sub-banks each.
- One fetch block accepted every cycle while the ring has room, two
  conditional-branch slots a block, answered two cycles later with the
  direction, y and a tag per slot.
- Speculative partial sums SR with candidate adders for both directions, so
  the recurrence closes in one cycle and slot 1 chains on slot 0.
- 64 branches in flight in a ring with one-cycle recovery from a misprediction
  or a non-branch redirect (squash-after), with no added bubble, and exception
  flush from the non-speculative sums R.
- Two in-order commits a cycle. Training updates wait in a 16-entry update
  queue, which holds retire back rather than drop an update.
- A training lane of eight weights in each bank, fed from a registered two-op
  stage. It applies ops to held weights at once, merges ops on weights it
  waits for, shares prediction reads and writes back on idle sub-banks.
- APB3 registers for enable and THETA, status, and counters of predictions,
  commits, mispredictions and retire stall cycles. The C header is
  `include/pinite_bpu_regs.h`.
- A clear sweep of the weight table after reset (256 cycles).

The ports, protocol and registers are specified in `doc/interface.rst`
(chapter Pinite-BPU), the units are described in `doc/microarch.rst`, the tests in
`doc/verification.rst` and the workloads in `doc/workloads.rst`. The review of
the plan is in `doc/design_review.rst`.

## Use

The test command is `make ci`. It runs lint, elab, test, mutants, formal and
coverage one after another, for every block where a step covers them, in about
23 minutes on eight cores. It needs
Verilator, slang, Yosys and SymbiYosys, the simulator and synthesis tool, and
the Debian packages `gcc-riscv64-unknown-elf` and `qemu-user`, which `.ci/run`
installs. The tool flow, with the tool that runs each step and its version, is
described in `tools/README.rst`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full, macro and small builds of every block |
| `make test` | every unit and top-level test of every block, with assertions on |
| `make elab` | whole-design check of every block for latches, loops, undriven and multiply driven nets |
| `make mutants` | the planted-fault table of every block run against its tests |
| `make formal` | SymbiYosys proofs of every block at its small size |
| `make coverage` | line, branch and control-net toggle coverage of every block with Verilator |
| `make targets` | every trace of every block at full length, with the target figures |
| `make synth` | full-size synthesis of Pinite-BPU at 400 MHz against the ASAP7 slow corner |
| `make synth_itp`, `make synth_mdp` | the same for Pinite-ITP and Pinite-MDP |
| `make pnr` | synthesis, layout at both corners, sign-off report, equivalence of the routed netlist and gate-level runs, of Pinite-BPU at H = 7 and of Pinite-ITP and Pinite-MDP whole at full size (`make pnr_itp` and `make pnr_mdp` alone, outside CI) |
| `make model` | the two Murphi protocol models of Pinite-MDP, checked with Rumur from the Debian package `rumur` (outside CI) |
| `make lane_sweep`, `make lane_cells` | retire stalls and weight-store cells at four lane sizes (outside CI) |
| `make traces` | the program, threshold, throughput, loop-walk, indirect-branch and memory traces, into `build/traces` |
| `make seeds` | the random tests on many seeds (outside CI) |
| `make walk_spread` | refused cycles of the random loop walk on four seeds (outside CI) |

The RV64 programs are traced with QEMU user mode (`qemu-riscv64`), because
Spike is not served by the package registries we build from. The programs are
built with `gcc-riscv64-unknown-elf`.

## Measured results

All figures are at the delivered size (h = 31, 1,024 rows, 64-entry ring,
16-entry update queue, eight-entry lanes) unless the row says otherwise. The
trace figures come from the top-level testbench, whose scoreboard checks every
response, on traces that make generates (`doc/workloads.rst`).

| target | requirement | measured | make target |
|---|---|---|---|
| Throughput | one block a cycle, no stall, 200,000 branches, 30% two-branch blocks, no redirects | missed. On a loop walk of 200,000 branches with two-branch blocks placed at random (30.05% of 153,786 blocks), enable clear (1.30 answered branches a block) and every branch committed 45 cycles after acceptance, 2,328 cycles refuse a block (1.49%). The same trace refuses none at a 38-cycle latency, and the ring-room rule refuses none at 31 cycles or less with every block holding two branches (see known issues) | `make targets` (walk_random), `make test` (walk_random_cut_38, ring_room_31, ring_room_32) |
| Throughput, even spread | the throughput target on a trace with exactly three two-branch blocks in every ten, 40 cycles from acceptance to commit | 153,847 blocks in 153,847 cycles, 0 refused, with enable set (1.00 answered branches a block) and with enable clear (1.30) | `make targets` (throughput, throughput_disabled) |
| Throughput with training | the throughput and retire-stall targets applied with every commit training, two commits a cycle, 1.3 answered branches a block | missed on the first 20,000 branches (1.19 answered a block, 2,591 refused cycles, retire stalls in 36% of cycles) and on the full 200,000 branches (1.00 answered a block as slot 0 turns taken, 78 refused cycles, retire stalls in 0.21% of cycles), see known issues | `make targets` (throughput_train_cut, throughput_train) |
| Throughput while new loops warm up | the throughput and retire-stall targets with enable set and THETA 73, on a loop walk with two-branch blocks spread evenly, 40 cycles from acceptance to commit | missed. 188 refused cycles and retire stalls in 0.72% of cycles over 153,847 blocks, all of them in the first 20,000 blocks (5.3% retire stalls there), see known issues | `make targets` (walk_train), `make test` (walk_train_cut) |
| Recovery | no added bubble on any redirect | 0 bubbles in 49,176 redirects on the five program traces (the last redirect of each trace has no block left to offer), and in every top-level test | `make targets`, `make test` |
| Retire stalls | under 1% of cycles, two commits a cycle | sort 0.000%, hash 0.000%, interp 0.000%, matrix 0.002%, lz 0.001% | `make targets` (target_*) |
| Accuracy | at least 97% after a 10,000-branch warm-up | 98.81%, 98.92%, 98.75% on three threshold traces | `make targets` (threshold_*) |
| Clock | 400 MHz, ASAP7 slow corner | met by the synthesis layout estimate with the 250 ps setup margin and 29 ps beyond it, so every path keeps at least 279 ps. The worst path runs from `pn_res_tag` through the redirect term of request ready into the cover register of a lane | `make synth` |
| Size | | 192,212 cells, 24,337 registers, 128 fakeram_512x8 and 56 fakeregfile_32x46 in 52,357 um2. The weight store synthesized alone has 133,102 cells (about 4,160 a lane) | `make synth`, `make lane_cells` |
| Layout | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | H = 7 (8 banks, 32 fakeram_512x8, 16 fakeregfile_32x46) with 54,842 cells after synthesis and 62,164 after layout plus 48 macros, in 52.4% of a 29,146 um2 core. 63,874 of 63,874 nets routed, 0 DRC violations, setup slack 167 ps (WC) and 634 ps (BC), hold slack 74 ps (WC) and 34 ps (BC) | `make pnr` |
| Equivalence | routed netlist equal to the RTL | proved at H = 7, without the control rule of the checker (see known issues) | `make pnr` |
| Gate level | one top-level test, with the control outputs known after reset | on the H = 7 netlist from unknown state, random_mix and reset_midtraffic pass, and the six control outputs are known in every cycle after reset (20,299 and 7,031 cycles) | `make pnr` |
| Coverage | 90% of lines and branches | 100% of the lines (279) and branches (212) that Verilator instruments, and 99.8% of control-net toggles (22,101 of 22,146), with every unit at 99.6% or more | `make coverage` |
| Mutants | 30 faults, at most two waived | 29 killed, 1 proved equivalent, 0 waived | `make mutants` |
| Formal | the invariants at h = 3, n = 8 | whole block bounded at 13 cycles from reset, which reaches a full ring with a recovery and a full queue, for SR and SG after every recovery and each op taking effect once. Weight reads against a shadow table and saturation from any weight at 15 and 14 cycles, which reach the first read of a trained weight. The recovery winner select, the register counters with the wrap at 2^32 and the STATUS read data proved unbounded. Unit proofs as in `doc/verification.rst` | `make formal` |

Mispredictions per thousand branches on the program traces, beside a gshare
model with 2^14 two-bit counters and 14 bits of history, are given for
information (`make targets`):

| trace | Pinite-BPU | gshare |
|---|---|---|
| sort | 103.39 | 122.71 |
| hash | 82.59 | 100.55 |
| interp | 4.48 | 5.45 |
| matrix | 9.44 | 39.34 |
| lz | 45.88 | 49.93 |

`make pnr` lays out a reduced configuration with H = 7, which has eight banks
of four sub-banks, so every unit and both macro types are present. Sub-bank
depth, ring, update queue and lane are as delivered, so the P1 sum, ring
restore and lane op paths keep their full logic depth. The full design is
synthesized and timed by `make synth` only.

## Pinite-ITP

Pinite-ITP predicts the target of the indirect jump or call (a JALR that is
not a return) that ends a fetch block. It follows the tagged scheme of "A
64-Kbytes ITTAGE indirect branch predictor" (A. Seznec, JWAC-2, 2011), with
rules of its own that make every answer exact. Its top is `pn_itp`, its file
list `rtl/pn_itp.f`, and its ports follow the conventions of Pinite-BPU, so
that one front end drives both. It shares only the RAM wrapper and the reset
synchronizer module with Pinite-BPU.

Pinite-ITP meets its four targets and is laid out whole at full size.

```
   fetch block (P0)                                        response (P2)
        |                                                        ^
        v                                                        |
   +----------+ indices, tags  +-----------------------+  answer  |
   | pn_ireq  |--------------->| pn_itab               |----------+
   | PC hash, |                | T0, T1..T4 on twelve  |----------+
   | P1, P2,  |<------+        | 128x64 macros, u bits |  chunk,   |
   | ready    |  folds|        | bypass, clear sweep   |  record   v
   +----------+       |        +-----------------------+    +----------+
                      |            ^ writes    | u bits     | pn_itrk  |
   +----------+-------+        +-----------------------+    | ring of  |
   | pn_ircv  |<-- checkpoints-| pn_iupd               |<---| ckpts,   |
   | SPH,     |<---------------| commit ready, CPH,    |    | records  |
   | winner,  |   CPH          | update queue, apply   |    +----------+
   | restore  |--------------->+-----------------------+         ^
   +----------+  rollback, corrected chunk                        |
        ^ resolutions, squash-after, squash-all, flush      commits

   pn_icsr: APB3 registers and counters     pn_rst_sync: reset synchronizer
```

### Features

- A tagless base table T0 of 512 entries and four tagged tables of 256
  entries with 10-bit tags, indexed with 1, 2, 4 and 8 chunks of path history,
  on twelve fakeregfile_128x64 macros, with the u bits in flops.
- One fetch block accepted every cycle, answered two cycles later with hit,
  target, strong and tag.
- No lag: the chunk of the block in P1 reaches the P0 addresses through one
  XOR level, so every lookup uses the history of all older indirect branches
  in block order, whatever the gaps between blocks.
- 32 indirect branches in flight, two resolution ports, squash-after and
  squash-all, each with no added bubble, and a flush from the committed
  history at a cost of one cycle.
- Two commits a cycle into an eight-entry update queue that applies one
  update a cycle, with commit ready from credits, so no update is dropped.
- A miss allocates in up to two longer tables, and a table write is seen by a
  lookup of the same cycle whatever the macro returns.
- APB3 registers for enable, status and configuration, and counters of
  answers, hits, commits, mispredicted commits and retire stall cycles. The C
  header is `include/pinite_itp_regs.h`.
- A clear sweep of the tables after reset (128 cycles).

The ports, protocol and registers are specified in `doc/interface.rst`
(chapter Pinite-ITP), the units and timing are described in
`doc/itp_microarch.rst`, the traces in `doc/workloads.rst` (section
Pinite-ITP workloads), and the reviews of the plan and the specification in
`doc/design_review.rst` (section Pinite-ITP).

### Measured results

All figures are at the delivered size (T0 of 512, four tagged tables of 256,
32-entry ring, eight-entry update queue). The trace figures come from the
trace bench, which keeps the scoreboard of the top-level testbench on every
answer (`doc/workloads.rst`).

| target | requirement | measured | make target |
|---|---|---|---|
| Throughput | one block a cycle, no stall, 100,000 blocks, 25% with an indirect branch, no redirects, two commits a cycle, mean 45 cycles from acceptance to commit | 100,000 blocks accepted, 0 cycles refused, mean 44.76 cycles from acceptance to commit | `make targets` (itp_throughput) |
| Recovery | no added bubble on any redirect | 0 bubbles in 1,351, 1,046 and 1,174 events on the interp, vm and calls traces, and in 26,290 events of the accuracy runs with gaps and events | `make targets` (itp_program_\*, itp_accuracy_events_\*) |
| Retire stalls | under 1% of cycles on the program traces, two commits a cycle | interp 0.002%, vm 0.002%, calls 0.002% | `make targets` (itp_program_\*) |
| Accuracy | at least 95% after a 10,000-branch warm-up on interpreter traces, with random front-end gaps and with redirects | 97.74%, 100.00%, 99.67% and 99.32% on interp_1, interp_2, interp_3 and interp_central_1, and 96.60%, 100.00%, 99.67% and 99.32% with gaps and events | `make targets` (itp_accuracy_\*) |
| Clock | 400 MHz, ASAP7 slow corner, 250 ps setup margin | met by the synthesis layout estimate with the margin and 11 ps beyond it. The worst path runs from `pn_isqa_tag` to `pn_ireq_ready_p0`, and both critical paths of the plan keep at least 32 ps beyond the margin | `make synth_itp` |
| Size | | 59,825 cells, 12,143 registers and 12 fakeregfile_128x64 in 11,927 um2 | `make synth_itp` |
| Layout | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | whole block at full size, with 58,923 cells after synthesis and 73,750 after layout plus 12 macros, in 55.4% of a 23,868 um2 core. 74,589 of 74,589 nets routed, 0 DRC violations, setup slack 127 ps (WC) and 589 ps (BC), hold slack 67 ps (WC) and 26 ps (BC) | `make pnr` (pnr_itp) |
| Equivalence | routed netlist equal to the RTL | proved, with the 12 macros compared at their pins and without the control rule of the checker (see known issues) | `make pnr` (pnr_itp) |
| Gate level | one top-level test, with the control outputs known after reset | random_mix passes on the synthesized netlist started from unknown state, and the six control outputs are known in all 20,157 cycles after reset | `make pnr` (pnr_itp) |
| Coverage | 90% of lines, branches and control-net toggles in every unit | 100% of the lines (130), branches (120) and control-net toggles (3,560) that Verilator instruments, in every unit | `make coverage` |
| Mutants | 30 faults, at most two waived | 29 killed, 1 waived | `make mutants` |
| Formal | the invariants at a small size (two tagged tables of 8, T0 of 8, a ring of 4) | SPH after every recovery equal to the history along the surviving path, the winner of each cycle, and the queue count of updates, proved unbounded. Each update applied once and in order, and ctr and u stepped with saturation, bounded at 13 and 12 cycles, which reach a full ring with a recovery and the deepest queue. The shadow checker of the recovery proof runs in every top-level test | `make formal` |

Mispredictions per thousand indirect branches on the program traces, beside a
512-entry last-target table, are given for information (`make targets`):

| trace | Pinite-ITP | last target |
|---|---|---|
| interp | 14.50 | 867.49 |
| vm | 10.88 | 321.79 |
| calls | 29.61 | 576.00 |

## Pinite-MDP

Pinite-MDP is a store-set memory-dependence predictor for the load-store unit
of the same core. At dispatch it tells each load which older in-flight store
it must wait for, and each store which older store of its set it follows. It
follows "Memory Dependence Prediction using Store Sets" (G. Z. Chrysos and
J. S. Emer, ISCA-25, 1998), with rules of its own that make every answer
exact. Its top is `pn_mdp`, its file list `rtl/pn_mdp.f`, and its ports follow
the conventions of the other two blocks. It shares only the RAM wrapper and the
reset synchronizer module with them.

```
   dispatch group (D0)                                       answer (D2)
        |                                                        ^
        v                                                        |
   +----------+  indices   +-------------------------+  sets  +----------+
   | pn_mreq  |----------->| pn_mtab                 |------->| pn_mtrk  |
   | PC hash, |            | SSIT, SLOTS + 1 copies  |        | 64 store |
   | D1, D2,  |<-----------| on 20 128x64 macros,    |        | entries, |
   | kill     |   waits    | bypass, clear sweep     |        | search,  |
   +----------+   and tags +-------------------------+        | chain    |
        ^  ^                  ^ reads   | words   ^           +----------+
        |  |                  | writes  v         | clear        ^
        |  |               +-------------------+  |     issues, squash,
        |  +---------------| pn_mtrn           |  |     flush
        |    squash, flush | violation queue,  |  |
        |                  | merge, forwarding |  |
        |                  +-------------------+  |
        |                         ^ violations    |
   pn_mcsr: APB3 registers, counters and the clear interval timer
   pn_rst_sync: reset synchronizer
```

### Features

- A store set identifier table of 4,096 entries with 7-bit SSIDs, held as
  five copies on twenty fakeregfile_128x64 macros, so that the four slots of a
  group and training each read their own copy.
- One dispatch group of up to four loads and stores accepted every cycle,
  answered two cycles later with a wait flag and a store tag for each
  operation. The dispatch port is never refused.
- A 64-entry store tracker, searched by every slot in one cycle for the
  youngest unissued older store of its set, with the store slots of the same
  group chained in. Two store-issue ports, squash from a tag and flush.
- A four-entry violation queue, one violation trained every two cycles, with
  the merge rule of store sets and masked writes to every copy. A table write
  is seen by a lookup in the same cycle, whatever the memory returns.
- Clear sweeps after reset, on request and at a programmable interval.
- APB3 registers for enable, clear and the clear interval, status and
  configuration, and counters of loads, stores, waits, violations, violation
  stall cycles and sweeps. The C header is `include/pinite_mdp_regs.h`.

The ports, protocol and registers are specified in `doc/interface.rst`
(chapter Pinite-MDP), the units and timing are described in
`doc/mdp_microarch.rst`, the protocol models, tests, proofs and coverage in
`doc/mdp_verification.rst`, the traces in `doc/workloads.rst` (section
Pinite-MDP workloads), and the reviews of the plan and the specification in
`doc/design_review.rst` (section Pinite-MDP). `make model` checks the two
Murphi protocol models with Rumur, outside CI.

### Measured results

All figures are at the delivered size (four slots, SSIT of 4,096, 7-bit SSIDs,
a store queue of 64, a violation queue of four). The trace figures come from
the trace bench, which keeps the scoreboard of the top-level testbench on
every answer (`doc/workloads.rst`).

| target | requirement | measured | make target |
|---|---|---|---|
| Throughput | one group a cycle after the reset sweep, no refused cycle, 100,000 groups of one to four operations (2.5 on average, 35% stores), with issues after random delays, squashes, flushes and violations; every group not killed answered two cycles after acceptance | 100,000 groups accepted in 100,566 cycles, 0 refused, 99,486 answered two cycles after acceptance and 514 killed by squashes and flushes (11,562 operations refetched), 1 violation | `make targets` (mdp_throughput) |
| Violation intake | one violation every two cycles, sustained, back to back | 50,000 violations accepted in 99,998 cycles, 0.5000 a cycle | `make targets` (mdp_intake) |
| Accuracy | at most one violation per 1,000 loads after a 10,000-load warm-up, synthetic dependence traces | 0.034, 0.034 and 0.035 on mdp_dep_1, mdp_dep_2 and mdp_dep_3 | `make targets` (mdp_accuracy_mdp_dep_\*) |
| Clock | 400 MHz, ASAP7 slow corner, 250 ps setup margin | met by the synthesis layout estimate with the margin and 3 ps beyond it. The worst path is the D1 path of slot 3, from the memory outputs through the SSID compares, the select tree and the in-group chain to the answer tag register | `make synth_mdp` |
| Size | | 14,234 cells, 1,775 registers and 20 fakeregfile_128x64 in 7,352 um2 | `make synth_mdp` |
| Layout | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | whole block at full size, with 14,187 cells after synthesis and 18,703 after layout plus 20 macros, in 53.0% of a 14,900 um2 core. 20,310 of 20,310 nets routed, 0 DRC violations, setup slack 387 ps (WC) and 1,107 ps (BC), hold slack 67 ps (WC) and 27 ps (BC) | `make pnr` (pnr_mdp) |
| Equivalence | routed netlist equal to the RTL | proved, with the 20 macros compared at their pins and without the control rule of the checker (see known issues) | `make pnr` (pnr_mdp) |
| Gate level | one top-level test, with the control outputs known after reset | random_mix passes on the synthesized netlist started from unknown state, with its table writes compared, and the control outputs are known in all 20,085 cycles after reset | `make pnr` (pnr_mdp) |
| Coverage | 90% of lines and branches in every unit, and the test plan's cover points | 100% of the lines (120), branches (118) and toggles that Verilator instruments, in every unit, and every cover point of the checkers and the scoreboard but one, waived with its reason | `make coverage` |
| Mutants | 30 faults, at most two waived | 29 killed, 1 proved equivalent, 0 waived | `make mutants` |
| Formal | the invariants at a small size (SLOTS = 2, SSIT_W = 4, SSID_W = 2, SQ_W = 2) | every answer against the answer rule, the tracker against the stores entered and not issued, squashed or flushed, the violation queue (no violation lost or taken twice), the start schedule and no valid entry after a sweep, proved unbounded. Every table write against the merge rule and the schedule bounded at 16 cycles, and every lookup against the table bounded at 15, which reach three back-to-back violations, a full queue held by a sweep request and lookups that meet a write. The same properties run as concurrent assertions in every top-level test | `make formal` |
| Protocol models | the messages and the pipeline model-checked before the tracker RTL | no counterexample, 5,476,073 states in 150 s and 189,632 states in 97 s | `make model` |

Violations per 1,000 loads and the share of loads told to wait for a store
that they do not overlap, after the warm-up, are given for information beside
never waiting and waiting for every older store, which never violates
(`make targets`):

| trace | store sets, violations | store sets, needless waits | never wait, violations | every older store, needless waits |
|---|---|---|---|---|
| mdp_dep_1 | 0.034 | 3.45% | 112.07 | 75.07% |
| mdp_dep_2 | 0.034 | 7.58% | 119.05 | 77.09% |
| mdp_dep_3 | 0.035 | 0.00% | 29.15 | 83.02% |
| mdp_throughput | 0.000 | 0.00% | 14.93 | 96.15% |
| sort | 0.155 | 38.79% | 37.44 | 65.39% |
| hash | 0.121 | 15.59% | 36.58 | 75.26% |
| interp | 0.036 | 8.07% | 169.74 | 76.88% |
| matrix | 0.006 | 0.00% | 0.02 | 45.11% |
| lz | 0.028 | 1.13% | 0.23 | 21.06% |
| vm | 0.128 | 6.69% | 63.29 | 84.24% |
| calls | 0.172 | 22.60% | 80.31 | 62.93% |

## Known issues

Each line is a gap that stands today, with its reason. The Pinite-BPU lines
come first.

- Training at full load stalls retire. With every commit training at two
  commits a cycle and 1.3 answered branches a block, the first 20,000 branches
  of the training run stall retire in 36% of the cycles and refuse 2,591
  request cycles (`make targets`, throughput_train_cut, which fails). Each
  training commit brings 32 ops, and the lanes take about one training commit
  a cycle at any size (the stress run of `make lane_sweep`).
- Training every commit toward its own prediction turns slot 0 of the
  two-branch blocks back to taken, so the full 200,000-branch training run
  (throughput_train, which fails) no longer carries 1.3 answered branches a
  block.
- The throughput target is missed on traces of the kind it names. With
  two-branch blocks placed at random over 30% of the blocks and every branch
  committed 45 cycles after its block is accepted, 1.3 branches a block keep
  about 57 of the 64 ring entries live, and clusters of two-branch blocks
  pass the ring-room limit of the specification: 2,328 refused cycles over
  the 200,000-branch loop walk (`make targets`, walk_random) and 340 over its
  first 20,000 blocks (walk_random_cut, a known failing CI test; 287 to 340
  on seeds 1 to 4, `make walk_spread`). No block is refused on that trace at
  a latency of 38 cycles or less, nor on any trace at 31 or less. The ring
  size is the requirement's, so a fix needs a shorter commit latency in the
  core. lz, with two branches in 84% of its blocks, sees about 2,000 refused
  cycles for the same reason. The evenly spread throughput trace, which
  reported the target met before, is kept as a test of that case.
- Training while a new loop warms up stalls retire and then fetch. On the
  loop walk with two-branch blocks spread evenly, enable set, THETA 73 and a
  40-cycle commit latency, nearly every commit of a new loop trains while its
  branches have abs(y) <= 73, the update queue fills and retire stalls. The
  first 20,000 blocks see 188 refused cycles and retire stalls in 5.3% of
  cycles (walk_train_cut, a known failing CI test), and the full trace 188
  and 0.72% (`make targets`, walk_train).
- The program traces come from QEMU user mode, not Spike, because the package
  registries do not serve Spike. CI runs the first 20,000 branches of each
  program trace, and `make targets` runs them in full.
- Layout, equivalence and gate-level runs cover the H = 7 configuration only.
  At full size, timing is the synthesis layout estimate, and hold is not timed.
- The 250 ps setup margin of `make synth` is a setup uncertainty in synthesis
  only. `make pnr` times the plain clock, and its worst WC setup slack is
  167 ps.
- The equivalence proofs of `make pnr` run without the control rule of the
  checker, for every block, which stops without an answer at the reset synchronizer, so
  glitches on clocks and clears are not looked for. The sign-off report checks
  instead that clock and clear nets hold only buffers and inverters.
- Gate-level runs use a netlist that keeps `pn_wgt`, `pn_sum` and `pn_trn` as
  modules so that the bound monitors of the testbench attach. The unit
  checkers, which read internal signals, do not run there. The full-size
  netlist has not run a gate-level test.
- Commit ready rises one cycle later than a register could raise it, because
  update entries are freed from registered take pointers and wait bits, the
  cycle after their last op took effect. The testbench requires ready high
  only with one cycle of slack, because the specification states only when it
  must be low.
- The mutant M16 is proved equivalent with SymbiYosys at the small size
  (h = 3, n = 8), not with eqy.
- The whole-block proofs are bounded at 13 to 15 cycles from reset and reset
  only in cycle 0 (resets in traffic are checked in simulation). Within that
  bound the first trained weight is read once, so long runs of training and
  weights driven to a limit by many ops are checked in simulation only. The
  proofs on pn_trk, pn_wgt_lane and pn_trn are bounded too (depths 16, 6 and
  20), because unbounded runs did not finish within minutes. The lane proof
  takes one lane with two entries.
- Toggle coverage counts control nets of up to 64 bits, because Verilator
  5.052 miscounts wider nets, and leaves out data nets by a naming rule
  (`dv/cov/exclusions.txt`).
- Back-to-back APB transfers are reached by every test, but the simulator
  reports no cover properties, so `c_back_to_back` is counted under Verilator
  (`make coverage`) and by a testbench cover point.
- A non-branch redirect with no older live branch must use the flush, which
  costs one cycle, because squash-after needs a surviving branch.
- The gshare comparison is not like for like, because gshare updates at once
  in trace order while Pinite-BPU runs under pipeline timing.
- The Pinite-ITP proofs that each update is applied once and in order, and
  that ctr and u saturate, are bounded at 13 and 12 cycles, because they did
  not close unbounded within five minutes. Longer runs are checked in
  simulation by the same assertions of the bound checkers.
- The Pinite-ITP mutant M49 is waived. It reads a memory bank that the P1 bank
  select never passes, which changes power only, and no proof of its
  equivalence has been run.
- `itp_alloc_u_full` runs at the small size only, because at the delivered
  size the test did not reach a branch whose four longer u bits are all set.
- sort, hash, matrix and lz make no indirect branch, so the Pinite-ITP
  retire-stall and recovery targets are measured on interp, vm and calls.
- Pinite-ITP trains each branch from its own prediction-time copy of the
  tables, so several in flight in one context undo each other's steps. This
  is the specified rule, because avoiding it needs a second read port on
  every table.
- The interpreter traces of the accuracy target are redrawn by their
  generator until eight targets of path determine every branch
  (`doc/workloads.rst`). The program traces are not held to the accuracy
  target.
- A Pinite-ITP redirect whose youngest survivor fills the ring, with no commit
  in its cycle, waits for a commit. The specification counts this as a
  ring-full stall, not a bubble.
- The simulator reports no cover properties, so the covers of the Pinite-ITP
  checkers are counted under Verilator (`make coverage`), where every one is
  reached.
- The Pinite-ITP gate-level run uses a netlist that keeps `pn_itab` as a
  module, so that the table writes stay named for the scoreboard. The unit
  checkers and the invariant checkers, which read internal signals, do not
  run there.
- The Pinite-ITP commit credits count the update queue without the apply of
  the same cycle, so at most UQ - 2 of its eight entries are ever in use. The
  retire-stall target is met with six, and the spare two cost area only.
- The sweep term of the Pinite-ITP redirect ready term can never change it,
  because no tag is live in the sweep and squash-all is already held off
  there. It is kept as the specification states it, and a mutant on it could
  only be proved equivalent or waived.
- The Pinite-MDP throughput run carries a single violation. Its trace has
  few loads that alias an older store, and store sets learn those pairs at
  once, so violations at rate are driven by the intake run and the random
  tests, not by the throughput run.
- `make synth_mdp` keeps only 3 ps beyond the 250 ps margin, on the D1 path
  of slot 3. The layout at the plain clock has 387 ps of WC setup slack, but a
  change on the D1 path needs a new synthesis run.
- Pinite-MDP's STATUS is read from next values, so `pn_mcsr` recomputes the
  next sweep-busy flag and queue level from the rules of the specification,
  which `pn_mtab` and `pn_mtrn` also implement. Bound assertions compare the
  two copies in every test.
- The Pinite-MDP pipeline model explores tracking and training as two start
  states that meet only in the sets a lookup returns, and the message model
  has no ENABLE and no sweep other than the one after reset
  (`doc/mdp_verification.rst`).
- The Pinite-MDP proofs of the table writes and of the lookups are bounded
  at 16 and 15 cycles, because k-induction needs lemmas on the write plan and
  the table that are not written, and pdr did not close the write proof in
  ten minutes. Longer runs are checked in simulation by the same assertions.
  The proofs take ENABLE and the sweep requests as free inputs, so the
  register slave and the clear interval are checked in simulation only.
- The Pinite-MDP mutant M72 is proved equivalent with SymbiYosys at the
  delivered size, not with eqy.
- The Pinite-MDP gate-level run rebuilds the table write interface from the
  write pins of the memories of the first copy. The unit checkers, which read
  internal signals, do not run there.
- The simulator reports no cover properties, so the covers of the Pinite-MDP
  checkers are counted under Verilator (`make coverage`). `protocol_error` is
  waived there, because a passing run never breaks the port rules.
- matrix and lz alias an older store in about 1% of their loads, so their
  Pinite-MDP figures say little about dependence prediction.
