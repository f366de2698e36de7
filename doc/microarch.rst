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
includes ``pn_params.vh`` for the derived sizes. Vectors of per-slot, per-bank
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

=========================  =========  ======  ==========================================
signal                     width      to      meaning
=========================  =========  ======  ==========================================
pn_wgt_w_p1                2*ROWW_W   sum,    weights of banks 0..H for slot 1, slot 0,
                                      trk     as the request sees them
pn_wgt_sweep               1          req,    clear sweep in progress
                                      trn,
                                      csr
pn_wgt_op_take             2*BANKS    trn     lane j takes op k this cycle (bit 2j+k)
pn_wgt_op_done             BANKS*UQ   trn     take-effect report (bit j*UQ+q)
=========================  =========  ======  ==========================================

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
pn_trn_op_valid            2*BANKS       wgt     op k of lane j is available (bit 2j+k)
pn_trn_op_row              2*BANKS*L     wgt     row of op k of lane j
pn_trn_op_inc              2*BANKS       wgt     1 = +1, 0 = -1
pn_trn_op_entry            2*BANKS*UQ_W  wgt     queue entry of op k of lane j
pn_trn_uq_level            UQ_W+1        csr     entries in use
pn_trn_ev_cmt              2             csr     commits accepted this cycle (count)
pn_trn_ev_misp             2             csr     mispredicted commits in T1 (count)
pn_trn_ev_stall            1             csr     retire stall this cycle
=========================  ============  ======  ==========================================

Registers (pn_csr): ``pn_csr_enable`` (to sum and trn) and ``pn_csr_theta``
(THETA_W bits, to trn).

Take-effect report
------------------

This interface is specified so that the testbench can observe it with a bound
monitor. ``pn_wgt_op_done[j*UQ + q]`` is high for one cycle, exactly once for
every op pushed, in the cycle the op of bank j from update queue entry q takes
effect. Update entry q holds the n-th update pushed since reset, for n mod UQ =
q. The visibility rule of the interface specification is stated against this
cycle: a block accepted in cycle c sees every op reported in cycles up to c - 1.

Op streams. For each lane j, ``pn_trn`` presents the two oldest ops of column j
that the lane has not taken (op 0 older). A lane takes op 0, or op 0 and op 1, in
a cycle (``pn_wgt_op_take``), and a taken op leaves the column. ``pn_trn``
frees the oldest queue entry once every lane has reported its op.

Weight store
------------

Prediction reads own their sub-banks: a block reads one sub-bank per slot in
every bank, always two different ones. Each bank has a training lane, a
write-back buffer of a few weights. A lane takes up to two ops a cycle in column
order. An op on a weight the lane holds applies at once, whatever its sign. An op
on a weight the lane does not hold allocates an entry that waits for the old
value, and later ops of the same sign on it merge into a count; an op of the
other sign waits. The old value comes from a prediction read of the same row, or
from a read on an idle sub-bank. Held weights that changed are written back on
idle sub-banks, or in place of a prediction read of the same row, and every
prediction read of a held row is served from the lane (forwarding). A lane may
use every sub-bank that no prediction read uses in a cycle.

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
