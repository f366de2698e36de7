Interface specification
=======================

The three blocks of this repository are specified in their own chapters. They
share no state, and each can be used without the others.

Pinite-BPU
----------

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
~~~~~~~~~~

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
~~~~~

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
~~~~~~~~~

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
~~~~~~~~~~~~~~~~~~~~

A request carries a fetch-block byte address and two slots. The PC of slot s
is {addr[38:5], offset_s, 1'b0}. Slot 1 valid requires slot 0 valid and
offset_1 > offset_0. A block with no valid slot is accepted and answered like
any other.

A block accepted in cycle c is answered in cycle c + 2 with ``pn_rsp_valid_p2``
high, unless it is killed (see Recovery and Flush). The branches of a block
accepted in cycle c are allocated at the end of cycle c + 1. The response has
no ready. One response is given for each block that is not killed, in
acceptance order. In the response:

* Slot 0 is answered when it was valid, and slot 1 when it was valid and slot 0
  was predicted not taken.
* ``pn_rsp_taken_p2``, ``pn_rsp_y_p2`` and ``pn_rsp_tag_p2`` carry d, y and the
  tag of an answered slot, and are undefined for a slot that is not answered.
* ``pn_rsp_hist_p2`` is SG before the block (before slot 0).

The registered part of ``pn_req_ready_p0`` is high in every cycle unless the
block is in reset or in the clear sweep, or unless, counted after the previous
cycle, the live branches plus two for a block accepted in that cycle plus two
more exceed RING. A block counts as two branches until it is allocated,
whatever its valid slots. Ring room therefore never holds ready low when every
branch commits at most RING/2 - 1 cycles (31) after its block is accepted,
whatever the blocks hold. At longer commit latencies ready is low in a cycle
that follows an acceptance when more than RING - 4 branches are live at its
start. That happens where two-branch blocks cluster, and where retire stalls
lengthen the latency because training fills the update queue.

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
~~~~~~

Up to two commits a cycle arrive on ``pn_cmt_*`` in program order. Slot 1
valid requires slot 0 valid, slot 0 carries the oldest live tag and slot 1 the
next one. ``pn_cmt_ready`` covers both slots and comes from registers. Valid
may be held while ready is low, and the commit happens in the cycle both are
high. The outcome of a commit must equal the outcome of the resolution of its
branch. A commit and the resolution of the same branch may fall in one cycle.

A commit slot takes effect only when a tag is live for it: slot 0 when at least
one tag is live and slot 1 when at least two are, counted at the start of the
cycle. A commit slot that transfers without a live tag is ignored. It trains
nothing, leaves R, G and path alone and is not counted in NCMT or NMISP. This
covers a commit that the core holds across a reset of the block, whose cycles
in the clear sweep count as retire stall cycles because ready is low.

The update queue has UQ entries. A commit that trains pushes one update of
H + 1 ops (one per bank) into the queue, in commit order, and the n-th update
pushed since reset occupies entry n mod UQ. An update is pushed at the end of
the T1 cycle of its commit (the cycle after the commit is accepted). Entries
are freed in queue order, at most two a cycle. An entry is freed in the first
cycle after the report of its last op (Training visibility) in which the
update pushed just before it, if any, is freed too, in that cycle or before,
and in which it is at most the second entry freed. STATUS.UQ_LEVEL in cycle x counts the updates pushed in
cycles up to x - 1 and not freed in cycles up to x - 1. ``pn_cmt_ready`` is
low whenever accepting two more commits could overflow the queue, so no
update is dropped. A cycle with ``pn_cmt_valid[0]`` high and ``pn_cmt_ready``
low is a retire stall cycle.

Training visibility
~~~~~~~~~~~~~~~~~~~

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

An op is reported no earlier than the cycle after the T1 cycle of its commit.
Every op of an update is reported before the update UQ places later is
pushed, so a block accepted after the T1 cycle of that later update sees it.
A block accepted from two cycles after the T1 cycle of an op's commit up to
that bound can see either value, and the report decides which. The scoreboard checks
every y by applying each op to the model in the cycle the report names.

Registers
~~~~~~~~~

The registers sit on an APB3 slave with zero wait states. ``pn_apb_pready`` is
low during reset and in the first cycle after it, and high in every other
cycle. A transfer whose access phase falls in that first cycle gets one wait
state, so a setup phase that started in reset still reads correct data.
The access cycle of a transfer is the cycle in which it completes
(``pn_apb_penable`` and ``pn_apb_pready`` high). Addresses are byte addresses,
and every register is 32 bits wide and word aligned.

========  ======  ======  ==========  ============================================
offset    name    access  reset       contents
========  ======  ======  ==========  ============================================
0x000     CTRL    RW      0x00000001  enable
0x004     THETA   RW      0x00000049  training threshold (73)
0x008     STATUS  RO      0x00000001  clear sweep and update queue state
0x00C     CONFIG  RO      0x04060A1F  parameters of the configuration
0x010     NPRED   WC      0x00000000  slots answered
0x014     NCMT    WC      0x00000000  commits that take effect
0x018     NMISP   WC      0x00000000  commits that take effect with o != d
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
NCMT      31:0    COUNT       WC      0        commits that take effect
NMISP     31:0    COUNT       WC      0        commits that take effect, o != d
NSTALL    31:0    COUNT       WC      0        retire stall cycles
========  ======  ==========  ======  =======  ===============================================

Bits outside these fields are reserved. They read as zero and ignore writes. A
write to STATUS or CONFIG is ignored without error. A transfer to any other
offset, or to an address whose bits 1:0 are not zero, completes with
``pn_apb_pslverr`` high, writes nothing and reads zero.

Read data is the value that the register holds in the access cycle. A write to
CTRL or THETA whose access phase is cycle a takes effect in cycle a + 1. It
governs each block that is in P1 (the cycle after its acceptance) in cycle
a + 1 or later, and each commit that is in T1 in cycle a + 1 or later.

While ENABLE is 0, every answered slot is predicted not taken, and y is still
computed and returned. SR, SG, the ring and recovery work as usual and no
commit trains. R, G and path advance at every commit whatever ENABLE is.

The counters count up and wrap at 2^32. NPRED counts in the response cycle,
NCMT and NSTALL in the commit cycle, and NMISP one cycle after the commit. A
write clears a counter to zero, and an increment that falls in the cycle of
the write is lost.

Recovery
~~~~~~~~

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
~~~~~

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
~~~~~~~~~~~~~~~~~~~~~~~~~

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
reset or the sweep are ignored, because no tag is live then. A commit
presented while no tag is live is ignored and not counted in NCMT or NMISP
(Commit). Blocks
accepted before a reset are not answered. The core must drop resolutions,
squash-afters and commits of branches allocated before a reset before the
first branch after the reset is allocated, because that branch takes tag 0
again. The block has one clock domain and one reset.

Meeting points
~~~~~~~~~~~~~~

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
a squash-after and the commit of its       the squash-after is acted on and the commit
branch                                     completes. The branch is the youngest survivor
                                           and retires at that edge.
a commit and no live tag for its slot      the commit slot is ignored and not counted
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
~~~~~~~~~~~~~~~

The cases below break the protocol of the core. The hardware ignores a
resolution or squash-after whose tag is not live and a commit slot with no live
tag, and its behaviour in the other cases is undefined. Bound assertions in the testbench flag each of them.

* A resolution or squash-after of a tag that is not live, other than one of a
  branch live at a reset presented before the first branch after the reset is
  allocated.
* A second resolution of one branch, or a resolution after its commit.
* A commit whose tag is not the oldest live (slot 0) or the next (slot 1)
  while a tag is live for its slot, or a commit with slot 1 valid and slot 0
  not.
* A commit of a branch younger than the winner of a redirect of the same
  cycle, or of a branch squashed by a redirect or a flush in an earlier
  cycle.
* A resolution, squash-after or commit of a branch allocated before a reset,
  presented once the first branch after the reset is allocated.
* A request that breaks the slot rules.
* A commit outcome that differs from the resolution outcome.

Pinite-ITP
----------

Pinite-ITP predicts the target of the indirect jump or call that ends a fetch
block of the same front end (a JALR that is not a return, since returns belong
to a return stack). It follows the tagged scheme of "A 64-Kbytes ITTAGE
indirect branch predictor" (A. Seznec, JWAC-2, 2011): a tagless base table T0
indexed by the PC and NT tagged tables indexed with geometrically longer path
histories, where the longest hit provides the target. The rules below are the
block's own, simplified so that every answer is exact. The block has its own
ports, registers and reset, and its ports follow the conventions of
Pinite-BPU, so that one front end drives both.

Cycles, transfers and edges are as in the Pinite-BPU chapter. Where the RTL
and this chapter disagree, the chapter decides.

Parameters
~~~~~~~~~~

These are the parameters of ``pn_itp``, with the delivered values. Proofs run
at a smaller size (for example T0_W = 3, NT = 2, TAB_W = 3, RING_W = 2).

========  =======  ==========================================================
name      value    meaning
========  =======  ==========================================================
T0_W      9        T0 has 2^T0_W entries
NT        4        tagged tables T1 to TNT
TAB_W     8        each tagged table has 2^TAB_W entries, direct mapped
RING_W    5        up to RING = 2^RING_W indirect branches in flight
UQ_W      3        the update queue has UQ = 2^UQ_W entries
========  =======  ==========================================================

``rtl/pn_itp_params.vh`` derives or fixes these sizes:

========  =======  ==========================================================
name      value    meaning
========  =======  ==========================================================
SLOTS     2        resolution ports, commits a cycle
ADDR_W    39       fetch block address
OFS_W     4        half-word offset of the indirect branch in its 32-byte block
PC_W      38       PC bits 38:1
TGT_W     38       target bits 38:1
ITAG_W    10       tag of a tagged entry
CTR_W     2        confidence counter, 0 to 3
CHUNK_W   8        one chunk of path history
NCHUNK    8        chunks of path history, 2^(NT-1)
HIST_W    64       path history, NCHUNK * CHUNK_W
TAG_W     5        branch tag, equal to RING_W
APB_AW    12       APB address
APB_DW    32       APB data
========  =======  ==========================================================

Ports
~~~~~

All ports are synchronous to ``clk``. A field with one entry per resolution
port or commit slot packs entry 1 above entry 0. Targets and PCs are carried
as bits 38:1 of the byte address, so bit 0 of a target field is address
bit 1.

==========================  ===  ===========  ==========================================
port                        dir  width        function
==========================  ===  ===========  ==========================================
clk                         in   1            core clock, 400 MHz
rst_n                       in   1            asynchronous reset, active low
pn_ireq_valid_p0            in   1            fetch block offered
pn_ireq_ready_p0            out  1            fetch block accepted when valid is high
pn_ireq_addr_p0             in   ADDR_W       fetch block byte address, bits 4:0 ignored
pn_ireq_slot_valid_p0       in   1            the block ends in an indirect branch
pn_ireq_slot_offset_p0      in   OFS_W        half-word offset of the indirect branch
pn_irsp_valid_p2            out  1            response to the block accepted two cycles
                                              earlier
pn_irsp_slot_valid_p2       out  1            indirect branch answered
pn_irsp_hit_p2              out  1            a table provided the target
pn_irsp_target_p2           out  TGT_W        predicted target, bits 38:1
pn_irsp_strong_p2           out  1            the counter of the used entry is 3
pn_irsp_tag_p2              out  TAG_W        branch tag
pn_ires_valid               in   SLOTS        resolution on port 1, port 0
pn_ires_tag                 in   SLOTS*TAG_W  tag of each resolution
pn_ires_target              in   SLOTS*TGT_W  actual target of each resolution
pn_ires_redirect            in   SLOTS        the core redirects to the actual target
pn_isqa_valid               in   1            squash-after
pn_isqa_all                 in   1            squash-all form of the squash-after
pn_isqa_tag                 in   TAG_W        the youngest indirect branch that survives
pn_icmt_valid               in   SLOTS        commit on slot 1, slot 0
pn_icmt_ready               out  1            both commit slots accepted when valid
pn_icmt_tag                 in   SLOTS*TAG_W  tag of each commit
pn_icmt_target              in   SLOTS*TGT_W  actual target of each commit
pn_iflush                   in   1            exception flush
pn_iapb_psel                in   1            APB3 select
pn_iapb_penable             in   1            APB3 enable
pn_iapb_pwrite              in   1            APB3 write
pn_iapb_paddr               in   APB_AW       APB3 byte address
pn_iapb_pwdata              in   APB_DW       APB3 write data
pn_iapb_prdata              out  APB_DW       APB3 read data
pn_iapb_pready              out  1            APB3 ready
pn_iapb_pslverr             out  1            APB3 error
==========================  ===  ===========  ==========================================

Every output except the two readies comes straight from a register.
``pn_icmt_ready`` is the AND of two registers (the queue credits and the clear
sweep). ``pn_ireq_ready_p0`` is the OR of a register and a term formed in the same
cycle from ``pn_ires_*``, ``pn_isqa_*`` and ``pn_icmt_*`` (see Recovery), so
the integrator must budget one input-to-output path from those ports. Inputs
may arrive as late as 30% of the cycle after the clock edge, and outputs are
due by 70% of the cycle.

Path history
~~~~~~~~~~~~

The block keeps a speculative path history SPH of NCHUNK chunks c[0] to
c[NCHUNK-1], with c[0] the newest, packed as HIST_W bits with c[i] in bits
8i+7:8i. Every indirect branch that is answered shifts exactly one chunk into
the history of the blocks after it on its path:

* A shift by chunk n turns the history h into {h[HIST_W-9:0], n}.
* The chunk of a branch is chunk(T) of the target T it was answered with, or
  zero when it was answered without a hit. Once a resolution of the branch has
  won a redirect (see Recovery), its chunk is chunk(A) of its actual target A.
  We call the chunk a branch holds at its commit its final chunk.
* chunk(T) is the XOR of the 8-bit fields of the 38-bit target, cut from bit 0
  upwards, the last field zero-extended: T[7:0] ^ T[15:8] ^ T[23:16] ^
  T[31:24] ^ {2'b00, T[37:32]}.

The committed path history CPH shifts in the final chunk of every committed
branch, in commit order. After any committed prefix of the path, CPH equals
SPH recomputed along that prefix. SPH and CPH are zero after reset.

Every block is looked up with the history after every older indirect branch on
its path, in block order, however many cycles lie between the blocks. We call
this history the checkpoint of the block's branch. A block accepted in cycle c
therefore sees the chunk of an indirect branch in the block accepted in cycle
c - 1.

Lookup
~~~~~~

The PC of the branch is {addr[38:5], offset, 1'b0}, carried as the 38-bit
value p = {addr[38:5], offset}. For a field width w, fold_w(x) is the XOR of
the w-bit fields of x cut from bit 0 upwards, the last one zero-extended. With
the checkpoint h = c[0..NCHUNK-1] of the branch, table k (1 to NT) uses the
newest L_k = 2^(k-1) chunks:

* T0 index: fold_T0_W(p).
* Tk index: fold_TAB_W(p) ^ F_k(h), with F_k(h) the XOR over i < L_k of
  rotl_TAB_W(fold_TAB_W(c[i]), i mod TAB_W).
* Tk tag: fold_10(p >> TAB_W) ^ G_k(h), with G_k(h) the XOR over i < L_k of
  rotl_10(c[i] zero-extended to 10 bits, 3i mod 10).

Here rotl_w(x, r) rotates the w-bit value x left by r bits. Since both folds
place each chunk by its position, a shift of the history by chunk n gives
F_k' = fold_TAB_W(n) ^ rotl_TAB_W(F_k ^ rotl_TAB_W(fold_TAB_W(c[L_k-1]),
L_k - 1), 1), and G_k' likewise with a step of 3 bits. At the delivered size
fold_8(c) is c itself.

A T0 entry holds valid, ctr and target. A Tk entry holds valid, tag, ctr and
target, and each Tk entry has a usefulness bit u. An entry of Tk hits when it
is valid and its tag equals the branch's tag for Tk. Then:

* The provider is the largest k whose entry hits. With no tagged hit, the T0
  entry is the provider when it is valid. Otherwise there is no provider.
* When the provider is Tk, the alternate is the largest j < k whose entry hits,
  or the T0 entry when no shorter tagged table hits and the T0 entry is valid.
  When the provider is T0, or there is none, there is no alternate.
* The used entry is the alternate when the provider is a tagged table, its ctr
  is 0 and an alternate exists. Otherwise it is the provider.

When CTRL.ENABLE is 1 and a provider exists, the branch is answered with a
hit: the target is the used entry's target, strong is 1 when the used entry's
ctr is 3, and the chunk is chunk(target). Otherwise it is answered without a
hit: hit, target and strong are zero, the chunk is zero, and the front end
uses its own target.

Request and response
~~~~~~~~~~~~~~~~~~~~

A block accepted in cycle c is in P0 in cycle c, P1 in c + 1 and P2 in c + 2.
Its table entries are read with the addresses of cycle c and compared in
cycle c + 1, and its branch is allocated a tag at the end of cycle c + 1. It is
answered in cycle c + 2 with ``pn_irsp_valid_p2`` high, unless it is killed (see
Recovery and Flush). A killed block gets no response, no tag and shifts no
chunk. The response has no ready. One response is given for each block that is
not killed, in acceptance order. In the response:

* ``pn_irsp_slot_valid_p2`` is the slot valid bit of the request. A block
  without an indirect branch is accepted and answered like any other, and
  takes no tag.
* ``pn_irsp_hit_p2``, ``pn_irsp_target_p2`` and ``pn_irsp_strong_p2`` are as in
  Lookup, and ``pn_irsp_tag_p2`` is the tag of the branch. All four are
  undefined when the slot is not answered.

Tags are allocated in order from a ring of RING entries, and the first branch
after reset gets tag 0. A tag is live from its allocation until its branch
commits or is squashed. Squashed tags are reused at once, so after a recovery
the next branch gets the tag after the youngest survivor. The age of a live
tag is its distance from the oldest live tag, 0 for the oldest.

The registered part of ``pn_ireq_ready_p0`` is high in cycle c when the block is
out of reset and the clear sweep and L + A + 1 <= RING, where L is the number of
live tags at the start of cycle c and A is 1 when a block was accepted in cycle
c - 1 and not killed by a flush in that cycle. A block counts as one branch
until it is allocated, whether or not it has an indirect branch.

Recovery
~~~~~~~~

Up to two resolutions arrive in a cycle on ``pn_ires_*``, in any order of age.
Each branch is resolved at most once, no earlier than the cycle after its
response and no later than the cycle it commits. The core sets
``pn_ires_redirect`` when the target it followed was wrong and it refetches
from the actual target. A resolution without redirect has no effect.

``pn_isqa_valid`` tells the block that the core refetches after an instruction
that is not a mispredicted indirect branch (a conditional misprediction, for
example). With ``pn_isqa_all`` low, ``pn_isqa_tag`` is the youngest indirect
branch that survives. With ``pn_isqa_all`` high the tag is ignored, and every
live branch that does not commit in that cycle is squashed, which is the form
to use when no older indirect branch is live.

Each event of a cycle keeps a number S of survivors, counted from the oldest
live tag at the start of the cycle:

==================================================  =====================  =========
event                                               S                      class
==================================================  =====================  =========
resolution with redirect of a live tag w            age(w) + 1             redirect
squash-after of a live tag s                        age(s) + 1             squash
squash-all                                          commits taking effect  squash
                                                    in the cycle (0 to 2)
==================================================  =====================  =========

Resolutions and squash-afters whose tag is not live are ignored. Among the
events of a cycle the one with the smallest S wins, and on equal S a redirect
wins over a squash. The other events are dropped, because they concern
squashed branches or carry no more than the winner. A flush in the same cycle
wins over all of them.

A winning event in cycle t has these effects:

* Every live branch beyond the S survivors is squashed, and the next tag
  allocated is the oldest live tag at the start of cycle t plus S, modulo
  RING. Commits of cycle t complete.
* The block accepted in cycle t - 1 (in P1 in cycle t) is killed.
* The history SPH becomes the history just after the youngest survivor on the
  corrected path. For a redirect of w with actual target A it is the
  checkpoint of w shifted by chunk(A), and chunk(A) becomes the chunk of w. For
  a squash-after of s it is the checkpoint of s shifted by the chunk of s. For
  squash-all it is the history after the last committed branch, which equals
  CPH after the commits of cycle t.
* The block accepted in cycle t, if any, is the first block of the corrected
  path and is looked up with that history. If no block is accepted in cycle t,
  the next accepted block is.
* A response in cycle t was already in flight and belongs to the squashed path.
  It is still given, and the front end drops it.

No bubble is added. In a cycle with a winning event, ``pn_ireq_ready_p0`` is
also high when S - K <= RING - 1, where K is the number of commits taking
effect in that cycle, whatever its registered part says. The rollback then
leaves room for the corrected block, so a corrected block offered in that cycle
is accepted in it. This holds for every squash-all. A winning event with
S - K = RING (the youngest branch of a full ring survives and nothing commits)
leaves no room, and the wait that follows is a ring-full stall, not a bubble.
This term is low in reset and in the clear sweep.

Flush
~~~~~

``pn_iflush`` in cycle t squashes every branch that does not commit in cycle t.
Commits of cycle t complete, and the next tag allocated is the one after the
last committed branch. The block accepted in cycle t and the block in P1 in
cycle t are killed. Recovery events of cycle t are dropped, and their
corrected chunks with them. Blocks accepted from cycle t + 1 on are looked up
with CPH as it stands after the commits of cycle t, so a flush costs one
cycle. With the ring full, the flush empties it, and the registered part of
``pn_ireq_ready_p0`` is high in cycle t + 1 unless the block is in reset or the
clear sweep.

History by cycle
~~~~~~~~~~~~~~~~

The rules above fix SPH at the end of every cycle t by the first of these that
applies:

1. A flush in cycle t - 1: SPH becomes CPH as it stands at the start of cycle
   t.
2. A flush in cycle t: SPH is of no consequence, because rule 1 applies next.
3. A winning event in cycle t: SPH becomes the history the event names.
4. The block in P1 in cycle t has an indirect branch and is not killed: SPH
   shifts by the chunk of that branch.
5. Otherwise SPH holds.

A block accepted in cycle c is looked up with the value these rules give SPH at
the end of cycle c, which is exactly its checkpoint.

Commit
~~~~~~

Up to two commits a cycle arrive on ``pn_icmt_*`` in program order.
``pn_icmt_ready`` covers both slots. Valid may be
held while ready is low, and a commit transfers in a cycle with both high. A
transferred commit takes effect as follows, and is ignored otherwise:

* slot 0 when its tag is the oldest live tag;
* slot 1 when slot 0 takes effect and its tag is the next live tag.

The target of a commit must equal the actual target of its branch. A commit and
the resolution of the same branch may fall in one cycle, and when that
resolution wins a redirect, CPH shifts in its corrected chunk. When the two do
not fall in one cycle, the resolution comes first.

``pn_icmt_ready`` is high in cycle c when the block is out of reset and the
clear sweep and Q + K <= UQ - 2, where Q is the number of updates in the queue
at the start of cycle c and K the number of commits that took effect in cycle
c - 1. A cycle with ``pn_icmt_valid[0]`` high and ``pn_icmt_ready`` low is a
retire stall cycle, also during the clear sweep.

Training
~~~~~~~~

A commit that takes effect in cycle c is in T1 in cycle c + 1. If CTRL.ENABLE is
1 in that cycle, it makes exactly one update, formed from its prediction record
and the actual target A. The record holds the lookup of the branch as it was
read, whatever ENABLE was: the provider, the alternate, their targets, the
provider's ctr and its indices and tags, and whether the branch was answered
with a hit and with which target. u bits are read when the update is applied.

* A tagged provider Tk with target A counts up, saturating at 3. With another
  target it counts down, and when its ctr is already 0 it takes target A
  instead. The entry is written with its tag, valid set. Its u bit is set when
  the provider's target was A and the alternate's was not (no alternate counts
  as wrong), and cleared when the provider's target was not A and the
  alternate's was. Otherwise u holds.
* With no tagged provider, a valid T0 entry is trained the same way (without a
  u bit), and an invalid T0 entry is written with valid set, ctr 0 and
  target A.
* When the branch was not answered with target A (no hit counts as a miss) and
  the provider is not TNT, an entry is allocated in each of the two shortest
  tables Tj longer than the provider (j >= 1 when the provider is T0 or none)
  whose u bit at the branch's index is 0, or in the one such table when only
  one has u = 0: valid, the branch's tag for Tj, ctr 0, target A, and u 0. When
  every longer table has u = 1 there, those u bits are cleared instead.

Table contents come from the record, not from the tables, so an update writes
back the provider entry as the branch saw it, stepped once. An update writes at
most one entry of each table, and it is applied in one cycle.

Updates enter the update queue at the end of their T1 cycle, slot 0 first. In
every cycle the queue holds an update, the oldest one is applied and leaves at
the end of that cycle, so the n-th update is applied in cycle
max(c_n + 2, a_(n-1) + 1), where c_n is the cycle its commit took effect and
a_(n-1) the cycle the update before it was applied. Its u bits are those left
by every update applied before that cycle. A block accepted in cycle x is
looked up with the tables as left by every update applied in cycles up to and
including x, so a lookup and an update of one entry in one cycle see the
update. This does not depend on the behaviour of the memories when one entry
is read and written in one cycle.

While ENABLE is 0, every branch is answered without a hit and no commit
trains. History, tags, recovery and commits work as usual.

Registers
~~~~~~~~~

The registers sit on an APB3 slave with zero wait states, which behaves as the
Pinite-BPU slave does: ``pn_iapb_pready`` is low during reset and in the first
cycle after it and high in every other cycle, so a transfer whose access phase
falls in that first cycle gets one wait state, and a write completes in the
cycle in which ``pn_iapb_pready`` is high. Addresses are byte addresses,
and every register is 32 bits wide and word aligned. The C header is
``include/pinite_itp_regs.h``.

========  ======  ======  ==========  ============================================
offset    name    access  reset       contents
========  ======  ======  ==========  ============================================
0x000     CTRL    RW      0x00000001  enable
0x008     STATUS  RO      0x00000001  clear sweep and update queue state
0x00C     CONFIG  RO      0x00035489  parameters of the configuration
0x010     NANS    WC      0x00000000  indirect branches answered
0x014     NHIT    WC      0x00000000  indirect branches answered with a hit
0x018     NCMT    WC      0x00000000  commits that took effect
0x01C     NMISP   WC      0x00000000  commits not answered with their target
0x020     NSTALL  WC      0x00000000  retire stall cycles
========  ======  ======  ==========  ============================================

========  ======  ==========  ======  =======  ===============================================
register  bits    field       access  reset    meaning
========  ======  ==========  ======  =======  ===============================================
CTRL      0       ENABLE      RW      1        answer with hits and train when 1
STATUS    0       SWEEP_BUSY  RO      1        clear sweep in progress
STATUS    11:8    UQ_LEVEL    RO      0        updates in the queue
CONFIG    3:0     T0_W        RO      9        parameter T0_W
CONFIG    7:4     TAB_W       RO      8        parameter TAB_W
CONFIG    11:8    NT          RO      4        parameter NT
CONFIG    15:12   RING_W      RO      5        parameter RING_W
CONFIG    19:16   UQ_W        RO      3        parameter UQ_W
NANS      31:0    COUNT       WC      0        responses with ``pn_irsp_slot_valid_p2``
NHIT      31:0    COUNT       WC      0        responses with slot valid and hit
NCMT      31:0    COUNT       WC      0        commits that took effect
NMISP     31:0    COUNT       WC      0        of those, answered without a hit or with
                                               another target than the commit's
NSTALL    31:0    COUNT       WC      0        retire stall cycles
========  ======  ==========  ======  =======  ===============================================

RW is read and write, RO is read only, and WC reads the counter and clears it
on a write of any value. The reset values are those read once the block has
left reset, with STATUS read during the clear sweep. Bits outside these fields
are reserved, read as zero and ignore writes. A write to STATUS or CONFIG is
ignored without error. A transfer to any other offset, or to an address whose
bits 1:0 are not zero, completes with ``pn_iapb_pslverr`` high, writes nothing
and reads zero.

Read data is the value that the register holds in the access cycle. UQ_LEVEL
reads Q as
defined under Commit. A write to CTRL whose access phase is cycle a takes
effect in cycle a + 1. It governs each block in P1 in cycle a + 1 or later and
each commit in T1 in cycle a + 1 or later.

The counters count up and wrap at 2^32. NANS and NHIT count in the response
cycle. NCMT, NMISP and NSTALL count one cycle after the commit cycle (for a
commit, its T1 cycle), which keeps the late commit ports off the counter
adders. A write clears a counter to zero, and an increment that falls in the
cycle of the write is lost.

Reset and the clear sweep
~~~~~~~~~~~~~~~~~~~~~~~~~

``rst_n`` asserts asynchronously. Its release is synchronized inside the block
by two flip-flops, so the block leaves reset at the second rising edge of
``clk`` after ``rst_n`` rises. While in reset every output is low, the readies
included, and no port accepts a transfer.

On leaving reset the block clears every table entry to invalid and every u bit
to 0. The tables are built of memories of at most 128 entries, which are
cleared in parallel, so the sweep takes 2^min(max(T0_W, TAB_W), 7) cycles (128
at the delivered size). During the sweep STATUS.SWEEP_BUSY is 1,
``pn_ireq_ready_p0`` and ``pn_icmt_ready`` are low, and APB is served. Both
readies rise together in the first cycle after the sweep, which is the first
cycle in which STATUS.SWEEP_BUSY reads 0. After reset SPH and CPH are zero, no
tag is live, the update queue is empty and the registers hold their reset
values.

Resolutions, squash-afters and commits presented during reset, during the
sweep or after it with tags that are not live are ignored, so traffic that the
core holds across a reset cannot corrupt the ring while no tag is live. The
core must drop such traffic before the first branch after the reset is
allocated (see Protocol errors). A squash-all presented during the sweep has
no effect. The block has one clock domain and one reset.

Meeting points
~~~~~~~~~~~~~~

Where two requests meet on one entry, tag or register in one cycle, the
outcome is as follows.

=============================================  ==================================================
requests                                       outcome
=============================================  ==================================================
two redirecting resolutions                    the smaller S wins, in either port order (equal
                                               tags on both ports are a protocol error)
a redirect and a squash-after of one tag       the redirect wins
a redirect and a squash-after of other tags    the smaller S wins
squash-all and a redirect of the youngest      the redirect wins, and CPH shifts in the
committing branch                              corrected chunk
squash-all and any other event                 squash-all wins
any event and a flush                          the flush wins
a resolution and the commit of its branch      the resolution is acted on and the commit
                                               takes effect. A winning redirect bypasses its
                                               chunk into CPH.
a winning event and a new request              the request is the corrected block
a winning event and the block in P1            the block in P1 is killed
a flush and a new request                      the request is killed
a lookup and an applied update on one entry    the lookup sees the update
two updates of one entry in successive cycles  applied in queue order, each with its record's
                                               contents and the u bits left by the first
a commit of a tag that is not live, or out of  ignored, and not counted in NCMT
order
a resolution or squash-after of a tag that     ignored
is not live
an allocation and the commit that frees the    none, because a tag freed in cycle c is
same ring entry                                allocated no earlier than the end of c + 1
an APB write and a counter event               the write wins
a winning event with S - K <= RING - 1 and     ready is high in that cycle
the ready register low
=============================================  ==================================================

Protocol errors
~~~~~~~~~~~~~~~

The cases below break the protocol of the core, and the block's behaviour is
undefined in them. Bound assertions in the testbench flag each of them.

* Resolutions of one tag on both ports in one cycle, or a second resolution of
  one branch.
* A winning event with fewer survivors than the commits that take effect in
  its cycle, which would squash a committing branch.
* A commit target that differs from the actual target of a redirecting
  resolution of the same branch.
* A resolution or squash-after before the response of its branch.
* A resolution, squash-after or commit of a branch after the cycle in which
  it was squashed or flushed, or of a branch allocated before a reset. Its tag
  may have been allocated to a younger branch since, which the event would
  then act on.

Targets
~~~~~~~

The block is built to these targets, which ``make targets`` measures:

* Throughput: one block accepted every cycle with no stall over 100,000 blocks,
  an indirect branch in 25% of them, no redirects, two commits a cycle, and a
  mean of 45 cycles from a block's acceptance to the commit of its branch. The
  blocks with an indirect branch are placed independently at random, and each
  branch may commit from a number of cycles after its block's acceptance drawn
  uniformly from 24 to 54. Taken in order, two a cycle, the branches then
  commit 45 cycles after acceptance on average.
* Recovery: zero added bubbles on every redirect (resolution, squash-after and
  squash-all), counted on every one. A flush costs one cycle.
* Retire stalls: under 1% of cycles on the program traces at two commits a
  cycle.
* Accuracy: at least 95% of indirect branches answered with the actual target
  after a 10,000-branch warm-up, on synthetic interpreter traces: a fixed
  bytecode loop of up to 256 opcodes over 16 to 32 handlers, one dispatch jump
  per handler (threaded), and a few call sites whose target follows the last
  dispatch target.

Mispredictions per thousand indirect branches on the program traces are
printed beside a 512-entry last-target table, as information.

Pinite-MDP
----------

Pinite-MDP is a store-set memory-dependence predictor for the load-store unit
of the same core. At dispatch it tells each load which older in-flight store it
must wait for, and each store which older store of its set it follows, so that
loads issue early without memory-order violations. It follows "Memory
Dependence Prediction using Store Sets" (G. Z. Chrysos and J. S. Emer, ISCA-25,
1998): a PC-indexed store set identifier table (SSIT) maps loads and stores to
a store set identifier (SSID), a load waits for the youngest unissued store of
its set, and the stores of a set are chained in order. The rules below are the
block's own, made deterministic so that every answer is exact. The block has
its own ports, registers and reset, and its ports follow the conventions of
the other two blocks.

Cycles, transfers and edges are as in the Pinite-BPU chapter. Where the RTL
and this chapter disagree, the chapter decides.

Parameters
~~~~~~~~~~

These are the parameters of ``pn_mdp``, with the delivered values. Proofs and
models run at a smaller size (SLOTS = 2, SSIT_W = 4, SSID_W = 2, SQ_W = 2).

========  =======  ==========================================================
name      value    meaning
========  =======  ==========================================================
SLOTS     4        memory operations in a dispatch group, in program order
SSIT_W    12       SSIT has 2^SSIT_W entries
SSID_W    7        store set identifier, 2^SSID_W sets
SQ_W      6        the core's store queue has SQ = 2^SQ_W entries
VQ_W      2        the violation queue has VQ = 2^VQ_W entries
========  =======  ==========================================================

``rtl/pn_mdp_params.vh`` derives or fixes these sizes:

========  =======  ==========================================================
name      value    meaning
========  =======  ==========================================================
PC_W      38       PC bits 38:1
ISSUE     2        store-issue ports
STAG_W    7        store tag {wrap, index}, SQ_W + 1
ENTRY_W   8        SSIT entry {valid, SSID}, valid in the top bit
LANES     8        SSIT entries in one table word
WORD_W    64       table word, LANES * ENTRY_W, entry k in bits k*ENTRY_W up
WORDS     512      table words, 2^SSIT_W / LANES
APB_AW    12       APB address
APB_DW    32       APB data
========  =======  ==========================================================

Ports
~~~~~

All ports are synchronous to ``clk``. A field with one entry per slot or issue
port packs entry 1 above entry 0, and slot 0 is the oldest operation of a
group. PCs are carried as bits 38:1 of the byte address.

==========================  ===  ============  ==========================================
port                        dir  width         function
==========================  ===  ============  ==========================================
clk                         in   1             core clock, 400 MHz
rst_n                       in   1             asynchronous reset, active low
pn_mreq_valid_d0            in   1             dispatch group offered
pn_mreq_ready_d0            out  1             dispatch group accepted when valid is high
pn_mreq_slot_valid_d0       in   SLOTS         the slot holds a load or store
pn_mreq_slot_store_d0       in   SLOTS         the slot holds a store (else a load)
pn_mreq_slot_pc_d0          in   SLOTS*PC_W    PC of each slot, bits 38:1
pn_mreq_slot_tag_d0         in   SLOTS*STAG_W  store tag of each store slot
pn_mrsp_valid_d2            out  1             answer to the group accepted two cycles
                                               earlier
pn_mrsp_slot_valid_d2       out  SLOTS         the slot was valid
pn_mrsp_wait_d2             out  SLOTS         the operation must wait for a store
pn_mrsp_tag_d2              out  SLOTS*STAG_W  store tag to wait for
pn_missue_valid             in   ISSUE         store issue on port 1, port 0
pn_missue_tag               in   ISSUE*STAG_W  tag of each issued store
pn_msquash_valid            in   1             squash of stores from a tag on
pn_msquash_tag              in   STAG_W        F, the oldest squashed store
pn_mflush                   in   1             flush of every store
pn_mvio_valid               in   1             memory-order violation offered
pn_mvio_ready               out  1             violation accepted when valid is high
pn_mvio_load_pc             in   PC_W          PC of the load that read too early
pn_mvio_store_pc            in   PC_W          PC of the store it should have waited for
pn_mapb_psel                in   1             APB3 select
pn_mapb_penable             in   1             APB3 enable
pn_mapb_pwrite              in   1             APB3 write
pn_mapb_paddr               in   APB_AW        APB3 byte address
pn_mapb_pwdata              in   APB_DW        APB3 write data
pn_mapb_prdata              out  APB_DW        APB3 read data
pn_mapb_pready              out  1             APB3 ready
pn_mapb_pslverr             out  1             APB3 error
==========================  ===  ============  ==========================================

Every output comes straight from a register. Inputs may arrive as late as 30%
of the cycle after the clock edge, and outputs are due by 70% of the cycle.

Table index and store sets
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every load and store reads SSIT at the index of its PC. The index is the XOR of
the SSIT_W-bit fields of PC[38:1], cut from bit 1 upwards with the last field
zero-extended. At the delivered size::

  index = PC[12:1] ^ PC[24:13] ^ PC[36:25] ^ {10'b0, PC[38:37]}

The entry sits in word index[SSIT_W-1:3], lane index[2:0]. An entry is
{valid, SSID}. An operation whose entry is valid belongs to the store set
SSID, and an operation whose entry is invalid belongs to no set.

A new store set gets the SSID formed from the load PC by the same fold to
SSID_W bits::

  new_ssid = PC[7:1] ^ PC[14:8] ^ PC[21:15] ^ PC[28:22] ^ PC[35:29] ^ {4'b0, PC[38:36]}

An operation is looked up as belonging to no set, whatever its entry, when its
group is accepted in a cycle in which CTRL.ENABLE is 0 or a sweep writes the
table (see The clear sweeps).

Dispatch and answer
~~~~~~~~~~~~~~~~~~~

A dispatch group carries up to SLOTS memory operations in program order, slot 0
oldest. Any pattern of valid slots is allowed, and a group with no valid slot
is accepted and answered like any other. Each store slot carries its store
tag. ``pn_mreq_ready_d0`` is high in every cycle after reset (see Reset), so a
group is accepted in every cycle in which valid is high.

A group accepted in cycle c is answered in cycle c + 2 with
``pn_mrsp_valid_d2`` high, unless it is killed by a squash or flush in cycle
c + 1 or by a reset. The answer has no ready. For each valid slot,
``pn_mrsp_slot_valid_d2`` is high, and ``pn_mrsp_wait_d2`` and
``pn_mrsp_tag_d2`` name the store the operation must wait for, or no store.
Every field of a slot that is not valid, the tag of a slot that does not wait
and every field in a cycle without an answer are zero.

The answer of an operation with a set X is the youngest store that is older
than the operation, belongs to X and has not issued, found as follows:

#. If a store slot before it in its own group belongs to X, the answer is the
   last such slot (the nearest older one).
#. Otherwise, if the tracker holds stores of X at the start of cycle c + 1 that
   do not issue in cycle c + 1, the answer is the youngest of them.
#. Otherwise the operation does not wait.

An operation with no set does not wait. Loads and stores are answered by the
same rule, so each store of a set waits for the previous store of the set.

Store tracker
~~~~~~~~~~~~~

The tracker holds the stores dispatched since the last reset or flush that
have been answered or are being answered, and that have not issued or been
squashed. Each store is held with the set it was looked up with, or with no
set, in which case it is never named in an answer. The stores of a group
accepted in cycle c enter the tracker at the end of cycle c + 1 unless the group
is killed. Program order among tracked stores is the order of their tags: the
store with tag T2 is younger than the one with T1 when (T2 - T1) mod 2^STAG_W
is below SQ.

The tail is the tag of the youngest store that has entered the tracker since
the last reset or flush and has not been squashed. A squash sets the tail to
F - 1. After a reset or flush the tail is unset until a store enters or a
squash arrives. A squash while the tail is unset removes nothing, because the
tracker is then empty.

Store issue. In each cycle up to ISSUE stores issue on ``pn_missue_*``, which
means that their address and data are available to loads. An issued store
leaves the tracker at the end of the cycle. An issue whose tag is not tracked is
ignored, so traffic held across a reset cannot corrupt the tracker. The search
of rule 2 above leaves out the stores that issue in its own cycle, c + 1, so
an answer never names a store that issued before the answer's cycle. A store
that issues in the answer's cycle, c + 2, can be named, and the core must
count that wait as met from its own issue broadcast.

Squash. A squash in cycle t names F, the oldest squashed store. The tracked
stores from F to the tail leave the tracker at the end of t, and the tail
becomes F - 1. The squashed count is (tail + 1 - F) mod 2^STAG_W, which must
be at most SQ, so F = tail + 1 squashes nothing. A squash in cycle t kills the
group in D1 (accepted in t - 1), which gets no answer and puts no store in the
tracker. The core must only squash from an operation that has executed, so a
squash in cycle t is older than every operation accepted in cycle t - 1, and
F is at most the first store tag of that group. The group accepted in cycle
t belongs to the new path and is looked up in cycle t + 1 with the tracker
after the squash. The first store dispatched after a squash takes the tag F.

Flush. A flush in cycle t empties the tracker at the end of t, unsets the tail
and kills the group accepted in t - 1. The group accepted in t is on the new
path. The first store after a flush may take any tag.

Store tags are consecutive in program order, across groups, because the core
allocates its store queue in order. A store holds its tag from dispatch until
the core frees its store-queue entry, which the core does in program order,
so a store that issued early still counts towards the SQ stores in flight.
The answer due in the cycle of a squash or flush is still given, and the core
drops the answers of the operations it squashes. Because every answer names an older store
and a squash removes a suffix of program order, an operation that survives a
squash names only a store that survives it.

The core's duties
~~~~~~~~~~~~~~~~~

The block only predicts. The core holds each operation that waits until the
named store issues, and it must honour the waits of stores too, because a load
that waits for the youngest store of its set relies on the older stores of
the set having issued first. Every wait names an older store that is tracked,
so the waits point backwards in program order and cannot form a cycle, and the
oldest waiting operation can always proceed once its store issues. The core
detects the violations that remain and reports them on ``pn_mvio_*``. A store
must not issue before its answer's cycle, because the tracker takes it only at
the end of its D1 cycle.

Training
~~~~~~~~

A violation names the PC L of a load that read memory before an older store to
an overlapping address wrote it, and the PC S of that store. Violations are
accepted on a valid/ready port. ``pn_mvio_ready`` is a register, high in cycle
t when the queue held fewer than VQ violations at the end of cycle t - 1 (and
low in reset and in the first cycle after it). A violation accepted in a cycle
in which CTRL.ENABLE is 0 is dropped. The others enter the violation queue in
order and are trained one at a time in arrival order.

For each violation, let eL and eS be the entries at the indices of L and S as
left by every earlier violation and sweep. Then:

* neither is valid: both become {1, new_ssid(L)};
* only one is valid: the other becomes a copy of it;
* both are valid with different SSIDs: the one with the larger SSID takes the
  smaller SSID, and only that entry changes;
* both are valid with the same SSID: nothing changes.

When L and S have the same index the entry is handled once, as eL.

Schedule. Violation v starts training in the first cycle s_v at or after
a_v + 1 (a_v is its acceptance cycle) in which v is the oldest queued
violation, the previous violation started in s_v - 2 or earlier, and no sweep
is pending or running. It leaves the queue at the end of s_v and occupies the
training pipeline in cycles s_v to s_v + 4, so back-to-back violations are
taken one every two cycles. Its table writes are made in cycle s_v + 3 (the
word of the first changed entry, the load's when both change) and, when a
second word changes, in cycle s_v + 4.

Each write goes to every copy of the table. It carries the whole new word, as
left by every earlier write with this violation's changes applied, and a mask
of the changed entries. The testbench observes the writes on the table write
interface of the microarchitecture note and checks word, mask and data.

Visibility. A group accepted in cycle c is looked up with every table write made
in cycle c or earlier and with none made later, whatever the memory returns for
a word written in the cycle of the read.

The clear sweeps
~~~~~~~~~~~~~~~~

A sweep writes every word of the table to zero, one word a cycle in word
order, so it takes WORDS cycles (512). A sweep is requested in these cycles:

* after reset, with its first write in cycle 0 (see Reset);
* in cycle a + 1, by a write of CTRL with CLEAR set whose access phase is
  cycle a;
* in cycle b + 2^N when CLEAR_LOG2 holds N > 0, where b is the later of the
  last write cycle of the last sweep and the access cycle of the last write of
  CLEAR_LOG2.

A request in a cycle in which a sweep is already pending or running is
dropped, and so is an interval request in the access cycle of a CLEAR_LOG2
write. A request in cycle r makes the sweep pending from cycle r + 1. The
sweep starts in the first cycle p at or after r + 1 in which no violation
occupies the training pipeline, and its writes are made in cycles p + 1 to
p + WORDS. A pending sweep holds back every violation that has not started, so
the violation in training finishes its writes first and queued ones wait until
the sweep ends. STATUS.SWEEP_BUSY is 1 while a sweep is pending or running.

Groups accepted in a cycle in which a sweep writes are looked up as belonging
to no set, so no answer depends on a partly cleared table. Their stores are
tracked with no set. Answers, tracking, issues, squashes and the violation
port go on as usual during a sweep.

Enable
~~~~~~

While CTRL.ENABLE is 0, every operation is looked up as belonging to no set,
so every answer is no wait and every store is tracked with no set (a store
that never waited must not head a chain once ENABLE returns to 1), and
violations are accepted and dropped. Tracking, issues, squashes and sweeps go
on. A CTRL write whose access phase is cycle a takes effect in cycle a + 1, so
it governs groups and violations accepted in cycle a + 1 or later.

Registers
~~~~~~~~~

The registers sit on an APB3 slave with zero wait states, which behaves as the
slaves of the other blocks do: ``pn_mapb_pready`` is low during reset and in
the first cycle after it and high in every other cycle, so a transfer whose
access phase falls in that first cycle gets one wait state, and a write
completes in the cycle in which ``pn_mapb_pready`` is high. Addresses are byte
addresses, and every register is 32 bits wide and word aligned. The C header
is ``include/pinite_mdp_regs.h``. The access cycle of a transfer is the cycle
in which it completes (``pn_mapb_penable`` and ``pn_mapb_pready`` high).
``pn_mapb_prdata`` is zero except in the access cycle of a read that
completes without error, and ``pn_mapb_pslverr`` is high only in the access
cycle of a failing transfer.

========  ===========  ======  ==========  ============================================
offset    name         access  reset       contents
========  ===========  ======  ==========  ============================================
0x000     CTRL         RW      0x00000001  enable and clear
0x004     CLEAR_LOG2   RW      0x00000014  periodic clear interval
0x008     STATUS       RO      0x00000001  sweep and violation queue state
0x00C     CONFIG       RO      0x000C2764  parameters of the configuration
0x010     NLOAD        WC      0x00000000  loads answered
0x014     NSTORE       WC      0x00000000  stores answered
0x018     NLOAD_WAIT   WC      0x00000000  loads answered with a wait
0x01C     NSTORE_WAIT  WC      0x00000000  stores answered with a wait
0x020     NVIOL        WC      0x00000000  violations accepted
0x024     NVSTALL      WC      0x00000000  violation stall cycles
0x028     NSWEEP       WC      0x00000000  sweeps
========  ===========  ======  ==========  ============================================

===========  ======  ============  ======  =======  ===============================================
register     bits    field         access  reset    meaning
===========  ======  ============  ======  =======  ===============================================
CTRL         0       ENABLE        RW      1        predict and train when 1
CTRL         1       CLEAR         W       0        a write of 1 requests a sweep, reads 0
CLEAR_LOG2   4:0     N             RW      20       periodic sweep every 2^N cycles, 0 for none
STATUS       0       SWEEP_BUSY    RO      1        a sweep is pending or running
STATUS       10:8    VQ_LEVEL      RO      0        violations in the queue
CONFIG       3:0     SLOTS         RO      4        parameter SLOTS
CONFIG       7:4     SQ_W          RO      6        parameter SQ_W
CONFIG       11:8    SSID_W        RO      7        parameter SSID_W
CONFIG       15:12   VQ_W          RO      2        parameter VQ_W
CONFIG       20:16   SSIT_W        RO      12       parameter SSIT_W
NLOAD        31:0    COUNT         WC      0        answered slots holding a load
NSTORE       31:0    COUNT         WC      0        answered slots holding a store
NLOAD_WAIT   31:0    COUNT         WC      0        answered loads with ``pn_mrsp_wait_d2``
NSTORE_WAIT  31:0    COUNT         WC      0        answered stores with ``pn_mrsp_wait_d2``
NVIOL        31:0    COUNT         WC      0        violations accepted, dropped ones included
NVSTALL      31:0    COUNT         WC      0        cycles with ``pn_mvio_valid`` high and
                                                    ``pn_mvio_ready`` low
NSWEEP       31:0    COUNT         WC      0        sweeps, the one after reset included
===========  ======  ============  ======  =======  ===============================================

RW is read and write, RO is read only, W is write only, and WC reads the
counter and clears it on a write of any value. The reset values are those of
the registers as reset, with STATUS read during the sweep after reset. Bits
outside these fields are reserved, read as zero and ignore writes. A write to
STATUS or CONFIG is ignored without error. A transfer to any other offset, or
to an address whose bits 1:0 are not zero, completes with
``pn_mapb_pslverr`` high, writes nothing and reads zero.

A write of N to CLEAR_LOG2 stores 0 when N is 0, 10 when N is 1 to 10, 30 when
N is 30 or 31, and N otherwise, so that sweeps cannot run back to back. Read
data is the value that the register holds in the access cycle. VQ_LEVEL reads
the violations queued at the start of the access cycle.

The counters count up and wrap at 2^32. NLOAD, NSTORE, NLOAD_WAIT and
NSTORE_WAIT count in the answer cycle, by up to SLOTS a cycle. NVIOL and
NVSTALL count in the cycle of the transfer or the stall, and NSWEEP in the
cycle of the first write of a sweep. No counter counts before cycle 0, so no
register changes in the first cycle after reset. A write clears a counter to zero, and an
increment that falls in the cycle of the write is lost.

Reset
~~~~~

``rst_n`` asserts asynchronously. Its release is synchronized inside the block
by two flip-flops, so the block leaves reset at the second rising edge of
``clk`` after ``rst_n`` rises. While in reset every output is low, the readies
included, and no port accepts a transfer. In the first cycle after leaving
reset the readies are still low, while issues, squashes and flushes, which
have no ready, are already taken. Cycle 0 is the next cycle, in which
``pn_mreq_ready_d0``, ``pn_mvio_ready`` and ``pn_mapb_pready`` rise.

The sweep after reset writes words 0 to WORDS - 1 in cycles 0 to WORDS - 1, so
groups accepted in those cycles are looked up with no set. After reset the
tracker is empty, the tail is unset, the violation queue is empty and the
registers hold their reset values.

A reset of the block alone loses every group accepted and not yet answered,
and every queued violation. The core must take every operation still waiting
for its answer when ``pn_mreq_ready_d0`` falls as answered with no wait, which
is safe because the core detects violations. Stores dispatched before the reset
are not tracked after it, so their issues are ignored. A squash after the reset
removes every tracked store from F to the tail, whether or not F names a
tracked store, because every store dispatched after the reset is younger than
a store dispatched before it. The block has one clock domain and one reset.

Meeting points
~~~~~~~~~~~~~~

Where two requests meet on one tracker entry, table word or register in one
cycle, the outcome is as follows.

=============================================  ==================================================
requests                                       outcome
=============================================  ==================================================
an issue and the D1 search of the same cycle   the search leaves the issued store out
an issue in the answer cycle of an operation   the answer can name the store, and the wait
that waits for that store                      counts as met
issues of one tag on both ports                the store leaves once
an issue and a squash of one store             the store leaves once
a squash and a flush                           the flush wins and the tail is unset
a squash or flush and the group in D1          the group is killed
a squash or flush and a new group              the group is on the new path and sees the
                                               tracker after the squash or flush
a squash and an issue of a store it does not   both take effect
cover
a table write and a lookup of that word by a   the lookup sees the write
group accepted in the same cycle
a table write and a lookup by a group          the lookup does not see the write
accepted one cycle earlier
two violations on one entry                    the later one sees the writes of the earlier
a violation with L and S at the same index     the entry is handled once, as eL
a sweep request and a violation in training    the violation finishes its writes first
a sweep request in cycle r and queued          those that have not started by cycle r start
violations                                     after the sweep, and one that starts in r
                                               finishes its writes first
a sweep request while a sweep is pending or    dropped
running
a CLEAR_LOG2 write and an interval request     the write wins, and the interval restarts from
                                               the write
a CTRL write and a group or violation          the group or violation uses the old ENABLE
accepted in its access cycle
an APB write and a counter event               the write wins
=============================================  ==================================================

Protocol errors
~~~~~~~~~~~~~~~

The cases below break the protocol of the core, and the block's behaviour is
undefined in them. Bound assertions in the testbench flag each of them.

* A store tag that is not the previous store's tag plus one modulo
  2^STAG_W, other than the first store after reset or a flush. After a squash
  the next store must take the tag F.
* A store entering the tracker at an index whose entry still holds a tracked
  store, which means more than SQ stores in flight.
* A squash with a squashed count above SQ, or with F above the first store tag
  of the group accepted in the previous cycle (F must be older than every
  operation of that group).
* An issue of a store before its answer cycle, or after the cycle in which it
  issued, was squashed or flushed. Its tag may have been given to a younger
  store since, which the issue would then remove.

Targets
~~~~~~~

The block is built to these targets, which ``make targets`` measures:

* Throughput: one dispatch group accepted every cycle after the reset sweep,
  with no refused cycle, over 100,000 groups of one to four memory operations
  (2.5 on average, 35% stores), with store issues after random delays,
  squashes, flushes and violations in the stream. Every group that is not
  killed is answered two cycles after acceptance.
* Violation intake: one violation taken every two cycles, sustained, measured
  with back-to-back violations.
* Accuracy: at most one memory-order violation per 1,000 loads after a
  10,000-load warm-up, on the synthetic dependence traces run through the
  back-end model with random address and data delays.

Violations per 1,000 loads and the share of loads told to wait for a store
they do not overlap are printed on the synthetic and program traces, beside
never waiting and waiting for every older store, as information.
