Pinite-BPU microarchitecture
============================

The block consists of seven units under the top ``pn_bpu``, with one clock and
one reset. The ports and the algorithm are specified in "Pinite-BPU interface
specification". A signal between units is named after the unit that drives it
(``pn_<unit>_``) and ends in the stage in which it is valid.

Units
-----

============  ==============================================================
module        contents
============  ==============================================================
pn_bpu        top, reset synchronizer instance and wiring
pn_req        request port, row hash, P1 and P2 registers, response, ready
pn_wgt        32 banks of 4 sub-banks, prediction reads, one training lane
              a bank (``pn_wgt_lane``), forwarding, clear sweep
pn_sum        SR and SG, y and d of both slots, the four candidate vectors,
              the restore mux
pn_trk        ring of RING entries in two banks by tag parity, head and tail,
              row, y and d of each entry in flops, checkpoint and
              prediction-weight RAMs
pn_rcv        resolution and squash-after ports, winner select, kill and
              restore controls, flush
pn_trn        commit port, T0 and T1 stages, R, G and path, training
              decision, update queue, op stages of the lanes
pn_csr        APB3 slave, CTRL, THETA, STATUS, CONFIG and the counters
============  ==============================================================

Three small modules are shared. ``pn_rst_sync`` is a two-flop reset
synchronizer with asynchronous assertion. ``pn_ram_sp`` is the single-port RAM
wrapper of one weight sub-bank, and ``pn_ram_1r1w`` the one-read one-write RAM
wrapper of the ring RAMs. The wrappers hold a behavioural array by default and
the ASAP7 macros under the define ``PN_ASAP7`` (``fakeram_512x8`` with the top
address bit tied low, and tiles of ``fakeregfile_32x46``). Both register their
address at the clock edge and return read data in the next cycle. The
wrappers take only their address and data widths.

The units take the parameters ``H``, ``LOG2N``, ``RING_W`` and ``UQ_W`` and
include ``pn_params.vh`` for the derived sizes. ``pn_bpu``, ``pn_wgt`` and
``pn_wgt_lane`` also take ``LANE_W``, and a lane holds LANE = 2^LANE_W
weights. Vectors of per-slot, per-bank or per-element fields are flattened
with element k at ``[k*W +: W]``. SR vectors hold SR[k] for k = 1..H at
``[(k-1)*SUM_W +: SUM_W]``. A checkpoint is ``{hist[H-1:0], sr[SR_W-1:0]}``
with hist bit 0 the most recent direction.

Pipeline
--------

=====  ====================================================================
stage  work
=====  ====================================================================
P0     The request is accepted and its rows hashed. The sub-banks are
       chosen and the RAM addresses driven, and the macros sample them at
       the end of P0.
P1     Weights arrive and forwarding is applied. y, d and the candidates
       are formed. SR, SG, the tags and the ring flops update at the end of
       P1, and the response registers load.
P2     The response is driven. Checkpoints and prediction weights are
       written into the ring RAMs.
T0     The commit is accepted, the head advances and the prediction-weight
       RAM is addressed.
T1     Ring data arrives. R, G and path advance, training is decided and
       updates are pushed. The next values of R and G drive the flush
       restore.
=====  ====================================================================

In a redirect cycle t, ``pn_rcv`` selects the winner from the resolution
inputs and the direction flops of the ring, and ``pn_trk`` addresses the
checkpoint RAMs with it. In t + 1 the RAM output is the SR and SG base of the
block in P1. A flush in t sets ``pn_rcv_flush_load_p1`` in t + 1, and SR and
SG load ``pn_trn_r_next`` and ``pn_trn_g_next`` at the end of t + 1.

Inter-unit signals
------------------

The tables give the ports of each unit that reach another unit. Signals marked
(obs) go only to the testbench's bound monitors and checkers.

Request pipeline (``pn_req``):

=========================  =======  ======  ==========================================
signal                     width    to      meaning
=========================  =======  ======  ==========================================
pn_req_fire_p0             1        trk     block accepted this cycle
pn_req_rvalid_p0           2        wgt     slot s of an accepted block reads the table
pn_req_row_p0              2*LOG2N  wgt     rows of slot 1, slot 0 (slot 1 after the
                                            sub-bank rule)
pn_req_valid_p1            1        sum,    block in P1, before the kill
                                    trk
pn_req_svalid_p1           2        sum     slot valid bits of the block in P1
pn_req_row_p1              2*LOG2N  trk     rows of the block in P1
=========================  =======  ======  ==========================================

Weight store (``pn_wgt``):

=========================  ============  ======  ==========================================
signal                     width         to      meaning
=========================  ============  ======  ==========================================
pn_wgt_w_p1                2*ROWW_W      sum,    weights of banks 0..H for slot 1, slot 0,
                                         trk     as the request sees them
pn_wgt_sweep               1             req,    clear sweep in progress
                                         trn
pn_wgt_sweep_next          1             csr     clear sweep in progress in the next cycle
pn_wgt_op_take             2*BANKS       trn     lane j takes op k of its op stage this
                                                 cycle (bit 2j+k), and takes op 1 only
                                                 with op 0
pn_wgt_wait_q              BANKS*UQ      trn     bit j*UQ+q is set while an entry of lane
                                                 j waits for its old value with deferred
                                                 ops, the oldest from queue entry q
pn_wgt_take_now            2*BANKS       (obs)   the op taken as bit 2j+k took effect at
                                                 once, on a held weight
pn_wgt_take_slot           2*BANKS*      (obs)   lane entry that the op joined (deferred)
                           LANE_W                or stepped (at once)
pn_wgt_arrive              BANKS*LANE    (obs)   bit j*LANE+e: the old value of entry e of
                                                 lane j arrived, and the ops deferred into
                                                 it take effect this cycle
=========================  ============  ======  ==========================================

Partial-sum engine (``pn_sum``):

=========================  ========  ======  ==========================================
signal                     width     to      meaning
=========================  ========  ======  ==========================================
pn_sum_live_p1             2         req,    slot answered (slot 1 valid and slot 0
                                     trk     not taken), zero when P1 is empty
pn_sum_dir_p1              2         req,    predicted direction d
                                     trk
pn_sum_y_p1                2*SUM_W   req,    y of each slot
                                     trk
pn_sum_hist_p1             H         req     SG before the block
pn_sum_alt_p1              2*CKPT_W  trk     state after slot s with d flipped
pn_sum_sel_p1              2*CKPT_W  trk     state after slot s with d kept
pn_sum_sr_q                SR_W      (obs)   SR register
pn_sum_hist_q              H         (obs)   SG register
=========================  ========  ======  ==========================================

Branch tracker (``pn_trk``):

=========================  ========  ======  ==========================================
signal                     width     to      meaning
=========================  ========  ======  ==========================================
pn_trk_tag_p1              2*TAG_W   req     tags of slot 1, slot 0 of the block in P1
pn_trk_room_q              1         req     registered, the ring holds two more
                                             branches beyond those accepted
pn_trk_live_q              2         trn     registered, at least one (bit 0) and at
                                             least two (bit 1) branches live
pn_trk_head_q              PTR_W     rcv     oldest live branch
pn_trk_occ_q               PTR_W     rcv     live branches, 0 to RING
pn_trk_dir_q               RING      rcv     predicted direction of each entry
pn_trk_ckpt_p1             CKPT_W    sum     checkpoint read for the redirect of the
                                             previous cycle
pn_trk_cmt_row_t1          2*LOG2N   trn     rows of the commits in T1
pn_trk_cmt_y_t1            2*SUM_W   trn     y of the commits in T1
pn_trk_cmt_dir_t1          2         trn     d of the commits in T1
pn_trk_cmt_pwgt_t1         2*PWGT_W  trn     prediction weights (banks 1..H) of the
                                             commits in T1
=========================  ========  ======  ==========================================

Recovery (``pn_rcv``):

==========================  =====  ======  ==========================================
signal                      width  to      meaning
==========================  =====  ======  ==========================================
pn_rcv_redirect             1      trk     a redirect wins this cycle (no flush)
pn_rcv_redirect_tag         TAG_W  trk     the winner w
pn_rcv_redirect_keep        1      trk     the winner is a squash-after, and the
                                           ring picks the kept or flipped state by
                                           the redirected flag of the entry
pn_rcv_room                 1      req     redirect this cycle with a winner age of
                                           at most RING - 3
pn_rcv_flush                1      trk     flush this cycle, which empties the ring
                                           after the commits of the cycle
pn_rcv_kill_p1              1      req,    kill the block in P1 this cycle
                                   sum,
                                   trk
pn_rcv_restore_p1           1      sum     registered, the P1 base is
                                           ``pn_trk_ckpt_p1``
pn_rcv_flush_load_p1        1      sum     registered, SR and SG load the next
                                           values of R and G at the end of this cycle
==========================  =====  ======  ==========================================

Training (``pn_trn``):

=========================  ============  ======  ==========================================
signal                     width         to      meaning
=========================  ============  ======  ==========================================
pn_trn_cmt_fire_t0         2             trk     commit slots that take effect this cycle
pn_trn_r_next              SR_W          sum     R after the T1 commits of this cycle
pn_trn_g_next              H             sum     G after the T1 commits of this cycle
pn_trn_r_q                 SR_W          (obs)   R register
pn_trn_g_q                 H             (obs)   G register
pn_trn_op_valid_q          2*BANKS       wgt     the op stage of lane j holds op k (bit
                                                 2j+k), and op 1 only with op 0
pn_trn_op_row_q            2*BANKS*      wgt     row of op k of lane j
                           LOG2N
pn_trn_op_inc_q            2*BANKS       wgt     1 for +1, 0 for -1
pn_trn_op_entry_q          2*BANKS*UQ_W  wgt     queue entry of op k of lane j
pn_trn_uq_level_next       UQ_W+1        csr     entries in use in the next cycle
pn_trn_ev_cmt              2             csr     commits that take effect (count)
pn_trn_ev_misp             2             csr     mispredicted commits in T1 (count)
pn_trn_ev_stall            1             csr     retire stall this cycle
=========================  ============  ======  ==========================================

The register unit drives ``pn_csr_enable`` to sum and trn and
``pn_csr_theta`` (THETA_W bits) to trn.

Commit slot s takes effect only when ``pn_trk_live_q[s]`` is set, so a commit
slot without a live tag, such as a commit the core held across a reset, moves
no pointer, pushes no update and is not counted. The flags give the occupancy at
the start of the cycle, as the interface specification counts it. They are
registered from the next occupancy, so the fire is one AND of the commit valid,
the ready register and a flag, and no occupancy compare sits on the path from
the commit port into the head pointer, the RAM read enables and the T1
registers.

APB read data is loaded at the end of the setup phase, and a register must read
its value of the access cycle. The counters are therefore read from their next
values, and STATUS is formed from ``pn_wgt_sweep_next`` and
``pn_trn_uq_level_next``. The first is the sweep flag, already low in the
cycle in which the sweep writes its last row, and the second is the write
pointer minus the free pointer after the pushes and frees of the cycle.

Take-effect report
------------------

The report lets the testbench rebuild, with a bound monitor on ``pn_wgt``, the
cycle in which each op takes effect. Update entry q holds the n-th update
pushed since reset, for n mod UQ = q. An op of lane j takes effect in one of
two ways:

* At once, in the cycle its lane takes it (``pn_wgt_op_take`` and
  ``pn_wgt_take_now`` both set), when the lane holds the weight.
* Deferred, when the lane does not hold the weight yet. The op joins lane
  entry ``pn_wgt_take_slot`` in the cycle it is taken, and takes effect in the
  first cycle from then on in which ``pn_wgt_arrive`` is set for that entry.
  All ops deferred into an entry take effect in that cycle.

The queue entry of a taken op is ``pn_trn_op_entry_q`` of its op stage slot in
the same cycle. The visibility rule of the interface specification is stated
against the cycle in which an op takes effect. A block accepted in cycle c
sees the ops that took effect in cycles up to c - 1.

Op stage and freeing
--------------------

``pn_trn`` keeps one column of the update queue for each lane, and in front of
each lane an op stage of two registers. The stage holds the two oldest ops of
the column that the lane has not taken, op 0 being the older. A lane takes op
0, or op 0 and op 1, in a cycle (``pn_wgt_op_take``). At the edge the taken ops
leave the stage, and the stage refills in column order from the kept op 1 and
the next two column entries. An update pushed at the end of its T1 cycle is in
the column one cycle later and in the stage the cycle after that, so a lane
can take its op two cycles after T1. The lane sees only registers on the op
side, which keeps the column read mux off the lane's paths.

For each lane a take pointer counts the ops the lane has taken. An op taken on
a held weight takes effect at once. A deferred op waits in a lane entry until
its old value arrives, and a waiting entry records the queue entry of its
oldest op. Ops of one lane are taken in queue order and entries are freed in
queue order, so a waiting entry never holds an op older than the oldest entry
in use (f). Entry f is complete when every lane has taken its op from f and no
lane entry waits with its oldest op from f (``pn_wgt_wait_q``). The wait bits
are formed from the registers of the lane entries, so a bit is set in the
cycle after the take that defers an op, and an entry with count 0 (a cover
fill) sets none. Entry f + 1 is complete when, in addition, every lane has
taken its op from f + 1 and no lane entry waits with its oldest op from f + 1.
Freeing reads only registered take pointers and wait bits. Up to two complete
entries are freed a cycle, decided in the cycle after their last op took
effect.

Weight store
------------

A block reads one sub-bank per slot in every bank, and the sub-bank rule of the
row hash makes them two different ones. These prediction reads have priority
on their sub-banks. Each bank has a training lane, which is a write-back
buffer of LANE weights with one row of the bank in each entry. Rows in a lane
are distinct. An entry is free when it is invalid, or when it holds a value
that matches the sub-bank (clean).

=========  ========  ==============================================
field      bits      meaning
=========  ========  ==============================================
valid      1         entry holds a row
known      1         the value is held, else the entry waits
dirty      1         held value differs from the sub-bank
row        LOG2N     row of the weight
value      8         held value
sign       1         sign of the deferred ops of a waiting entry
count      UQ_W + 1  deferred ops of a waiting entry
first      UQ_W      queue entry of the oldest deferred op
arrive     1         old value is on the sub-bank output
recent     1         replacement bit
=========  ========  ==============================================

A lane looks at op 0 and op 1 of its stage and compares their rows with all
its entries. Op 1 is taken only with op 0, and the rules are:

* An op on a held weight applies at once as a saturating step, whatever its
  sign. Two ops on one held weight in one cycle step twice, op 0 first.
* An op on a waiting weight of the same sign is deferred into it (count + 1).
  An op of the other sign is not taken and waits in the stage.
* An op on a row the lane does not hold allocates a free entry, which waits
  with count 1 and first set to the queue entry of the op. An op 1 on the same
  row and of the same sign joins that entry (count 2), and one of the other
  sign waits. With no free entry the op waits.
* A waiting entry with count 0 (a cover fill, below) takes the sign and first
  of the first op deferred into it. When op 0 and op 1 both go to such an
  entry, op 1 compares its sign with that of op 0 and waits when they differ.

Two allocations in one cycle need two different free entries. The victim of op
1 excludes the entries that op 0 matches or allocates, and when op 0 can only
replace the clean entry that op 1 matches, op 1 is not taken. A cover fill
allocates only in a cycle in which no op allocates.

The lane has two step units and four settle units. Step unit 0 takes the held
value that op 0 matches (one-hot select), and step unit 1 takes either the
output of step unit 0 (both ops on one weight) or the held value that op 1
matches. Settle unit b takes the read data of sub-bank b, with the sign and
count of the one entry whose old value arrives on b and the deferred ops of
this cycle added. At most one value arrives on a sub-bank in a cycle, because
rows in a lane are distinct and a sub-bank returns one row. The settle unit
clamps old +/- count to -128..+127, which equals count saturating steps of one
sign.

A waiting entry whose read is not already in flight (arrive clear) gets its
old value from a prediction read of its row in the same cycle (it rides the
read), or from a lane read on an idle sub-bank. The want of the next cycle
passes over an entry that rides a read in this cycle, and only an entry that
is still waiting settles and reports its arrival, so each waiting entry
receives one value. An entry allocated on the row of a prediction read of the
same cycle rides that read. The value arrives on the sub-bank output in the
next cycle (arrive). The entry then becomes known, and dirty when its value
changed, and its deferred ops take effect in that cycle.

Each sub-bank has a want register that names the next access of the lane on
it, as a one-hot entry and a write flag, with the row of the entry as the
address. A read for a waiting entry goes ahead of a write-back of a dirty
entry. The want is served on a sub-bank that no prediction read uses. A
write-back can also replace a prediction read of the same row, and a read can
ride one, and the prediction read is then served from the lane. The want is
also served on a sub-bank whose prediction read is of the cover row of that
sub-bank. A lane may use every sub-bank that no prediction read uses in a
cycle. A write-back makes the entry clean unless an op changes its value in
the same cycle, and the entry keeps the value and serves reads until it is
replaced.

A prediction read of a held row is served from the lane with the value at the
start of the cycle. The P1 select is one-hot among the four sub-bank outputs
and the forwarded register, so P1 is one AND-OR level after the macros.

Each sub-bank has a cover register. It is set when a prediction read on that
sub-bank is served from the lane, and names the entry and row. The next
prediction read of that row is then served from the lane, which frees the
sub-bank for a lane access. The cover is dropped when its entry is claimed for
another row. A lane access blocked by prediction reads of a row that has no
valid entry in the lane loads that row into a free entry from the read itself,
with count 0 (a cover fill), so that the row can become the cover.

Two victim candidates are chosen from registers in each cycle. The first is
the first free entry from a rotating pointer up, preferring entries not
recently used. The second is the last free entry before the pointer, or the
first from the pointer when that is the first candidate. An allocating op 0
takes the first candidate and an allocating op 1 the second, and a free entry
that holds the row of an op is passed over. The recent bits clear when an
allocation by op 0 or a fill finds every free entry recent.

The clear sweep writes zero to every sub-bank row, all sub-banks in parallel,
and the lanes take no op and issue no access while it runs. The lanes are
empty when it starts, because it follows reset.

Lane back-pressure reaches the request port only through a full update queue,
then a low commit ready, then a full ring. This chain ends, because a refused
block does not read the table, so a full ring frees every sub-bank for the
lanes.

We chose LANE_W = 3 (eight entries a lane) from ``make lane_sweep``. Every
size from two entries up keeps retire stalls under 1% on the program and
threshold traces, but eight entries are the fewest that keep the evenly spread
throughput trace free of refused request cycles. No size meets the
training-load targets ("Workloads and measured targets", sections
Measured results and Lane size sweep).

Ring
----

Head and tail are RING_W + 1 bits, and the tag is the low RING_W bits. Entry t
lives in parity bank t[0] at index t >> 1, so the two branches of a block and
the two commits of a cycle always use different banks. Each bank has three
1R1W RAMs of RING/2 words: the flipped checkpoint (CKPT_W bits), the
kept-direction state (CKPT_W bits, read by squash-after) and the prediction
weights (PWGT_W bits). Row, y and d sit in flops, with a redirected flag for
each entry. The flag is cleared at allocation and set when a misprediction of
the entry wins a redirect. A squash-after reads both checkpoint RAMs and takes
the flipped state when the flag is set, because the surviving path then
carries the opposite direction.

Timing
------

``make synth`` synthesizes the full design at 400 MHz against the ASAP7 slow
corner with a setup uncertainty of 250 ps (``syn/synth_margin.sdc``), so every
path keeps a tenth of the cycle beyond the layout estimate. Inputs arrive at
30% of the cycle and outputs are due at 70%. These are the five worst paths of
the estimate in ``build/synth/estimate.rpt``, with their slack to the plain
2,500 ps clock, which is the reported slack plus the margin:

==  =========================================  ====================================  ======
#   from                                       to                                    slack
==  =========================================  ====================================  ======
1   ``pn_res_tag[7]``                          lane 25 ``pn_wgt_cover_valid_q[2]``   279 ps
2   ``pn_res_tag[7]``                          ``pn_req_ready_p0`` (port)            285 ps
3   ``pn_res_tag[7]``                          lane 11 ``pn_wgt_cover_valid_q[1]``   288 ps
4   ``pn_res_tag[7]``                          lane 11 ``pn_wgt_cover_valid_q[2]``   289 ps
5   ``pn_req_addr_p0[30]``                     lane 19 ``pn_wgt_cover_valid_q[3]``   296 ps
==  =========================================  ====================================  ======

Path 2 is the redirect term of request ready. Paths 1, 3 and 4 run from a
resolution through the winner select, the redirect term of ready and the
request fire into the cover register of a lane, and path 5 runs from the
request address through the row hash into the same register. The worst paths that start at a register
end at the live flags of the ring (``pn_rcv_restore_p1`` to
``pn_trk_live_q[0]``, 305 ps) and at the register read data
(``pn_wgt_sweep_q`` to ``pn_csr_prdata_q``, 305 ps). The op path of the lanes starts at the op stage
registers of ``pn_trn`` and is not among the worst paths that the estimate
reports.
