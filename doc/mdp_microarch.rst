Pinite-MDP microarchitecture
============================

The block consists of five units under the top ``pn_mdp``, with one clock and
one reset. The ports and the rules are specified in the Pinite-MDP chapter of
"Interface specification". As in the other blocks, a signal between units is
named after the unit that drives it (``pn_<unit>_``) and ends in the stage in
which it is valid, or in ``_q`` for a register and ``_d`` for its next value.

Units
-----

============  ==============================================================
module        contents
============  ==============================================================
pn_mdp        top, reset synchronizer instance and wiring
pn_mreq       dispatch port and ready, PC index hashes, D1 and D2 registers,
              kill, answer registers
pn_mtab       SSIT as SLOTS + 1 copies on 1R1W memories behind
              ``pn_ram_1r1w`` (one read port a dispatch slot, one for
              training), lane select, write bypass, ENABLE and sweep gating,
              sweep sequencer
pn_mtrk       one entry a store-queue index {tracked, tag, has set, SSID},
              tail, issue and squash clears, the associative search of every
              slot with the wrap-aware youngest select and the in-group chain
pn_mtrn       violation port and queue, index and new-SSID hashes, the two
              reads of the training copy with forwarding of recent writes,
              merge rule, masked writes to every copy
pn_mcsr       APB3 slave, CTRL, CLEAR_LOG2, STATUS, CONFIG, counters and the
              clear interval timer
============  ==============================================================

Sizes, field layouts and the register map are in ``rtl/pn_mdp_params.vh``. The
index and new-SSID functions are in ``rtl/pn_mdp_hash.vh``.

Pipeline
--------

=====  ====================================================================
stage  work
=====  ====================================================================
D0     group accepted, each slot's PC hashed to its index, copy k of the
       table read at the word of slot k (address sampled at the end of D0),
       ENABLE and sweep sampled for the group
D1     words arrive, lane select and write bypass give each slot's set,
       tracker search with issue exclusion, in-group chain, stores of the
       group enter the tracker, answer registers load unless killed
D2     answer from registers
=====  ====================================================================

Training runs its own pipeline, one violation every two cycles:

=========  ================================================================
cycle      work
=========  ================================================================
s          oldest queued violation taken, training copy read at L's word
s + 1      L's word arrives, training copy read at S's word
s + 2      S's word arrives, both entries forwarded from recent writes,
           merge rule, new words and masks registered
s + 3      first write to every copy
s + 4      second write, when a second word changes
=========  ================================================================

The next violation reads in s + 2 and s + 3, before the writes of this one
reach the memory, and the first read of the one after it, in s + 4, meets the
second write. Training
therefore forwards whole words: every word read is replaced by the newest
write to the same word made in the cycle of the read or later, up to the
merge. The memory contents are never read in a cycle in which they are
written. The writes carry the whole new word, so the write bypass of the
dispatch copies replaces a colliding word whole, and no read depends on what
a memory returns for a word written in the cycle of the read.

Interfaces between units
------------------------

==========================  ======  ===========  ==================================================
signal                      from    width        meaning
==========================  ======  ===========  ==================================================
pn_mreq_rd_en_d0            mreq    SLOTS        read copy k for slot k (group accepted, slot valid)
pn_mreq_index_d0            mreq    SLOTS*12     SSIT index of each slot
pn_mreq_live_d1             mreq    1            a group is in D1 and no squash or flush kills it
pn_mreq_slot_valid_d1       mreq    SLOTS        slot valid, D1
pn_mreq_slot_store_d1       mreq    SLOTS        slot holds a store, D1
pn_mreq_slot_tag_d1         mreq    SLOTS*7      store tag of each slot, D1
pn_mreq_store_d2            mreq    SLOTS        slot of the answer holds a store, for the counters
pn_mtab_set_d1              mtab    SLOTS        the slot belongs to a set (valid entry, lookups
                                                 enabled and no sweep in its D0 cycle)
pn_mtab_ssid_d1             mtab    SLOTS*7      SSID of each slot
pn_mtab_rd_data             mtab    WORD_W       training copy word, the cycle after its read
pn_mtab_sweep_busy          mtab    1            a sweep is pending or running
pn_mtab_sweep_start         mtab    1            first write cycle of a sweep
pn_mtab_sweep_done          mtab    1            last write cycle of a sweep
pn_mtrk_wait_d1             mtrk    SLOTS        answer of each slot, D1
pn_mtrk_tag_d1              mtrk    SLOTS*7      store tag of each answer, zero without a wait
pn_mtrn_rd_en               mtrn    1            training copy read
pn_mtrn_rd_word             mtrn    WORD_AW      word read
pn_mtrn_wr_en               mtrn    1            training write to every copy
pn_mtrn_wr_word             mtrn    WORD_AW      word written
pn_mtrn_wr_data             mtrn    WORD_W       whole new word
pn_mtrn_wr_mask             mtrn    WORD_W       changed entries
pn_mtrn_idle                mtrn    1            no violation occupies the training pipeline in
                                                 this cycle, and none starts in it
pn_mtrn_level               mtrn    VQ_W + 1     violations queued
pn_mcsr_enable              mcsr    1            CTRL.ENABLE
pn_mcsr_clear_req           mcsr    1            sweep request from CTRL.CLEAR or the interval,
                                                 in the request cycle of the specification
==========================  ======  ===========  ==================================================

Table write interface
---------------------

``pn_mtab`` applies at most one write a cycle to every copy, from training or
from the sweep, on these signals. The testbench observes them and checks
each write against the model, word, mask and data.

=================  ===========  =============================================
signal             width        meaning
=================  ===========  =============================================
pn_mtab_wr_en      1            a write is made in this cycle
pn_mtab_wr_word    WORD_AW      word written
pn_mtab_wr_data    WORD_W       whole new word
pn_mtab_wr_mask    WORD_W       entries written, all ones for a sweep
=================  ===========  =============================================

Sweep sequencer
---------------

The sequencer has a pending flag, a running flag and a word counter. The
pending flag is set in reset and by ``pn_mcsr_clear_req`` when no sweep is
pending or running. A pending sweep starts in a cycle in which
``pn_mtrn_idle`` is high, and the running flag then makes one write a cycle
from word 0 to word WORDS - 1. Training starts no violation while
``pn_mtab_sweep_busy`` is high.

Store tracker search
--------------------

Each entry compares its SSID with the SSID of every slot. An entry is a
candidate for slot k when it is tracked, has a set, matches, and is not hit by
an issue of the cycle. The issue tags are decoded into an entry mask while the
memories are read, so the issue ports are off the path from the memory
outputs. The youngest candidate is the nearest one at or below the tail index,
or, when there is none, the highest index above it. A thermometer mask of
the tail, kept in registers, splits the candidates into 2 * SQ leaves, those
above the tail first and those at or below it after them, and one balanced
tree picks the highest leaf and its index with no adder on the path. The
in-group chain compares the set of slot k with the sets of the store slots
before it in parallel with the search, and a final select takes the nearest
such slot when there is one.

Entering stores write their entry through one select for each value of the
low index bits, so that the SSID lines of the table outputs drive fewer
loads.

Timing
------

The D1 path from the memory outputs through lane select, bypass, the SSID
compare, the youngest select and the in-group chain into the answer registers
is the longest. The bypass word compare and the lane decode are therefore
made in D0 and registered, and the issue ports are decoded in parallel with
the memory access. The squash range clear is a decoder and a few gates from
the port.

``make synth_mdp`` synthesizes the block at full size against the ASAP7 slow
corner at 400 MHz, with the 250 ps setup margin of ``syn/synth_margin.sdc``.
Its layout estimate meets the clock with the margin and 3 ps beyond it. The
block has 14,234 cells, 1,775 of them registers, and the twenty
fakeregfile_128x64 macros, in 7,352 um2. The five worst paths of that
estimate, with the slack that remains beyond the margin:

====  ================================================  ===================================  =======
rank  from                                              to                                   slack
====  ================================================  ===================================  =======
1     row register of the memory wrapper, slot 3 copy   answer tag register, slot 3, bit 3   3 ps
2     row register of the memory wrapper, slot 3 copy   answer tag register, slot 3, bit 5   11 ps
3     row register of the memory wrapper, slot 3 copy   answer tag register, slot 3, bit 4   16 ps
4     row register of the memory wrapper, slot 3 copy   answer tag register, slot 3, bit 6   36 ps
5     ``pn_missue_tag``                                 answer tag register, slot 1          61 ps
====  ================================================  ===================================  =======

Ranks 1 to 4 are the D1 path of slot 3, which has the longest in-group chain:
the row select of the stacked memories, the lane select, the fan-out of the
SSID to the compares of all 64 entries, the select tree and the chain. Rank 5
enters the same path from the issue decode. The squash range clear is not
among the worst paths. The margin beyond the 250 ps is thin, so a change on
the D1 path must be followed by ``make synth_mdp``.

Layout
------

``make pnr_mdp`` synthesizes the block whole at its delivered size against the
plain clock of ``syn/pn_mdp.sdc`` and lays it out at the slow (WC) and fast
(BC) corners. The core is square, about 122 um on a side, and is sized for 50%
utilization. ``pn_mtab`` keeps its hierarchy in the netlist.

The 20 table memories (``fakeregfile_128x64``) stand in two rows of ten, one
along the bottom edge of the core and one along the top, in name order, so
copies 0 and 1 and half of copy 2 are at the bottom. Each memory sits at the
right end of its slot with a 2 um halo, so that the pin column on its left
edge faces a channel of standard cells. The logic fills the band between the
two rows.

The memory's own M4 power stripes run close to its pins, and a via from M5
onto such a pin shorts to a stripe. The pin column is therefore placed halfway
between two M5 tracks and M5 is blocked above it, so every pin is reached on
M4 from the left.

The gate-level run reads the table write interface at the write pins of the
four memories of copy 0, because the netlist does not keep the nets of
``pn_mtab`` by name.

=======================  ================================================================
figure                   result
=======================  ================================================================
synthesis                14,187 standard cells and 20 macros
layout                   18,703 standard cells and 20 macros, 53.0% of a 14,900 um2 core
routing                  20,310 of 20,310 nets routed, 0 DRC violations
setup slack              387 ps (WC), 1,107 ps (BC)
hold slack               67 ps (WC), 27 ps (BC)
equivalence              routed netlist proved equal to the RTL, macros compared at
                         their pins
gate level               random_mix (seed 302) passes from unknown state, with the
                         control outputs known in all 20,085 cycles after reset
=======================  ================================================================

The worst WC setup path runs from ``pn_mvio_valid`` to the APB read data
register. The whole run takes about two minutes on four cores.
