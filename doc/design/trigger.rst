Trigger path
============

The pattern finder (``lia_pattern``) and the ghost cancellation and sort unit (``lia_ghost_sort``) form
one pipeline that evaluates every key once per BX. Each stage is a register loaded in one fixed phase
from one cycle of logic, so the path needs no multicycle constraint and its latency does not depend on
the drift delay setting or on the number of hits. Every register of the path is reset.

Pipeline
--------

Hits of BX m arrive on ``i_stretched`` at the start of phase 6 of BX m+1 (cycle 8m+14). The candidates
of validation BX v = n+d, where n is the pre-trigger BX, then pass the stages below. A register that
loads at the end of phase p presents its data from the start of phase p+1.

========================  =============  ==========  ================================================
Stage                     Loads at end   Data from   Logic
                          of phase       cycle
========================  =============  ==========  ================================================
envelope layer bits       6              8m+15       OR of the selected offsets, 2 x 6 bits per key
layer counts              7              8m+16       popcount of each envelope's 6 bits
pre-trigger, delay line   0              8m+17       threshold crossing, veto, shift of the line
candidate (``o_cand``)    1              8v+18       tap d of the line, best envelope, validation
ghost comparison          2              8v+19       neighbours in BX v and survivors of BX v-1
survivors                 3              8v+20       candidate kept if no neighbour beats it
sort stages 1 to 4        4 to 7         8v+21..24   best-two merges, 7 levels for 112 keys
LCT word                  0              8v+25       quality, BXN, unused LCT cleared
``o_lct``                 7              8v+32       output register, phase 0 of BX v+4
========================  =============  ==========  ================================================

The pre-trigger stage takes the BX number (``bxn[4:0]``) and the BX index (``bx_free``) of BX m from
``i_bx_rec``, which describes BX m from phase 4 of BX m+1 to phase 3 of BX m+2. Both travel down the
delay line beside the pre-trigger bits, so all keys of one word share the pre-trigger BX n.

In phase 0 of every BX the pattern finder compares the trigger settings whose change frees LCTs (both
envelopes, both thresholds, both modes, drift delay, stretch, lockout, ghost distance, filter width and
the phase delays) with a copy taken in phase 0 of the BX before. The result marks BX m when they
differ. It is delayed by two BX and enters a 16-entry line beside the pre-trigger bits, so it reaches
validation with the pre-triggers of BX m. ``lia_ghost`` leaves out the survivors of BX v-1 for a marked
word (``i_skip_previous``), because those survivors lie in the free window of the change.

Unit boundary
-------------

``o_cand``, ``o_cand_bxn``, ``o_cand_bx_free`` and ``o_cand_changed`` of validation BX v change at the
start of phase 2 of BX v+2 (cycle 8v+18) and hold for 8 cycles. ``lia_ghost_sort`` samples them at the
end of phase 2. An invalid candidate is all zero. ``o_pretrig`` pulses for one cycle in phase 2 of BX
m+2 when any key pre-triggered in BX m.

``o_lct`` and ``o_lct_bx_free`` change at the start of phase 0 of BX v+4 and hold for the BX.
``o_lct_count`` gives the number of valid LCTs in the word during that phase 0 cycle and is 0 in the
other cycles.

Ghost cancellation and sort
---------------------------

``lia_ghost_sort`` is a thin user of the common units it shares with the cathode block. It passes the rank
{valid, layers} with the accelerator bit as data to ``lia_ghost``, and ``lia_sort`` forms the sort rank and
feeds the common best-two merge tree ``lia_best_two``.

The survivor register is also the previous-BX state. The comparison of BX v reads it at the end of
phase 2, one cycle before the survivors of BX v replace those of BX v-1.

The sort is a binary tree of best-two merges over the keys padded to a power of two (128 leaves, or
32 in the two-slice build). Registers sit after merge levels 2, 4, 6 and 7 (2, 3, 4 and 5 in the
two-slice build). Each merge compares only {valid, layers, preferred type}, because the right-hand
input always holds the higher keys and wins a tie, which is the key order of the rank.

Storage
-------

All storage is flops (counts for 7 slices).

==============================  =====
Register                        Bits
==============================  =====
envelope layer bits             1344
layer counts                    672
previous pre-trigger count      336
drift delay line (16 BX)        2032
candidates and BX fields        575
settings copy, change mark      231
ghost comparison                672
survivors                       560
sort stages                     1118
BX fields, LCT word, output     103
==============================  =====

Each configuration field is read by the stage where it acts, so an LCT whose pre-trigger lies within
16 BX before a change can be formed from both settings. Validation uses the layer counts of BX n+d, so
a track whose hits all arrive in BX n is validated only if the drift delay is shorter than the stretch.
