Pinite-BPU interface specification
==================================

Pinite-BPU predicts the direction of up to two conditional branches in each
fetch block of an eight-wide RV64 front end. It implements the fast path-based
neural predictor of "Fast Path-Based Neural Branch Prediction" (D. A. Jimenez,
MICRO-36), sections 3.2.2 and 3.2.3, with h = 31 and n = 1,024 rows. This
document specifies what is seen at the ports and registers. It is the reference
for the testbench's model; where the RTL and this document disagree, this
document decides.

We write cycles as integers. A transfer on a valid/ready port happens in cycle
c when valid and ready are both high at the rising edge that ends cycle c. Every
port is sampled and driven on the rising edge of ``clk``.

Parameters
----------

The RTL is parameterized so that small configurations can be proved formally.
The delivered configuration is the first column.

========  =======  ==========================================================
name      value    meaning
========  =======  ==========================================================
H         31       history length; weight banks 0..H, bank 0 is the bias
LOG2N     10       rows per bank are N = 2^LOG2N
RING_W    6        branches in flight are RING = 2^RING_W, tags are RING_W bits
UQ_W      4        update queue entries are UQ = 2^UQ_W
LANE_W    3        each training lane holds LANE = 2^LANE_W weights
WGT_W     8        weight, two's complement, -128 to +127
SUM_W     14       partial sums and y, two's complement
THETA     73       training threshold at reset, floor(1.93 H + 14)
========  =======  ==========================================================

Ports
-----

All ports are synchronous to ``clk``. Multi-slot fields pack slot 1 above
slot 0 (slot 0 in the low bits).

========================  ===  =====  =================================================
port                      dir  width  function
========================  ===  =====  =================================================
clk                       in   1      core clock, 400 MHz
rst_n                     in   1      asynchronous reset, active low
pn_req_valid_p0           in   1      fetch block offered
pn_req_ready_p0           out  1      fetch block accepted when valid is high
pn_req_addr_p0            in   39     fetch block byte address; bits 4:0 are ignored
pn_req_slot_valid_p0      in   2      conditional branch present in slot 1, slot 0
pn_req_slot_offset_p0     in   8      half-word offset of each slot in the block
pn_rsp_valid_p2           out  1      response for the block accepted two cycles ago
pn_rsp_slot_valid_p2      out  2      slot answered
pn_rsp_taken_p2           out  2      predicted direction, 1 = taken
pn_rsp_y_p2               out  28     perceptron output y of each slot
pn_rsp_tag_p2             out  12     branch tag of each slot
pn_rsp_hist_p2            out  31     speculative global history before the block
pn_res_valid              in   2      resolution on port 1, port 0
pn_res_tag                in   12     tag of each resolution
pn_res_taken              in   2      actual direction of each resolution
pn_sqa_valid              in   1      squash after a branch (non-branch redirect)
pn_sqa_tag                in   6      the youngest branch that survives
pn_cmt_valid              in   2      commit on slot 1, slot 0
pn_cmt_ready              out  1      both commit slots accepted when valid
pn_cmt_tag                in   12     tag of each commit
pn_cmt_taken              in   2      actual direction of each commit
pn_flush                  in   1      exception flush
pn_apb_psel               in   1      APB3 select
pn_apb_penable            in   1      APB3 enable
pn_apb_pwrite             in   1      APB3 write
pn_apb_paddr              in   12     APB3 byte address
pn_apb_pwdata             in   32     APB3 write data
pn_apb_prdata             out  32     APB3 read data
pn_apb_pready             out  1      APB3 ready
pn_apb_pslverr            out  1      APB3 error
========================  ===  =====  =================================================

Every output except ``pn_req_ready_p0`` and ``pn_cmt_ready`` comes straight from
a register. ``pn_cmt_ready`` is the AND of two registers (credits and the clear
sweep).
``pn_req_ready_p0`` is the OR of a register and a term formed in the same cycle
from ``pn_res_*``, ``pn_sqa_*`` and ``pn_flush`` (see Recovery), so the
integrator must budget one input-to-output path from those ports. All inputs may
arrive as late as 30% of the cycle after the clock edge.

Algorithm
---------

Notation: a branch b has row i(b), predicted direction d(b) (1 = taken) and
outcome o(b). W[r][j] is the weight of row r in bank j. neg(w) is the ones'
complement ~w, so neg(-128) = +127 and neg(+127) = -128.

The predictor keeps the speculative partial sums SR[1..H] (SR[0] is the constant
zero) and the speculative history SG[0..H-1], where SG[0] is the direction of the
most recent branch. Both start at zero after reset.

Prediction of a branch b with row i, given SR and SG before it:

* y = SR[H] + W[i][0], computed at SUM_W bits (it never overflows).
* d = (y >= 0) when CTRL.ENABLE is 1, else 0. So y = 0 predicts taken.
* For j = 1..H: SR'[H-j+1] = SR[H-j] + (d ? W[i][j] : neg(W[i][j])).
* SG' = {SG[H-2:0], d}, that is SG'[0] = d and SG'[k] = SG[k-1].

Every weight that is read, in every bank, is read at the row of the branch being
predicted. The weight of bank j read by branch b therefore lands in y of the
branch j places younger.

Two slots. Slot 1 of a block is predicted from SR' and SG' of slot 0 with slot
0 not taken. If slot 0 is predicted taken, slot 1 is not answered, does not get a
tag, and leaves SR and SG untouched. When both slots are valid and slot 0 is
predicted not taken, both branches are predicted in the same block, with slot 0
first.

Training. When the branch commits, the predictor trains if CTRL.ENABLE is 1 and
either o != d or abs(y) <= THETA. Training applies these saturating steps:

* W[i][0] += (o ? +1 : -1)
* for j = 1..H: W[path[j]][j] += (G[j-1] == o ? +1 : -1)

path[j] is the row of the j-th most recent committed branch before b and G[j-1]
is that branch's outcome. path and G are shifted at every commit, whether it
trains or not, and both start at zero after reset (row 0, not taken). Steps
saturate at -128 and +127. Two commits in one cycle are applied in order, so the
second one sees path and G already shifted by the first.

R and G. R[1..H] is the non-speculative copy of SR. At every commit it is
advanced with the recurrence above, using o in place of d and the weights of
banks 1..H that branch b read at its prediction (not the current table). After
any committed prefix, R and G equal SR and SG recomputed along that prefix.

Request and response
--------------------

A request carries a 39-bit fetch-block byte address and two slots. The PC of
slot s is {addr[38:5], offset_s, 1'b0}. The request must satisfy:

* slot 1 valid implies slot 0 valid and offset_1 > offset_0;
* a block may have no valid slot; it is accepted and answered like any other.

A block accepted in cycle c is answered in cycle c + 2 with
``pn_rsp_valid_p2`` high, unless it is killed (see Recovery and Flush).
The response has no ready. Exactly one response is given for every block that is
not killed, in acceptance order. In the response:

* slot 0 is answered when it was valid; slot 1 is answered when it was valid and
  slot 0 was predicted not taken;
* ``pn_rsp_taken_p2``, ``pn_rsp_y_p2`` and ``pn_rsp_tag_p2`` of an answered slot
  carry d, y and the tag; the fields of a slot that is not answered are
  undefined;
* ``pn_rsp_hist_p2`` is SG before the block (before slot 0).

Throughput. The registered part of ``pn_req_ready_p0`` is high in every cycle
unless the block is in reset or in the clear sweep, or, counted after the
previous cycle, the live branches plus two for a block accepted in that cycle plus
two more exceed RING. A block counts
as two branches until it is allocated, whatever its valid slots. With two-branch
blocks spread evenly over 30% of the blocks and every branch committed a mean of
45 cycles after its block is accepted, ready stays high.

Row hash. The row of a slot is the XOR of the 10-bit fields of its PC:

  row = PC[10:1] ^ PC[20:11] ^ PC[30:21] ^ {2'b00, PC[38:31]}

For a general LOG2N, the PC bits 38:1 are cut into LOG2N-bit fields from bit 1
upwards, the last one zero-extended, and XORed. The sub-bank of a row is
row[1:0]. When both slots are valid and row_1[1:0] equals row_0[1:0], slot 1 uses
row_1 ^ 1 instead. The row used at prediction is the row that branch trains.

Tags. Tags are allocated in prediction order from a ring of RING entries: a
block's answered slots get consecutive tags, slot 0 first, and the first branch
after reset gets tag 0. A tag is live from its allocation until its branch
commits or is squashed. Squashed tags are reused at once: after a recovery, the
next branch gets the tag after the surviving youngest branch.

Recovery
--------

Resolutions. Up to two resolutions arrive in a cycle, in any order of age, on
``pn_res_*``. Each branch is resolved exactly once, no earlier than the cycle
after its response and no later than the cycle it commits. A resolution
mispredicts when its outcome differs from the branch's predicted direction.
A resolution whose tag is not live is ignored.

Squash-after. ``pn_sqa_valid`` with ``pn_sqa_tag`` = t tells the predictor that
the core refetches after branch t with t's predicted direction kept, for
example after an indirect-target miss or a BTB miss between branch t and the next
one. Every branch younger than t is squashed, and SR and SG return to their
values just after t on the surviving path: with t's predicted direction, or with
it flipped when a misprediction of t has already won a redirect. Like a resolution, a squash-after of t comes no earlier
than the cycle after t's response. A squash-after whose tag is not live is
ignored. If no
branch older than the redirecting instruction is live, the core uses
``pn_flush`` instead.

Winner. Among the events of one cycle (mispredicting live resolutions and a live
squash-after), the one whose branch is oldest relative to the oldest live branch
wins. A misprediction of branch t wins over a squash-after of the same branch t.
The other events are dropped; they concern squashed branches.

A redirect with winner w in cycle t has these effects:

* every branch younger than w is squashed, and the next tag allocated is w + 1;
* the block accepted in cycle t - 1 (in P1 in cycle t) is killed, with no
  response and no effect on SR, SG or tags;
* the block accepted in cycle t, if any, is the first block of the corrected path.
  It is predicted from SR and SG just after w, with w's direction flipped for a
  misprediction and as described above for a squash-after;
* if no block is accepted in cycle t, SR and SG still return to those values by
  the end of cycle t + 1, so the next block is predicted from them;
* a response in cycle t, already in flight, belongs to the squashed path and is
  still given; the front end drops it.

No bubble is added. In a redirect cycle ``pn_req_ready_p0`` is also high when
the winner's age (its distance from the oldest live branch, 0 for the oldest) is
at most RING - 3, whatever its registered part says. The rollback then leaves room
for the corrected block, so a corrected block offered in the redirect cycle is
accepted in that cycle.

Flush
-----

``pn_flush`` in cycle t squashes every branch that has not committed by the end
of cycle t. Commits accepted in cycle t are older than the flush and complete.
The block accepted in cycle t and the block in P1 in cycle t are killed. SR and SG
take the values of R and G after the commits of cycle t, at the end of cycle
t + 1. The first block accepted after cycle t is predicted from them. The next
tag allocated is the one after the last committed branch. Flush wins over any
resolution or squash-after in the same cycle, which are dropped. A flush with the
ring full empties the ring, and ``pn_req_ready_p0`` is high in cycle t + 1
unless the block is in reset or the clear sweep.

Commit
------

Up to two commits a cycle, in program order, on ``pn_cmt_*``: slot 1 valid
implies slot 0 valid, slot 0 carries the oldest live tag and slot 1 the next one.
``pn_cmt_ready`` covers both slots and comes from a register. Valid may be held
while ready is low, and the commit happens in the cycle both are high. The outcome
of a commit equals the outcome of the branch's resolution. A commit and the
resolution of the same branch may fall in one cycle.

The update queue has UQ entries. A commit that trains pushes one update of H+1
ops (one per bank) into the queue, in commit order; the n-th update pushed since
reset occupies entry n mod UQ. An entry is freed once all its ops have taken
effect. ``pn_cmt_ready`` is low whenever accepting two more commits could
overflow the queue, so no update is ever dropped. A cycle with
``pn_cmt_valid[0]`` high and ``pn_cmt_ready`` low is a retire stall cycle.

Training visibility
-------------------

Training ops take effect some cycles after their commit, in an order that the
lanes of the weight store choose. Each op is reported as it takes effect on the
take-effect interface of the weight store (see the microarchitecture document,
Take-effect report). A request sees exactly the ops reported before it:

* the weights a block accepted in cycle c reads are the table with every op
  reported in cycles up to c - 1 applied, and no other;
* ops on one weight are reported in commit order; ops on one weight reported in
  one cycle are applied in update-queue order, oldest first;
* each op moves its weight one saturating step at the cycle it is reported,
  however many ops share that weight in that cycle.

An op is reported no earlier than the cycle after its commit's T1 cycle (the
cycle after the commit is accepted). The window of an op is therefore from the
cycle after its commit until its report. A request inside the window may see
either value, and the report decides which one. The scoreboard checks every y
exactly by applying each op to the model in the cycle the report names.

Enable, THETA and the registers
-------------------------------

A write to CTRL or THETA in cycle a (the access phase) takes effect in cycle
a + 1: it governs every block in P1 (the cycle after its acceptance) in cycle
a + 1 or later, and every commit in T1 (the cycle after its acceptance) in cycle
a + 1 or later. While ENABLE is 0, every answered slot is predicted not taken
(y is still computed and returned), SR, SG, the ring and recovery work as usual,
and no commit trains. R, G and path advance at every commit whatever ENABLE is.

The registers sit on an APB3 slave with zero wait states: ``pn_apb_pready`` is
high in every cycle outside reset, except the first cycle after it, and low
during reset. A transfer whose access phase falls in that first cycle gets one
wait state, so a setup phase that started in reset still reads correct data. Addresses are byte
addresses; every register is 32 bits wide and word aligned.

========  ===========  ======  =========  =====================================================
offset    name         access  reset      fields
========  ===========  ======  =========  =====================================================
0x000     CTRL         RW      0x1        bit 0 ENABLE
0x004     THETA        RW      73         bits 12:0 THETA
0x008     STATUS       RO      0x1        bit 0 SWEEP_BUSY, bits 12:8 UQ_LEVEL (entries in use)
0x00C     CONFIG       RO      note       bits 7:0 H, 15:8 LOG2N, 23:16 RING_W, 31:24 UQ_W
0x010     NPRED        RW0     0          slots answered (sum of ``pn_rsp_slot_valid_p2`` bits)
0x014     NCMT         RW0     0          commits accepted
0x018     NMISP        RW0     0          commits accepted whose outcome differs from d
0x01C     NSTALL       RW0     0          retire stall cycles
========  ===========  ======  =========  =====================================================

CONFIG reads 0x04060A1F in the delivered configuration. Reserved bits read as
zero and ignore writes. A write to STATUS or CONFIG is ignored without error.
RW0 counters count up and wrap at 2^32. NPRED counts in the response cycle,
NCMT and NSTALL in the commit cycle, and NMISP one cycle after the commit. A write
of any value clears a counter to zero, and an increment that falls in the cycle of
the write is lost. A read two or more cycles after the last event returns the
exact count. A transfer to any other offset, or to an address whose bits 1:0 are not
zero, completes with ``pn_apb_pslverr`` high, writes nothing and reads zero.
Register read data is the value at the start of the access phase.

Reset and the clear sweep
-------------------------

``rst_n`` asserts asynchronously. Its release is synchronized inside the block
by two flip-flops, so the block leaves reset at the second rising edge of ``clk``
after ``rst_n`` rises. While in reset every output register is zero, except
that pn_cmt_ready, pn_req_ready_p0 and pn_apb_pready are low and the
combinational ready term is forced low. No port accepts a transfer in reset.

On leaving reset the block clears every weight to zero, all sub-banks in
parallel, in N/4 cycles (256). During this sweep STATUS.SWEEP_BUSY is 1,
``pn_req_ready_p0`` and ``pn_cmt_ready`` are low, and APB is served. Both ready outputs
rise together in the first cycle after the sweep, which is the first cycle in
which STATUS.SWEEP_BUSY reads 0. After reset, SR, SG, R, G and path are zero,
the ring and update queue are empty, CTRL.ENABLE is 1, THETA is 73 and the
counters are zero. Resolutions, squash-afters, commits and flushes presented
during reset or the sweep are ignored (no tag is live then). There is one clock
domain, so one reset.

Meeting points
--------------

Where two requests meet on one resource in one cycle, the outcome is:

* Two resolutions of one cycle that both mispredict: the older wins, in either
  port order. Equal tags on both ports are a protocol error.
* A resolution and the commit of the same branch in one cycle: the resolution is
  acted on, and the commit completes; when it mispredicts, the branch is the
  youngest surviving branch and is retired at the same edge.
* A redirect and a flush in one cycle: the flush wins.
* A redirect and a new request in one cycle: the request is the corrected block.
* A flush and a new request in one cycle: the request is killed.
* A request and a training op on the same row: the visibility rule above decides,
  by the report cycle.
* Two slots of one block on one sub-bank: slot 1 moves to row ^ 1, as above.
* A commit and a training op on one update queue entry: no interaction, because
  an entry is freed only after all its ops took effect.
* An APB write and a counter event in one cycle: the write wins.
* A redirect whose winner's age is at most RING - 3 while ready's register is
  low: ready is high in that cycle (see Recovery).

Protocol errors
---------------

These break the protocol of the core. The hardware ignores the resolutions and
squash-afters concerned when their tag is not live, and does nothing defined in
the other cases. Bound assertions in the testbench flag each of them.

* a resolution or squash-after of a tag that is not live;
* a second resolution of one branch, or a resolution after its commit;
* a commit whose tag is not the oldest live (slot 0) or the next (slot 1), or
  a commit with slot 1 valid and slot 0 not;
* a request that breaks the slot rules;
* a commit outcome that differs from the resolution outcome.
