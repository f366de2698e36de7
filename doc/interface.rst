Pinite-BPU interface specification
==================================

Pinite-BPU predicts the direction of up to two conditional branches in each
fetch block of an eight-wide RV64 front end. It implements the fast path-based
neural predictor of "Fast Path-Based Neural Branch Prediction" (D. A. Jimenez,
MICRO-36), sections 3.2.2 and 3.2.3, with h = 31 and n = 1,024 rows. This
specification covers the ports and registers and is the reference for the
testbench's model. Where the RTL and this specification disagree, the
specification decides.

Cycles are written as integers. A transfer on a valid/ready port happens in
cycle c when valid and ready are both high at the rising edge that ends cycle
c. Every port is sampled and driven on the rising edge of ``clk``.

Parameters
----------

The RTL is parameterized so that small configurations can be proved formally.
These are the parameters of ``pn_bpu``, with the delivered values:

========  =======  ==========================================================
name      value    meaning
========  =======  ==========================================================
H         31       history length, with weight banks 0 to H and bank 0 the bias
LOG2N     10       each bank has N = 2^LOG2N rows
RING_W    6        up to RING = 2^RING_W branches in flight
UQ_W      4        the update queue has UQ = 2^UQ_W entries
LANE_W    3        each training lane holds 2^LANE_W weights (no effect on ports)
========  =======  ==========================================================

The port widths and register fields use these sizes, which ``rtl/pn_params.vh``
derives or fixes:

========  =======  ==========================================================
name      value    meaning
========  =======  ==========================================================
SLOTS     2        branch slots a block, resolutions and commits a cycle
ADDR_W    39       fetch block address
OFS_W     4        half-word offset of a slot in its 32-byte block
WGT_W     8        weight, two's complement, -128 to +127
SUM_W     14       partial sums and y, two's complement
TAG_W     6        branch tag, equal to RING_W
HIST_W    31       global history, equal to H
THETA_W   13       training threshold, SUM_W - 1
APB_AW    12       APB address
APB_DW    32       APB data
========  =======  ==========================================================

THETA resets to floor(1.93 H + 14), which is 73 at H = 31.

Ports
-----

All ports are synchronous to ``clk``. A field with one entry per slot or per
resolution port packs slot 1 above slot 0, so slot 0 is in the low bits.

========================  ===  ===========  ==========================================
port                      dir  width        function
========================  ===  ===========  ==========================================
clk                       in   1            core clock, 400 MHz
rst_n                     in   1            asynchronous reset, active low
pn_req_valid_p0           in   1            fetch block offered
pn_req_ready_p0           out  1            fetch block accepted when valid is high
pn_req_addr_p0            in   ADDR_W       fetch block byte address, bits 4:0 ignored
pn_req_slot_valid_p0      in   SLOTS        conditional branch present in the slot
pn_req_slot_offset_p0     in   SLOTS*OFS_W  half-word offset of each slot in the block
pn_rsp_valid_p2           out  1            response to the block accepted two cycles
                                            earlier
pn_rsp_slot_valid_p2      out  SLOTS        slot answered
pn_rsp_taken_p2           out  SLOTS        predicted direction, 1 = taken
pn_rsp_y_p2               out  SLOTS*SUM_W  perceptron output y of each slot
pn_rsp_tag_p2             out  SLOTS*TAG_W  branch tag of each slot
pn_rsp_hist_p2            out  HIST_W       speculative global history before the
                                            block
pn_res_valid              in   SLOTS        resolution on port 1, port 0
pn_res_tag                in   SLOTS*TAG_W  tag of each resolution
pn_res_taken              in   SLOTS        actual direction of each resolution
pn_sqa_valid              in   1            squash after a branch (non-branch
                                            redirect)
pn_sqa_tag                in   TAG_W        the youngest branch that survives
pn_cmt_valid              in   SLOTS        commit on slot 1, slot 0
pn_cmt_ready              out  1            both commit slots accepted when valid
pn_cmt_tag                in   SLOTS*TAG_W  tag of each commit
pn_cmt_taken              in   SLOTS        actual direction of each commit
pn_flush                  in   1            exception flush
pn_apb_psel               in   1            APB3 select
pn_apb_penable            in   1            APB3 enable
pn_apb_pwrite             in   1            APB3 write
pn_apb_paddr              in   APB_AW       APB3 byte address
pn_apb_pwdata             in   APB_DW       APB3 write data
pn_apb_prdata             out  APB_DW       APB3 read data
pn_apb_pready             out  1            APB3 ready
pn_apb_pslverr            out  1            APB3 error
========================  ===  ===========  ==========================================

Every output except ``pn_req_ready_p0`` and ``pn_cmt_ready`` comes straight
from a register. ``pn_cmt_ready`` is the AND of two registers (the queue
credits and the clear sweep). ``pn_req_ready_p0`` is the OR of a register and a
term formed in the same cycle from ``pn_res_*``, ``pn_sqa_*`` and ``pn_flush``
(see Recovery), so the integrator must budget one input-to-output path from
those ports. Inputs may arrive as late as 30% of the cycle after the clock
edge, and outputs are due by 70% of the cycle.

Algorithm
---------

We write i(b) for the row of branch b, d(b) for its predicted direction
(1 = taken) and o(b) for its outcome. W[r][j] is the weight of row r in bank
j, and neg(w) is the ones' complement ~w, so neg(-128) = +127 and
neg(+127) = -128.

The predictor keeps the speculative partial sums SR[1..H] (SR[0] is the
constant zero) and the speculative history SG[0..H-1], in which SG[0] is the
direction of the most recent branch. Both start at zero after reset.

A branch b with row i is predicted from SR and SG before it as follows:

* The output is y = SR[H] + W[i][0], computed at SUM_W bits, where it cannot
  overflow.
* The direction is d = (y >= 0) when CTRL.ENABLE is 1, else 0, so y = 0
  predicts taken.
* For j = 1..H, SR'[H-j+1] = SR[H-j] + (d ? W[i][j] : neg(W[i][j])).
* SG' = {SG[H-2:0], d}, so SG'[0] = d and SG'[k] = SG[k-1].

Every weight that is read, in every bank, is read at the row of the branch
being predicted. The weight of bank j read by branch b therefore lands in y of
the branch j places younger.

Slot 1 of a block is predicted from SR' and SG' of slot 0 with slot 0 not
taken. If slot 0 is predicted taken, slot 1 is not answered, gets no tag and
leaves SR and SG untouched. When both slots are valid and slot 0 is predicted
not taken, both branches are predicted in the same block, slot 0 first.

When a branch commits, the predictor trains if CTRL.ENABLE is 1 and either
o != d or abs(y) <= THETA. Training applies these saturating steps:

* W[i][0] += (o ? +1 : -1)
* For j = 1..H, W[path[j]][j] += (G[j-1] == o ? +1 : -1)

Here path[j] is the row of the j-th most recent committed branch before b, and
G[j-1] is the outcome of that branch. path and G shift at every commit, whether
it trains or not, and both start at zero after reset (row 0, not taken). Steps
saturate at -128 and +127. Two commits in one cycle are applied in order, so
the second one sees path and G already shifted by the first.

R[1..H] is the non-speculative copy of SR. At every commit it advances by the
recurrence above, with o in place of d and with the weights of banks 1..H that
branch b read at its prediction, not those of the current table. After any
committed prefix, R and G equal SR and SG recomputed along that prefix.

Request and response
--------------------

A request carries a fetch-block byte address and two slots. The PC of slot s
is {addr[38:5], offset_s, 1'b0}. Slot 1 valid requires slot 0 valid and
offset_1 > offset_0. A block with no valid slot is accepted and answered like
any other.

A block accepted in cycle c is answered in cycle c + 2 with ``pn_rsp_valid_p2``
high, unless it is killed (see Recovery and Flush). The response has no ready.
One response is given for each block that is not killed, in acceptance order.
In the response:

* Slot 0 is answered when it was valid, and slot 1 when it was valid and slot 0
  was predicted not taken.
* ``pn_rsp_taken_p2``, ``pn_rsp_y_p2`` and ``pn_rsp_tag_p2`` carry d, y and the
  tag of an answered slot, and are undefined for a slot that is not answered.
* ``pn_rsp_hist_p2`` is SG before the block (before slot 0).

The registered part of ``pn_req_ready_p0`` is high in every cycle unless the
block is in reset or in the clear sweep, or unless, counted after the previous
cycle, the live branches plus two for a block accepted in that cycle plus two
more exceed RING. A block counts as two branches until it is allocated,
whatever its valid slots. With two-branch blocks spread evenly over 30% of the
blocks and every branch committed a mean of 45 cycles after its block is
accepted, ready stays high.

The row of a slot is the XOR of the 10-bit fields of its PC::

  row = PC[10:1] ^ PC[20:11] ^ PC[30:21] ^ {2'b00, PC[38:31]}

For another LOG2N, PC[38:1] is cut into LOG2N-bit fields from bit 1 upwards,
the last one zero-extended, and the fields are XORed. The sub-bank of a row is
row[1:0]. When both slots are valid and row_1[1:0] equals row_0[1:0], slot 1
uses row_1 ^ 1 instead. A branch trains the row it was predicted with.

Tags are allocated in prediction order from a ring of RING entries. The
answered slots of a block get consecutive tags, slot 0 first, and the first
branch after reset gets tag 0. A tag is live from its allocation until its
branch commits or is squashed. Squashed tags are reused at once, so after a
recovery the next branch gets the tag after the youngest surviving branch.

Commit
------

Up to two commits a cycle arrive on ``pn_cmt_*`` in program order. Slot 1
valid requires slot 0 valid, slot 0 carries the oldest live tag and slot 1 the
next one. ``pn_cmt_ready`` covers both slots and comes from registers. Valid
may be held while ready is low, and the commit happens in the cycle both are
high. The outcome of a commit must equal the outcome of the resolution of its
branch. A commit and the resolution of the same branch may fall in one cycle.

The update queue has UQ entries. A commit that trains pushes one update of
H + 1 ops (one per bank) into the queue, in commit order, and the n-th update
pushed since reset occupies entry n mod UQ. An entry is freed once all its ops
have taken effect. ``pn_cmt_ready`` is low whenever accepting two more commits
could overflow the queue, so no update is dropped. A cycle with
``pn_cmt_valid[0]`` high and ``pn_cmt_ready`` low is a retire stall cycle.

Training visibility
-------------------

Training ops take effect some cycles after their commit, in an order that the
lanes of the weight store choose. Each op is reported as it takes effect, on
the take-effect report of the weight store ("Pinite-BPU microarchitecture",
section Take-effect report). A request sees the ops reported before it and no
others:

* The weights read by a block accepted in cycle c are the table with every op
  reported in cycles up to c - 1 applied.
* Ops on one weight are reported in commit order, and ops on one weight
  reported in one cycle are applied in update-queue order, oldest first.
* Each op moves its weight one saturating step in the cycle it is reported,
  however many ops share that weight in that cycle.

An op is reported no earlier than the cycle after the T1 cycle of its commit
(T1 is the cycle after the commit is accepted). A request that falls between
the commit and the report of an op can see either value, and the report
decides which. The scoreboard checks every y by applying each op to the model
in the cycle the report names.

Registers
---------

The registers sit on an APB3 slave with zero wait states. ``pn_apb_pready`` is
low during reset and in the first cycle after it, and high in every other
cycle. A transfer whose access phase falls in that first cycle gets one wait
state, so a setup phase that started in reset still reads correct data.
Addresses are byte addresses, and every register is 32 bits wide and word
aligned.

========  ======  ======  ==========  ============================================
offset    name    access  reset       contents
========  ======  ======  ==========  ============================================
0x000     CTRL    RW      0x00000001  enable
0x004     THETA   RW      0x00000049  training threshold (73)
0x008     STATUS  RO      0x00000001  clear sweep and update queue state
0x00C     CONFIG  RO      0x04060A1F  parameters of the configuration
0x010     NPRED   WC      0x00000000  slots answered
0x014     NCMT    WC      0x00000000  commits accepted
0x018     NMISP   WC      0x00000000  commits accepted whose outcome differs from d
0x01C     NSTALL  WC      0x00000000  retire stall cycles
========  ======  ======  ==========  ============================================

RW is read and write, RO is read only, and WC reads the counter and clears it
on a write of any value. The reset values are those read once the block has
left reset. CONFIG is a constant of the configuration, shown here for the
delivered one.

========  ======  ==========  ======  =======  ===============================================
register  bits    field       access  reset    meaning
========  ======  ==========  ======  =======  ===============================================
CTRL      0       ENABLE      RW      1        predict and train when 1
THETA     12:0    THETA       RW      73       training threshold
STATUS    0       SWEEP_BUSY  RO      1        clear sweep in progress
STATUS    12:8    UQ_LEVEL    RO      0        update queue entries in use
CONFIG    7:0     H           RO      31       parameter H
CONFIG    15:8    LOG2N       RO      10       parameter LOG2N
CONFIG    23:16   RING_W      RO      6        parameter RING_W
CONFIG    31:24   UQ_W        RO      4        parameter UQ_W
NPRED     31:0    COUNT       WC      0        sum of the ``pn_rsp_slot_valid_p2`` bits
NCMT      31:0    COUNT       WC      0        commits accepted
NMISP     31:0    COUNT       WC      0        commits accepted with o != d
NSTALL    31:0    COUNT       WC      0        retire stall cycles
========  ======  ==========  ======  =======  ===============================================

Bits outside these fields are reserved. They read as zero and ignore writes. A
write to STATUS or CONFIG is ignored without error. A transfer to any other
offset, or to an address whose bits 1:0 are not zero, completes with
``pn_apb_pslverr`` high, writes nothing and reads zero.

Read data is the value at the start of the access phase. A write to CTRL or
THETA whose access phase is cycle a takes effect in cycle a + 1. It governs
each block that is in P1 (the cycle after its acceptance) in cycle a + 1 or
later, and each commit that is in T1 in cycle a + 1 or later.

While ENABLE is 0, every answered slot is predicted not taken, and y is still
computed and returned. SR, SG, the ring and recovery work as usual and no
commit trains. R, G and path advance at every commit whatever ENABLE is.

The counters count up and wrap at 2^32. NPRED counts in the response cycle,
NCMT and NSTALL in the commit cycle, and NMISP one cycle after the commit. A
write clears a counter to zero, and an increment that falls in the cycle of
the write is lost.

Recovery
--------

Up to two resolutions arrive in a cycle on ``pn_res_*``, in any order of age.
Each branch is resolved once, no earlier than the cycle after its response and
no later than the cycle it commits. A resolution mispredicts when its outcome
differs from the predicted direction of its branch. A resolution whose tag is
not live is ignored.

``pn_sqa_valid`` with ``pn_sqa_tag`` = t tells the predictor that the core
refetches after branch t and keeps the predicted direction of t, for example
after an indirect-target miss or a BTB miss between branch t and the next one.
Every branch younger than t is squashed, and SR and SG return to their values
just after t on the surviving path. That path carries the predicted direction
of t, or the flipped direction when a misprediction of t has already won a
redirect. A squash-after of t comes no earlier than the cycle after the
response of t, and one whose tag is not live is ignored. If no branch older
than the redirecting instruction is live, the core must use ``pn_flush``
instead.

Among the events of one cycle (mispredicting live resolutions and a live
squash-after), the one whose branch is oldest, counted from the oldest live
branch, wins. A misprediction of branch t wins over a squash-after of the same
branch. The other events are dropped, because they concern squashed branches.

A redirect with winner w in cycle t has these effects:

* Every branch younger than w is squashed, and the next tag allocated is w + 1.
* The block accepted in cycle t - 1 (in P1 in cycle t) is killed, with no
  response and no effect on SR, SG or tags.
* The block accepted in cycle t, if any, is the first block of the corrected
  path, predicted from SR and SG just after w with the direction of w flipped
  for a misprediction, and as stated above for a squash-after.
* If no block is accepted in cycle t, SR and SG still return to those values by
  the end of cycle t + 1, and the next block is predicted from them.
* A response in cycle t was already in flight and belongs to the squashed
  path. It is still given, and the front end drops it.

No bubble is added. In a redirect cycle ``pn_req_ready_p0`` is also high when
the age of the winner (its distance from the oldest live branch, 0 for the
oldest) is at most RING - 3, whatever its registered part says. The rollback
then leaves room for the corrected block, so a corrected block offered in the
redirect cycle is accepted in that cycle.

Flush
-----

``pn_flush`` in cycle t squashes every branch that has not committed by the
end of cycle t. Commits accepted in cycle t are older than the flush and
complete. The block accepted in cycle t and the block in P1 in cycle t are
killed. SR and SG take the values of R and G after the commits of cycle t, at
the end of cycle t + 1, and the first block accepted after cycle t is predicted
from them. The next tag allocated is the one after the last committed branch.
A flush wins over resolutions and squash-afters of the same cycle, which are
dropped. A flush with the ring full empties the ring, and ``pn_req_ready_p0``
is high in cycle t + 1 unless the block is in reset or the clear sweep.

Reset and the clear sweep
-------------------------

``rst_n`` asserts asynchronously. Its release is synchronized inside the block
by two flip-flops, so the block leaves reset at the second rising edge of
``clk`` after ``rst_n`` rises. While in reset every output is low, the readies
included. The redirect term of ``pn_req_ready_p0`` is low as well, because no
tag is live. No port accepts a transfer in reset.

On leaving reset the block clears every weight to zero, all sub-banks in
parallel, in N/4 cycles (256). During this sweep STATUS.SWEEP_BUSY is 1,
``pn_req_ready_p0`` and ``pn_cmt_ready`` are low, and APB is served. Both
readies rise together in the first cycle after the sweep, which is the first
cycle in which STATUS.SWEEP_BUSY reads 0. After reset SR, SG, R, G and path
are zero, the ring and update queue are empty, and the registers hold their
reset values. Resolutions, squash-afters, commits and flushes presented during
reset or the sweep are ignored, because no tag is live then. The block has one
clock domain and one reset.

Meeting points
--------------

Where two requests meet on one resource in one cycle, the outcome is as
follows.

=========================================  ==================================================
requests                                   outcome
=========================================  ==================================================
two mispredicting resolutions              the older wins, in either port order (equal tags
                                           on both ports are a protocol error)
a resolution and the commit of its branch  the resolution is acted on and the commit
                                           completes. When it mispredicts, the branch is
                                           the youngest survivor and retires at that edge.
a redirect and a flush                     the flush wins
a redirect and a new request               the request is the corrected block
a flush and a new request                  the request is killed
a request and a training op on its row     the report cycle decides (Training visibility)
two slots of one block on one sub-bank     slot 1 moves to row ^ 1
a commit and a training op on one update   no interaction, because an entry is freed only
queue entry                                after all its ops took effect
an APB write and a counter event           the write wins
a redirect with a winner age of at most    ready is high in that cycle (Recovery)
RING - 3 and the ready register low
=========================================  ==================================================

Protocol errors
---------------

The cases below break the protocol of the core. The hardware ignores a
resolution or squash-after whose tag is not live, and its behaviour in the
other cases is undefined. Bound assertions in the testbench flag each of them.

* A resolution or squash-after of a tag that is not live.
* A second resolution of one branch, or a resolution after its commit.
* A commit whose tag is not the oldest live (slot 0) or the next (slot 1), or
  a commit with slot 1 valid and slot 0 not.
* A request that breaks the slot rules.
* A commit outcome that differs from the resolution outcome.
