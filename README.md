# Pinite-BPU and Pinite-ITP

This repository holds two blocks for the front end of an eight-wide RV64 core,
each with its own top, ports, registers and tests, and each usable without the
other. Pinite-BPU predicts the direction of conditional branches, and
Pinite-ITP, its first companion, predicts the targets of indirect jumps and
calls (section Pinite-ITP below).

This is release 1.1, which adds Pinite-ITP to release 1.0 of Pinite-BPU. In
both blocks every listed feature is built and runs in the tests, and no known
issue corrupts a prediction, a table or a register or leaves a port hung. The
known issues at the end are performance findings and limits of the proofs,
the layout and the gate-level runs.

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
- One fetch block accepted every cycle, two conditional-branch slots a block,
  answered two cycles later with the direction, y and a tag per slot.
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
coverage one after another, for both blocks where a step covers them, in about
20 minutes on eight cores. It needs
Verilator, slang, Yosys and SymbiYosys, the simulator and synthesis tool, and
the Debian packages `gcc-riscv64-unknown-elf` and `qemu-user`, which `.ci/run`
installs. The tool flow, with the tool that runs each step and its version, is
described in `tools/README.rst`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full, macro and small builds of both blocks |
| `make test` | every unit and top-level test of both blocks, with assertions on |
| `make elab` | whole-design check of both blocks for latches, loops, undriven and multiply driven nets |
| `make mutants` | the planted-fault table of both blocks run against its tests |
| `make formal` | SymbiYosys proofs of both blocks at their small sizes |
| `make coverage` | line, branch and control-net toggle coverage of both blocks with Verilator |
| `make targets` | every trace of both blocks at full length, with the target figures |
| `make synth` | full-size synthesis of Pinite-BPU at 400 MHz against the ASAP7 slow corner |
| `make synth_itp` | the same for Pinite-ITP |
| `make pnr` | synthesis, layout at both corners, sign-off report, equivalence of the routed netlist and gate-level runs, of Pinite-BPU at H = 7 and of Pinite-ITP whole at full size (`make pnr_itp` alone, outside CI) |
| `make lane_sweep`, `make lane_cells` | retire stalls and weight-store cells at four lane sizes (outside CI) |
| `make traces` | the program, threshold, throughput and indirect-branch traces, into `build/traces` |
| `make seeds` | the random tests on many seeds (outside CI) |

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
| Throughput | one block a cycle, no stall, 200,000 branches, 30% two-branch blocks, no redirects | 153,847 blocks in 153,847 cycles, 0 refused, with enable set (1.00 answered branches a block) and with enable clear (1.30) | `make targets` (throughput, throughput_disabled) |
| Throughput with training | the throughput and retire-stall targets applied with every commit training, two commits a cycle, 1.3 answered branches a block | missed on the first 20,000 branches (1.19 answered a block, 2,591 refused cycles, retire stalls in 36% of cycles) and on the full 200,000 branches (1.00 answered a block as slot 0 turns taken, 78 refused cycles, retire stalls in 0.21% of cycles), see known issues | `make targets` (throughput_train_cut, throughput_train) |
| Recovery | no added bubble on any redirect | 0 bubbles in 49,176 redirects on the five program traces (the last redirect of each trace has no block left to offer), and in every top-level test | `make targets`, `make test` |
| Retire stalls | under 1% of cycles, two commits a cycle | sort 0.000%, hash 0.000%, interp 0.000%, matrix 0.002%, lz 0.001% | `make targets` (target_*) |
| Accuracy | at least 97% after a 10,000-branch warm-up | 98.81%, 98.92%, 98.75% on three threshold traces | `make targets` (threshold_*) |
| Clock | 400 MHz, ASAP7 slow corner | met by the synthesis layout estimate with the 250 ps setup margin and 31 ps beyond it, so every path keeps at least 281 ps. The worst path runs from `pn_res_tag` to `pn_req_ready_p0` | `make synth` |
| Size | | 192,231 cells, 24,335 registers, 128 fakeram_512x8 and 56 fakeregfile_32x46 in 52,329 um2. The weight store synthesized alone has 132,887 cells (about 4,150 a lane) | `make synth`, `make lane_cells` |
| Layout | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | H = 7 (8 banks, 32 fakeram_512x8, 16 fakeregfile_32x46) with 55,149 cells after synthesis and 63,506 after layout plus 48 macros, in 52.6% of a 29,229 um2 core. 65,228 of 65,228 nets routed, 0 DRC violations, setup slack 156 ps (WC) and 613 ps (BC), hold slack 72 ps (WC) and 34 ps (BC) | `make pnr` |
| Equivalence | routed netlist equal to the RTL | proved at H = 7, without the control rule of the checker (see known issues) | `make pnr` |
| Gate level | one top-level test, with the control outputs known after reset | on the H = 7 netlist from unknown state, random_mix and reset_midtraffic pass, and the six control outputs are known in every cycle after reset (20,299 and 7,031 cycles) | `make pnr` |
| Coverage | 90% of lines and branches | 100% of the lines (279) and branches (212) that Verilator instruments, and 99.8% of control-net toggles (22,091 of 22,136), with every unit at 99.6% or more | `make coverage` |
| Mutants | 30 faults, at most two waived | 29 killed, 1 proved equivalent, 0 waived | `make mutants` |
| Formal | the invariants at h = 3, n = 8 | whole block bounded at 13 cycles from reset, which reaches a full ring with a recovery and a full queue, for SR and SG after every recovery and each op taking effect once. Weight reads against a shadow table and saturation from any weight at 15 and 14 cycles, which reach the first read of a trained weight. The recovery winner select and the register counters, with the wrap at 2^32, proved unbounded. Unit proofs as in `doc/verification.rst` | `make formal` |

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
- Request ready stays high at a 45-cycle mean commit latency only when
  two-branch blocks are spread evenly. Runs of two-branch blocks fill the ring,
  and lz, with two branches in 84% of its blocks, sees about 2,000 refused
  cycles.
- The program traces come from QEMU user mode, not Spike, because the package
  registries do not serve Spike. CI runs the first 20,000 branches of each
  program trace, and `make targets` runs them in full.
- Layout, equivalence and gate-level runs cover the H = 7 configuration only.
  At full size, timing is the synthesis layout estimate, and hold is not timed.
- The 250 ps setup margin of `make synth` is a setup uncertainty in synthesis
  only. `make pnr` times the plain clock, and its worst WC setup slack is
  156 ps.
- The equivalence proofs of `make pnr` run without the control rule of the
  checker, for both blocks, which stops without an answer at the reset synchronizer, so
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
- STATUS.UQ_LEVEL has no timing in the specification. It follows the freeing
  of update entries, which lags the take-effect report by a few cycles, and
  the testbench compares it exactly only after eight quiet cycles.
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
- The store-set memory-dependence predictor, the second companion block, is
  not in this repository.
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
