Pinite-BPU microarchitecture
============================

The block is seven units under the top ``pn_bpu``, one clock and one reset.
The ports and the algorithm are specified in the interface specification; this
note covers how the units share the work and the signals between them. Every
signal between units is named after the unit that drives it (``pn_<unit>_``) and
carries the stage in which it is valid.

Units
-----

============  ==============================================================
module        owns
============  ==============================================================
pn_bpu        top, reset synchronizer instance, wiring only
pn_req        request port, row hash, P1 and P2 registers, response, ready
pn_wgt        32 banks of 4 sub-banks, prediction reads, training lanes,
              forwarding, clear sweep
pn_sum        SR and SG, y and d of both slots, the four candidate vectors,
              the restore mux
pn_trk        ring of RING entries in two banks by tag parity, head and tail,
              per-entry row, y, d; checkpoint and prediction-weight RAMs
pn_rcv        resolution and squash-after ports, winner select, kill and
              restore controls, flush
pn_trn        commit port, T0/T1 pipeline, R, G and path, training decision,
              update queue, op streams to the lanes
pn_csr        APB3 slave, CTRL, THETA, STATUS, CONFIG and counters
============  ==============================================================

Shared modules: ``pn_rst_sync`` (two-flop reset synchronizer with asynchronous
assertion), ``pn_ram_sp`` (single-port RAM wrapper, one weight sub-bank) and
``pn_ram_1r1w`` (one-read one-write RAM wrapper, ring RAMs). The wrappers hold a
behavioral array by default and the ASAP7 macros (``fakeram_512x8`` with the top
address bit tied low, ``fakeregfile_32x46`` tiles) under the define
``PN_ASAP7``. Both RAMs register their address at the clock edge and return read
data after it, in the next cycle.

Every module takes the parameters ``H``, ``LOG2N``, ``RING_W`` and ``UQ_W`` and
includes ``pn_params.vh`` for the derived sizes. ``pn_bpu``, ``pn_wgt`` and
``pn_wgt_lane`` also take ``LANE_W``, and a lane holds LANE = 2^LANE_W weights. Vectors of per-slot, per-bank
or per-SR-element fields are flattened with element k at ``[k*W +: W]``. SR
vectors hold SR[k] for k = 1..H at ``[(k-1)*SUM_W +: SUM_W]``. A checkpoint is
``{hist[H-1:0], sr[SR_W-1:0]}`` with hist bit 0 the most recent direction.

Pipeline
--------

=====  ===============================================================
stage  work
=====  ===============================================================
P0     request accepted; rows hashed; sub-banks chosen; RAM addresses
       driven (macros sample at the end of P0)
P1     weights arrive, forwarding applied; y, d and candidates formed;
       SR, SG, tags and ring flops update at the end of P1; response
       registers load
P2     response driven; checkpoints and prediction weights written into
       the ring RAMs
T0     commit accepted; head advances; prediction-weight RAM addressed
T1     ring data arrives; R, G, path advance; training decided; updates
       pushed; R and G next values drive the flush restore
=====  ===============================================================

Recovery: in the redirect cycle t, ``pn_rcv`` selects the winner from the
resolution inputs and the ring's direction flops, and ``pn_trk`` drives the
checkpoint RAM address with it. In t+1 the RAM output is the SR and SG base of
the block in P1. A flush in t sets ``pn_rcv_flush_load_p1`` in t+1, and SR and
SG load ``pn_trn_r_next`` and ``pn_trn_g_next`` at the end of t+1.

Inter-unit signals
------------------

Request pipeline (pn_req):

=========================  =====  ======  ==========================================
signal                     width  to      meaning
=========================  =====  ======  ==========================================
pn_req_fire_p0             1      trk     block accepted this cycle
pn_req_rvalid_p0           2      wgt     slot s reads the table this cycle (only
                                          for an accepted block)
pn_req_row_p0              2*L    wgt     rows of slot 1, slot 0 (slot 1 after the
                                          sub-bank rule)
pn_req_valid_p1            1      sum,    block in P1, before the kill
                                  trk
pn_req_svalid_p1           2      sum     slot valid bits of the block in P1
pn_req_row_p1              2*L    trk     rows of the block in P1
=========================  =====  ======  ==========================================

Weight store (pn_wgt):

=========================  ============  ======  ==========================================
signal                     width         to      meaning
=========================  ============  ======  ==========================================
pn_wgt_w_p1                2*ROWW_W      sum,    weights of banks 0..H for slot 1, slot 0,
                                         trk     as the request sees them
pn_wgt_sweep               1             req,    clear sweep in progress
                                         trn,
                                         csr
pn_wgt_op_take             2*BANKS       trn     lane j takes op k of its op stage this
                                                 cycle (bit 2j+k); take 1 implies take 0
pn_wgt_wait_q              BANKS*UQ      trn     bit j*UQ+q: a lane-j entry that waits for
                                                 its old value holds deferred ops, the
                                                 oldest from queue entry q (from registers)
pn_wgt_take_now            2*BANKS       (obs)   the op taken as bit 2j+k took effect at
                                                 once, on a held weight
pn_wgt_take_slot           2*BANKS*      (obs)   lane entry that the op joined (deferred)
                                                 or stepped (at once)
                           LANE_W
pn_wgt_arrive              BANKS*LANE    (obs)   bit j*LANE+e: the old value of entry e of
                                                 lane j arrived; every op deferred into it
                                                 takes effect this cycle
=========================  ============  ======  ==========================================

Partial-sum engine (pn_sum):

=========================  ========  ======  ==========================================
signal                     width     to      meaning
=========================  ========  ======  ==========================================
pn_sum_live_p1             2         req,    slot answered (slot 1: valid and slot 0
                                     trk     not taken); zero when P1 is empty
pn_sum_dir_p1              2         req,    predicted direction d
                                     trk
pn_sum_y_p1                2*SUM_W   req,    y of each slot
                                     trk
pn_sum_hist_p1             H         req     SG before the block
pn_sum_alt_p1              2*CKPT_W  trk     checkpoint after slot s with d flipped
pn_sum_sel_p1              2*CKPT_W  trk     state after slot s with d kept
pn_sum_sr_q                SR_W      (obs)   SR register
pn_sum_hist_q              H         (obs)   SG register
=========================  ========  ======  ==========================================

Branch tracker (pn_trk):

=========================  ========  ======  ==========================================
signal                     width     to      meaning
=========================  ========  ======  ==========================================
pn_trk_tag_p1              2*TAG_W   req     tags of slot 1, slot 0 of the block in P1
pn_trk_room_q              1         req     registered: the ring holds two more
                                             branches beyond those accepted
pn_trk_head_q              PTR_W     rcv     oldest live branch
pn_trk_occ_q               PTR_W     rcv     live branches, 0..RING
pn_trk_dir_q               RING      rcv     predicted direction per entry
pn_trk_ckpt_p1             CKPT_W    sum     checkpoint read for last cycle's redirect
pn_trk_cmt_row_t1          2*L       trn     rows of the commits in T1
pn_trk_cmt_y_t1            2*SUM_W   trn     y of the commits in T1
pn_trk_cmt_dir_t1          2         trn     d of the commits in T1
pn_trk_cmt_pwgt_t1         2*PWGT_W  trn     prediction weights (banks 1..H) of the
                                             commits in T1
=========================  ========  ======  ==========================================

Recovery (pn_rcv):

==========================  =====  ======  ==========================================
signal                      width  to      meaning
==========================  =====  ======  ==========================================
pn_rcv_redirect             1      trk     a redirect wins this cycle (no flush)
pn_rcv_redirect_tag         TAG_W  trk     the winner w
pn_rcv_redirect_keep        1      trk     the winner is a squash-after (the ring
                                           picks the kept or flipped state by the
                                           entry's redirected flag)
pn_rcv_room                 1      req     redirect this cycle and the winner's age
                                           is at most RING - 3
pn_rcv_flush                1      trk     flush this cycle (empty the ring after
                                           this cycle's commits)
pn_rcv_kill_p1              1      req,    kill the block in P1 this cycle
                                   sum,
                                   trk
pn_rcv_restore_p1           1      sum     registered: the P1 base is pn_trk_ckpt_p1
pn_rcv_flush_load_p1        1      sum     registered: SR and SG load R and G next
                                           values at the end of this cycle
==========================  =====  ======  ==========================================

Training (pn_trn):

=========================  ============  ======  ==========================================
signal                     width         to      meaning
=========================  ============  ======  ==========================================
pn_trn_cmt_fire_t0         2             trk     commit slots accepted this cycle
pn_trn_r_next              SR_W          sum     R after this cycle's T1 commits
pn_trn_g_next              H             sum     G after this cycle's T1 commits
pn_trn_r_q                 SR_W          (obs)   R register
pn_trn_op_valid_q          2*BANKS       wgt     op stage of lane j holds op k (bit 2j+k);
                                                 op 1 valid implies op 0 valid
pn_trn_op_row_q            2*BANKS*L     wgt     row of op k of lane j
pn_trn_op_inc_q            2*BANKS       wgt     1 = +1, 0 = -1
pn_trn_op_entry_q          2*BANKS*UQ_W  wgt     queue entry of op k of lane j
pn_trn_uq_level            UQ_W+1        csr     entries in use
pn_trn_ev_cmt              2             csr     commits accepted this cycle (count)
pn_trn_ev_misp             2             csr     mispredicted commits in T1 (count)
pn_trn_ev_stall            1             csr     retire stall this cycle
=========================  ============  ======  ==========================================

Registers (pn_csr): ``pn_csr_enable`` (to sum and trn) and ``pn_csr_theta``
(THETA_W bits, to trn).

Take-effect report
------------------

The report is specified so that the testbench can rebuild, with a bound
monitor on ``pn_wgt``, the cycle in which each op takes effect. Update entry q
holds the n-th update pushed since reset, for n mod UQ = q. An op of lane j
takes effect in one of two ways:

* at once, in the cycle its lane takes it (``pn_wgt_op_take`` and
  ``pn_wgt_take_now`` both set), when the lane holds the weight;
* deferred, when the lane does not hold the weight yet. The op joins lane
  entry ``pn_wgt_take_slot`` in the cycle it is taken, and takes effect in the
  first cycle, from that one on, in which ``pn_wgt_arrive`` is set for that
  entry. Every op deferred into an entry takes effect in that cycle.

The queue entry of a taken op is ``pn_trn_op_entry_q`` of its op stage slot in
the same cycle. The visibility rule of the interface specification is stated
against the cycle in which an op takes effect: a block accepted in cycle c sees
every op that took effect in cycles up to c - 1.

Op stage and freeing
--------------------

``pn_trn`` keeps a column of the update queue for every lane and, in front of
each lane, an op stage of two registers. The stage holds the two oldest ops of
the column that the lane has not taken (op 0 older). A lane takes op 0, or op 0
and op 1, in a cycle (``pn_wgt_op_take``). At the edge the taken ops leave the
stage and the stage refills in column order from the kept op 1 and the next
two column entries. An update pushed at the end of its T1 cycle reaches the
stage one cycle later, so a lane can take its op two cycles after T1. The lane
sees only registers on the op side, so no path runs from the column read mux
through the lane.

Per lane, the take pointer counts the ops the lane has taken. An op taken on a
held weight takes effect at once. A deferred op waits in a lane entry until its
old value arrives, and a waiting entry records the queue entry of its oldest
op. Ops of one lane are taken in queue order and entries are freed in queue
order, so a waiting entry never holds an op older than the oldest entry in use
(f). Entry f is complete when every lane has taken its op from f and no lane
entry waits with its oldest op from f (``pn_wgt_wait_q``). The wait bits come
straight from the entries' own registers, so a bit is set in the cycle after
the take that defers an op, and an entry with count 0 (a cover fill) sets
none. Entry f + 1 is
complete when, in addition, every lane has taken its op from f + 1 and no lane
entry waits with its oldest op from f + 1. Up to two complete entries are freed
a cycle, one cycle after their last op took effect, as before.

Weight store
------------

Prediction reads own their sub-banks: a block reads one sub-bank per slot in
every bank, always two different ones. Each bank has a training lane, a
write-back buffer of LANE weights, each entry holding one row of the bank. Rows
in a lane are distinct. An entry is free when it is invalid, or when it holds a
value that matches the sub-bank (clean).

=========  ========  ==============================================
field      bits      meaning
=========  ========  ==============================================
valid      1         entry holds a row
known      1         the value is held (else the entry waits)
dirty      1         held value differs from the sub-bank
row        LOG2N     row of the weight
value      8         held value
sign       1         sign of the deferred ops of a waiting entry
count      UQ_W + 1  deferred ops of a waiting entry
first      UQ_W      queue entry of the oldest deferred op
arrive     1         old value is on the sub-bank output
recent     1         replacement bit
=========  ========  ==============================================

Ops. A lane looks at op 0 and op 1 of its stage and compares their rows with
every entry. Op 1 is taken only with op 0, and:

* an op on a held weight applies at once as a saturating step, whatever its
  sign. Two ops on one held weight in one cycle step twice, op 0 first;
* an op on a waiting weight of the same sign is deferred into it (count + 1).
  An op of the other sign is not taken and waits in the stage;
* an op on a row the lane does not hold allocates a free entry, which waits
  with count 1 and first set to the op's queue entry. An op 1 on the same row
  and of the same sign joins that entry (count 2); of the other sign it waits.
  With no free entry the op waits;
* a waiting entry with count 0 (a cover fill, below) takes the sign and first
  of the first op deferred into it. When op 0 and op 1 both go to such an
  entry, op 1 compares its sign with op 0's and waits when they differ.

Two allocations in one cycle need two different free entries. Op 1's victim
excludes every entry that op 0 matches or allocates, and when op 0 can only
replace the clean entry that op 1 matches, op 1 is not taken. A cover fill
allocates only in a cycle in which no op allocates.

Arithmetic is shared: the lane has two step units and four settle units. Step
unit 0 takes the held value that op 0 matches (one-hot select) and step unit 1
takes either the output of step unit 0 (both ops on one weight) or the held
value that op 1 matches. Settle unit b takes the read data of sub-bank b and
the sign and count, with this cycle's deferred ops added, of the one entry whose
old value arrives on b. At most one value arrives on a sub-bank in a cycle,
because rows in a lane are distinct and a sub-bank returns one row. The settle
unit clamps old +/- count to -128..+127, which equals count saturating steps of
one sign.

Old values. A waiting entry whose read is not already in flight (arrive clear)
gets its old value either from a prediction read of its row in the same cycle
(it rides the read), or from a lane read on an idle sub-bank. The want of the
next cycle passes over an entry that rides a read in this cycle, and only an
entry that is still waiting settles and reports its arrival, so every waiting
entry receives exactly one value. An entry allocated on the row of a prediction read of the same
cycle rides that read. The value arrives on the sub-bank output in the next
cycle (arrive), the entry becomes known and dirty when its value changed, and
its deferred ops take effect in that cycle.

Sub-bank access. Each sub-bank has a want register naming the lane's next
access on it, as a one-hot entry and a write flag, with the entry's row as the
address: a read for a waiting entry ahead of a write-back of a dirty
entry. The want is served on a sub-bank that no prediction read uses, or in
place of a prediction read of the same row for a write-back (the read is served
from the lane), or on a sub-bank whose prediction read is of the row the lane
holds as that sub-bank's cover (the read is served from the lane). A lane may
use every sub-bank that no prediction read uses in a cycle. A write-back makes
the entry clean unless an op changes its value in the same cycle; it keeps the
value and serves reads until it is replaced.

Forwarding. A prediction read of a held row is served from the lane with the
value at the start of the cycle. The P1 select is one-hot among the four
sub-bank outputs and the forwarded register, so P1 is one AND-OR level after the
macros.

Cover fill. A lane access blocked by prediction reads of a row that has no
valid entry in the lane loads that row into a free entry from the read itself
(count 0). Once held, the row becomes the sub-bank's cover, and its next
prediction read is served from the lane and frees the sub-bank. A cover counts
only while its entry still holds the row with its value, which is checked from
registers in every cycle.

Replacement. Two victim candidates are chosen from registers in every cycle:
the first free entry from a rotating pointer up, preferring entries not
recently used, and the last free entry before the pointer (or the first from
the pointer when that is the first candidate). Op 0, or a lone allocating op,
takes the first candidate and op 1 the second. A free entry that holds an op's
row is passed over. The recent bits clear when an allocation by op 0 or a fill
finds every free entry recent. A cover is dropped when its entry is given
another row.

Clear sweep. The sweep writes zero to every sub-bank row, all sub-banks in
parallel, and the lanes take no op and issue no access while it runs. Lanes
are empty when it starts, because it follows reset.

Lane size. LANE_W = 3, eight entries a lane, is the smallest size that keeps
every target of ``make targets``. Two entries keep retire stalls under 1% on
every program trace at two commits a cycle, but only eight keep the
throughput trace free of refused cycles.
``make lane_sweep`` measured it over every program and threshold trace in full
and a stress trace in which every commit trains, and ``make synth`` gave the
cells (see the workload note, Lane size, for the table).

Lane back-pressure reaches the request port only through the chain full update
queue, then low commit ready, then a full ring. The chain ends because a full
ring stops requests and frees every sub-bank for the lanes.

Ring
----

Head and tail are RING_W + 1 bits; the tag is the low RING_W bits. Entry t lives
in parity bank t[0] at index t >> 1, so the two branches of a block and the two
commits of a cycle always use different banks. Each bank has three 1R1W RAMs of
RING/2 words: the flipped checkpoint (CKPT_W bits), the kept-direction state
(CKPT_W bits, read by squash-after) and the prediction weights (PWGT_W bits).
Row, y and d sit in flops, with a redirected flag per entry. The flag is cleared
at allocation and set when a misprediction of the entry wins a redirect. A
squash-after of an entry reads both checkpoint RAMs and takes the flipped state
when the flag is set, because the surviving path then carries the opposite
direction.
