# Pinite-BPU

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
- Two in-order commits a cycle. Training updates queue in a 16-entry update
  queue that back-pressures retire and never drops an update. One training
  lane per bank merges ops, shares prediction reads and writes back on idle
  sub-banks.
- APB3 registers for enable and THETA, status, and counters of predictions,
  commits, mispredictions and retire stall cycles. The C header is
  `include/pinite_bpu_regs.h`.
- A clear sweep of the weight table after reset (256 cycles).

The ports, protocol and registers are specified in `doc/interface.rst`, the
units in `doc/microarch.rst`, the tests in `doc/verification.rst` and the
workloads in `doc/workloads.rst`. The review of the plan is in
`doc/design_review.rst`.

## Use

The test command is `make ci`. It runs lint, elab, test, mutants, formal and
coverage one after another, in about 10 minutes on eight cores. It needs
Verilator, slang, Yosys and SymbiYosys, the team's simulator and synthesis
tool (see `tools/README.rst`), and the Debian packages
`gcc-riscv64-unknown-elf` and `qemu-user`, which `.ci/run` installs.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full, macro and small builds |
| `make test` | every unit and top-level test, with assertions on |
| `make elab` | whole-design check for latches, loops, undriven and multiply driven nets |
| `make mutants` | the planted-fault table run against its tests |
| `make formal` | SymbiYosys proofs at h = 3 and n = 8 |
| `make coverage` | line and branch coverage with Verilator |
| `make targets` | every trace at full length, with the target figures |
| `make synth` | full-size synthesis at 400 MHz against the ASAP7 slow corner |

The RV64 programs are traced with QEMU user mode (`qemu-riscv64`), because
Spike is not served by the package registries we build from. The programs are
built with `gcc-riscv64-unknown-elf`.

## Measured results

All figures are at the delivered size (h = 31, 1,024 rows, 64-entry ring,
16-entry update queue). The trace figures come from the top-level testbench
with the scoreboard checking every response exactly, on traces that make
generates (`doc/workloads.rst`).

| target | requirement | measured | make target |
|---|---|---|---|
| Throughput | one block a cycle, no stall, 200,000 branches, 30% two-branch blocks, no redirects | 153,847 blocks in 153,847 cycles, 0 refused, with enable set (1.00 answered branches a block) and with enable clear (1.30) | `make targets` (throughput, throughput_disabled) |
| Recovery | no added bubble on any redirect | 0 bubbles in 49,292 redirects on the five program traces (one lz redirect, with the ring full beyond the winner-age rule of the specification, is not counted), and in every top-level test | `make targets`, `make test` |
| Retire stalls | under 1% of cycles, two commits a cycle | sort 0.000%, hash 0.000%, interp 0.000%, matrix 0.001%, lz 0.000% | `make targets` (target_*) |
| Accuracy | at least 97% after a 10,000-branch warm-up | 98.81%, 98.92%, 98.75% on three threshold traces | `make targets` (threshold_*) |
| Clock | 400 MHz, ASAP7 slow corner | met by the synthesis layout estimate with 45 ps to spare | `make synth` |
| Size | | 397,756 cells, 39,314 registers, 128 fakeram_512x8, 56 fakeregfile_32x46, 78,111 um2 | `make synth` |
| Coverage | 90% of lines and branches | 100% of the line and branch points Verilator instruments | `make coverage` |
| Mutants | 30 faults, at most two waived | 27 killed, 3 proved equivalent, 0 waived | `make mutants` |
| Formal | the invariants at h = 3, n = 8 | recovery of SR proved unbounded on pn_sum and to depth 16 on pn_trk; weight saturation to depth 6 on one lane; update queue bound and exactly-once ops to depth 20 on pn_trn | `make formal` |

Mispredictions per thousand branches on the program traces, beside a gshare
model (2^14 two-bit counters, 14 bits of history), as information:

| trace | Pinite-BPU | gshare |
|---|---|---|
| sort | 103.63 | 122.71 |
| hash | 82.76 | 100.55 |
| interp | 4.61 | 5.45 |
| matrix | 9.53 | 39.34 |
| lz | 45.88 | 49.93 |

## Known issues

Each line is a gap that stands today, with its reason.

- No throughput run combines training with 1.3 answered branches a block. With
  enable set and no redirects, y = 0 predicts taken and commits train toward
  the prediction, so slot 1 is never answered. The 1.3 load is measured with
  enable clear, where nothing trains.
- Request ready stays high at a 45-cycle mean commit latency only when
  two-branch blocks are spread evenly. Runs of two-branch blocks fill the ring
  (781 refused cycles on a clustered 30% trace at a 40-cycle latency, enable
  clear), and lz, with two branches in 84% of its blocks, sees 1,872 refused
  cycles.
- The program traces come from QEMU user mode, not Spike, which the package
  registries do not serve. CI runs the first 20,000 branches of each program
  trace, and `make targets` runs them in full.
- `make pnr`, the equivalence check of the netlists and the gate-level
  simulation from unknown state have not been run. Timing is the synthesis
  layout estimate only, and hold is not timed.
- The worst path, from the update queue's op columns into the lane buffers,
  has 45 ps of margin in that estimate. It is the first path to pipeline if the
  layout misses.
- The lane buffer size (16 weights) was chosen on a synthetic loop-nest model.
  Loops whose bodies touch more than 16 rows of one bank while every commit
  trains will stall retire.
- The training lanes are about 85% of the gates. A smaller buffer with the same
  hit rate has not been explored.
- The three equivalent mutants are proved with SymbiYosys at the small size
  (h = 3, n = 8), not with eqy, which could not relate the register M16
  changes. The proof for M25 covers the training side, and the lane's half of
  that argument rests on reading the line.
- The proofs on pn_trk, pn_wgt_lane and pn_trn are bounded (depths 16, 6 and
  20), because unbounded runs did not finish in ten minutes. The lane proof
  takes one lane with two entries and leaves out the clear sweep, the winner
  select of pn_rcv is not proved, and exactly-once training is proved on the
  training side only (the lanes' side is checked by bound assertions in every
  test).
- Coverage counts only the points Verilator instruments, which are in
  procedural code. Continuous assignments and `pn_bpu.v` carry none.
- The cover property of back-to-back APB transfers is never hit, and the
  register unit's own testbench fails under Verilator through a race in its
  counter sampling (it passes in the simulator). `slot0_taken` misses its
  cover count under Verilator on two of four seeds.
- The top-level testbench checks commit ready only against an empty queue,
  compares the counters only when the block is quiet, never wraps a counter,
  and runs one seed per test in CI.
- A non-branch redirect with no older live branch must use the flush, which
  costs one cycle, because squash-after needs a surviving branch.
- The gshare comparison is not like for like, because gshare updates at once
  in trace order while Pinite-BPU runs under pipeline timing.
- The tagged indirect-target predictor and the store-set memory-dependence
  predictor are separate companion blocks and are not in this repository.
