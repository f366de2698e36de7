Pinite-ITP microarchitecture
============================

The block consists of six units under the top ``pn_itp``, with one clock and
one reset. The ports and the algorithm are specified in the Pinite-ITP chapter
of "Interface specification". As in Pinite-BPU, a signal between units is named
after the unit that drives it (``pn_<unit>_``) and ends in the stage in which
it is valid, or in ``_q`` for a register and ``_d`` for its next value.

Units
-----

============  ==============================================================
module        contents
============  ==============================================================
pn_itp        top, reset synchronizer instance and wiring
pn_ireq       request port, PC, index and tag hashes of P0, P1 and P2
              registers, kill, request ready, response
pn_itab       T0 and T1 to TNT on 1R1W memories behind ``pn_ram_1r1w``, u bits
              in flops, write bypass, tag compare, provider, alternate, used
              entry, chunk, clear sweep
pn_itrk       ring of RING entries: checkpoint history, its folds and the final
              chunk in flops, prediction record, head, tail and live mask,
              commit take, the read ports of recovery and training
pn_ircv       SPH and its folds, winner select, per-port restore candidates,
              rollback, the redirect term of request ready, corrected chunks
pn_iupd       commit ready, CPH, update formation in T1, update queue, apply
              stage with the u read and the table writes
pn_icsr       APB3 slave, CTRL, STATUS, CONFIG and the counters
============  ==============================================================

Sizes and field layouts are in ``rtl/pn_itp_params.vh``. The index, tag, chunk
and fold functions are in ``rtl/pn_itp_hash.vh``, which every unit that hashes
includes after the size file.

Pipeline
--------

=====  ====================================================================
stage  work
=====  ====================================================================
P0     request accepted, PC hashed, indices and tags formed from the next
       value of the SPH folds, memory addresses sampled at the end of P0
P1     entries arrive, write bypass, tag compare, provider, alternate, used
       entry and chunk, ring allocation, SPH shift, response registers load
P2     response from registers
T0     commit takes effect, head advances, CPH shifts
T1     record and folds read by the registered commit tags, update formed
       and pushed
A      oldest update applied: u bits read, one write a table
=====  ====================================================================

No lag
------

The index of table k is fold(PC) ^ F_k and its tag fold(PC >> TAB_W) ^ G_k,
where F_k and G_k are folds of the lookup history. ``pn_ircv`` keeps SPH and
its folds in registers and drives the next value of the folds,
``pn_ircv_fold_d``, which is whatever SPH will hold at the end of the cycle:
the registered folds, the folds shifted by the chunk of the block in P1, a
restored set from recovery, or the folds of CPH in the cycle after a flush.
``pn_ireq`` XORs the PC folds into it. The shifted folds are the registered
folds rotated, with the outgoing chunk of each window taken out and the new
chunk put in, which is one XOR level after the chunk. The chunk itself comes
from the per-table chunk of each entry's target, hashed in parallel with the
tag compare and picked by the used-entry select.

Recovery candidates
-------------------

Each ring entry keeps its checkpoint as {folds, history}. Each resolution port
reads its own entry by its own tag, in parallel with the winner select, and
forms the restored folds by the same shift with chunk(A) of its own target.
The squash-after port does the same with the final chunk of its entry.
Squash-all takes the checkpoint of the oldest entry that does not commit,
which is one of the three oldest entries, or the registered SPH when none is
left live. The winner select then picks one candidate, so the last gates
before the memory address are one multiplexer and the PC XOR.

Interfaces
----------

The top wires the units as listed below. Every signal is active high.

=========================  ==============  ==========================================================
signal                     width           meaning
=========================  ==============  ==========================================================
pn_ireq_fire_p0            1               a block is accepted this cycle
pn_ireq_t0_index_p0        T0_W            T0 read index of that block
pn_ireq_index_p0           NT*TAB_W        Tk read index, T1 lowest
pn_ireq_tag_p0             NT*ITAG_W       Tk tag of that block, T1 lowest
pn_ireq_ind_p1             1               the block in P1 is valid and has an indirect branch,
                                           before any kill of this cycle
pn_ireq_alloc_p1           1               pn_ireq_ind_p1 and no rollback this cycle, so its branch
                                           is allocated tag pn_itrk_tail_q at the end of the cycle
pn_ireq_pc_p1              PC_W            PC bits 38:1 of the block in P1
pn_itab_sweep              1               clear sweep in progress (also 1 in reset)
pn_itab_hit_p1             1               answered with a hit (ENABLE and a provider)
pn_itab_target_p1          TGT_W           answered target, zero without a hit
pn_itab_strong_p1          1               used entry's ctr is 3, zero without a hit
pn_itab_chunk_p1           CHUNK_W         chunk of the answer, zero without a hit
pn_itab_prov_p1            LVL_W           provider: 0 none, 1 T0, k + 1 for Tk, whatever ENABLE is
pn_itab_alt_p1             LVL_W           alternate, same coding
pn_itab_prov_target_p1     TGT_W           provider's target
pn_itab_prov_ctr_p1        CTR_W           provider's ctr
pn_itab_alt_target_p1      TGT_W           alternate's target
pn_itab_u                  NT              u bit of Tk at pn_iupd_index, read from the flops
pn_itrk_tail_q             TAG_W           next tag to allocate
pn_itrk_head_q             PTR_W           oldest live tag, with a wrap bit
pn_itrk_occ_q              PTR_W           live tags at the start of the cycle
pn_itrk_occ_d              PTR_W           live tags at the start of the next cycle
pn_itrk_live_q             RING            live mask by tag
pn_itrk_cmt_take           SLOTS           commit slot takes effect this cycle
pn_itrk_cmt_final          SLOTS*CHUNK_W   final chunk of the oldest and second oldest entry
pn_itrk_res_ckpt           SLOTS*CKPT_W    checkpoint of the entry at each pn_ires_tag
pn_itrk_sqa_ckpt           CKPT_W          checkpoint of the entry at pn_isqa_tag
pn_itrk_sqa_final          CHUNK_W         final chunk of the entry at pn_isqa_tag
pn_itrk_old_ckpt           3*CKPT_W        checkpoints of the three oldest entries, oldest lowest
pn_itrk_rec_t1             SLOTS*REC_W     prediction record at each pn_iupd_cmt_tag_t1
pn_itrk_fold_t1            SLOTS*FOLD_W    checkpoint folds at each pn_iupd_cmt_tag_t1
pn_ircv_sph_q              HIST_W          SPH, the lookup history of the block in P1
pn_ircv_fold_q             FOLD_W          folds of pn_ircv_sph_q
pn_ircv_fold_d             FOLD_W          folds SPH will hold at the end of the cycle
pn_ircv_rollback           1               a winning event or a flush this cycle, which kills P1
pn_ircv_keep               PTR_W           survivors S of the rollback (commits of the cycle for
                                           a flush), so the tail becomes head + keep
pn_ircv_room               1               the redirect term of request ready
pn_ircv_fix_valid          1               a resolution wins a redirect this cycle
pn_ircv_fix_tag            TAG_W           its tag
pn_ircv_fix_chunk          CHUNK_W         chunk of its actual target
pn_iupd_cmt_tag_t1         SLOTS*TAG_W     tags of the commits of the previous cycle
pn_iupd_cph_q              HIST_W          CPH
pn_iupd_t0_we              1               T0 write this cycle
pn_iupd_t0_index           T0_W            T0 write index
pn_iupd_t0_wdata           T0E_W           {valid, ctr, target}
pn_iupd_index              NT*TAB_W        the applied update's index in each Tk, for writes and u
pn_iupd_we                 NT              Tk entry write this cycle
pn_iupd_wdata              NT*TABE_W       {valid, tag, ctr, target} of each Tk
pn_iupd_u_we               NT              u bit write this cycle
pn_iupd_u_wdata            NT              u bit value
pn_iupd_misp_t1            SLOTS           commit in T1 not answered with its target
pn_iupd_level_q            UQ_W+1          updates in the queue, Q
pn_icsr_enable             1               CTRL.ENABLE
=========================  ==============  ==========================================================

The two commit slots of one cycle hold consecutive tags, so their records sit
in different parity banks, and each bank has one read port. The record read of
slot 1 is therefore right only when slot 1 committed with slot 0, which is the
only case in which training reads it.

The prediction record is packed as {hit, alternate target, provider ctr,
provider target, alternate, provider, PC}, PC lowest, at the offsets named
``REC_*`` in the size file. A checkpoint is {folds, history} with the history
lowest, and the folds are the NT index folds, T1 lowest, below the NT tag
folds.

Writes that ``pn_iupd`` drives in cycle a reach the memories at the end of
cycle a. ``pn_itab`` keeps the write of each table for one cycle and bypasses
it to a read of the same index whose address was sampled at the same edge, so
the lookup of a block accepted in cycle a sees it whatever the memory returns.

Timing
------

``make synth_itp`` synthesizes the block at full size against the ASAP7 slow
corner at 400 MHz, with the 250 ps setup margin of ``syn/synth_margin.sdc``.
Its layout estimate meets the clock with the margin and 11 ps beyond it. The
block has 59,825 cells, 12,143 of them registers, and the twelve
fakeregfile_128x64 macros, in 11,927 um2. The five worst paths of that
estimate, with the slack that remains beyond the margin:

====  ==========================================  ==========================================  =======
rank  from                                        to                                          slack
====  ==========================================  ==========================================  =======
1     ``pn_isqa_tag``                             ``pn_ireq_ready_p0`` (redirect term)        11 ps
2     T1 commit tag register in ``pn_iupd``       APB read data register (NMISP next value)   18 ps
3     ``pn_isqa_tag``                             T4 tag register of P1 (restore path)        32 ps
4     P1 read register in ``pn_itab``             T4 memory read address (P1 path)            35 ps
5     ``pn_isqa_tag``                             T4 memory read address (restore path)       39 ps
====  ==========================================  ==========================================  =======

Rank 4 is the first critical path of the plan, from the memory outputs of P1
through the used-entry select and the chunk to the P0 addresses. Ranks 3 and 5
are the second, from the recovery inputs through the squash-after candidate
and the winner select. The resolution ports take the same path through their
own candidates with a few picoseconds more slack.

The commit counters first sat on rank 1, because a setup phase reads the
counters' next values and the commit tags reached them through the take
compare. NCMT and NSTALL therefore count one cycle after the commit, from
registered takes ("Interface specification", Pinite-ITP, section Registers).
