Correlator design
=================

Segment input
-------------

Each segment input has its own ``lia_corr_input``, a chain of three units, and one ``lia_corr_history``
serves both inputs. The chain takes the word of capture BX m during BX m+1, reports its events in phase 7
of BX m+1 and hands the delivered pair of aligned BX t = m+D to the match unit on ``o_pair`` during BX t+2.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``lia_corr_capture``
     - Synchronizer (``lia_sync``) on every bit, sample line, sample-phase selection, stability check and
       transition pulses
   * - ``lia_corr_check``
     - Enable, format check of each slot, compaction, BXN check and the event pulse
   * - ``lia_corr_delay``
     - BX delay line with its valid bits, ``o_pair`` and the count of flushed segments
   * - ``lia_corr_history``
     - Low five bits of the BX number of the last 64 BX and the entry of BX m-diff for each input

The ``KIND`` parameter selects the format rules (``INPUT_ALCT`` or ``INPUT_CLCT``), and ``WIDTH`` is the
width of the word (32 or 40). Everything else is common to both inputs, because the valid bit is bit 0 and
the BXN the top five bits of each segment of either kind.

Pipeline
~~~~~~~~

Every stage is a register loaded in one fixed phase from one cycle of logic. A register that loads at the
end of phase q of BX m+1 presents its data from cycle 8m+q+9.

=============================  ============  ===========  ===================================================
Stage                          Loads at end  Data from    Logic
                               of phase      cycle
=============================  ============  ===========  ===================================================
synchronizer, two flops        every cycle   t+2          ``lia_sync``, pin sample t
sample line, 8 stages          every cycle   t+3 to t+10  the eight samples before the synchronizer output
transition pulses              every cycle   t+3          change of sample t, one-hot by t mod 8
taken and previous word        1             8m+10        samples 8m+p and 8m+p-1, selected by p
capture word, capture error    2             8m+11        compare, zero word when the two differ
slot flags, format errors      3             8m+12        enable, valid bit and format rules of each slot
compacted word                 4             8m+13        slot 1 moved to slot 0 when slot 0 is dropped
history entry, covered flag    5             8m+14        entry m-diff, depth compare
event pulse                    6             8m+15        BXN compare, counts, cleared after one cycle
delay line, stage 0            7             8m+16        shift of the compacted word
``o_pair``                     7             8m+8D+16     tap of stage D-1, or the compacted word for D = 0
=============================  ============  ===========  ===================================================

Each setting is read by the stage where it acts, and every read of capture BX m falls in BX m+1, so each
one is the value in effect during BX m+1 as the specification requires. The sample phase is read in phase
1, the enable in phase 3, the expected difference in phase 5 and the BXN check enable in phase 6. The BX
delay is read at every shift, so a word is placed by the D of BX m+1 and taken out by the D of BX m+D+1.
The two values differ only across a change of D, which flushes the word before it is taken out.

The longest paths are the 9-to-1 word selection with the 40-bit compare behind it in phases 1 and 2, the
64-to-1 history read, and the 30-bit population count of the flush. Each has a full cycle.

Capture
~~~~~~~

The synchronizer shows pin sample t in cycle t+2, and the sample line keeps it for eight more cycles. In
phase 1 of BX m+1 the synchronizer output is sample 8m+7 and stage k of the line is sample 8m+7-k, so the
word of sample 8m+p and the one before it are both at hand for every p. The selection is done in this one
phase, which is why a change of the sample phase applies to the word of capture BX c-1 without a gap or a
double capture.

The stability check compares the two words in phase 2. When they differ, the capture word is zero and the
capture error flag is set for the BX. The synchronizer and the sample line are reset to zero, so samples
before cycle 0 read as zero and the first word, that of capture BX 0, is compared with a zero sample. The
word selected in phase 1 of BX 0 is that of capture BX -1. It is all zero, so it delivers nothing and
reports no event.

The transition pulses compare the synchronizer output with the first stage of the line in every cycle,
whatever the enable. The result is registered as a one-hot vector indexed by the sample phase of the
sample, which is the phase of the cycle minus 2.

Check and compaction
~~~~~~~~~~~~~~~~~~~~

A slot is present when the input is enabled and its valid bit is set. In phase 3 each present slot is
checked against the rules of its kind, and the number of malformed slots is registered. An ALCT key at or
above ``NUM_WIRE_GROUPS`` is malformed. A CLCT is malformed with a key at or above ``NUM_HALF_STRIPS``, a
pattern above 4, or a layer count of 0 or above 6. A parameter beyond the range of the key field makes every
key acceptable. The capture error of the BX is registered in the same phase, gated by the enable.

In phase 4 the well-formed slots are compacted into the checked word, slot 0 first. A slot that is not
delivered is all zero in the checked word, so a delivered slot 1 always has a delivered slot 0. In phase 6
each delivered slot is compared with the history entry when the BXN check is enabled and the entry is
covered.

The event pulse ``o_events`` (``input_events_t``) is high in phase 7 of BX m+1 only and carries the
capture error, the format and BXN error counts and the number of delivered segments of capture BX m. Its
``flushed`` field is driven by the delay unit and pulses in phase 2 of a BX with a flush.

BXN history
~~~~~~~~~~~

``lia_corr_history`` keeps a 64-entry shift register of ``bxn[4:0]`` from the BX record of the fast
control. The record of BX m is published in phase 4 of BX m+1 and is shifted in at the end of that phase,
so in phase 5 of BX m+1 entry k holds BX m-k. The record phase of BX 0 carries no record and is skipped.
A depth counter counts the records since reset and saturates at 64. In BX m+1 it holds m+1, so BX m-diff
is covered when the depth exceeds diff.

In phase 5 each input's entry and covered flag are registered. They are held from phase 6 to phase 5 of
the next BX, and an uncovered entry reads as zero. The entries themselves are not reset, because no entry
beyond the depth is read.

BX delay and flush
~~~~~~~~~~~~~~~~~~

The delay line has 15 stages behind ``o_pair``, which together hold the 16 words that a delay of 15 needs.
At the end of phase 7 of BX k-1 the line shifts the checked word into stage 0, and ``o_pair`` loads the
checked word for D = 0 or stage D-1 otherwise. In BX k stage j therefore holds the word of capture BX
k-2-j, and ``o_pair`` holds that of capture BX k-2-D.

Each stage carries one valid bit per slot, reset to zero. The payload is not reset, and an absent slot of
``o_pair`` is forced to zero by its valid bit. At each shift the valid bits of every stage j with j >= D
are cleared, because those words have already been sent. The valid bits in the line therefore belong
exactly to the words still to be sent.

A flush pulse in phase 1 of BX c clears all valid bits of the line, and the number of valid bits it
cleared is reported in ``o_events.flushed`` in phase 2. These are the delivered segments of capture BX c-2
and earlier that have not reached ``o_pair``. The pair on ``o_pair`` during BX c has already been handed to
the match unit and is left to it. The word of capture BX c-1 is selected in the flush cycle itself, so it is
kept and passes with the new settings.

The sample line, the history and the transition pulses do not take part in a flush.

Assertions
~~~~~~~~~~

Each unit ends with concurrent assertions of its invariants: the checked word and ``o_pair`` are compacted
and absent slots are zero, the event pulse is high in phase 7 only and the flushed count only in the cycle
after a flush, ``o_pair`` changes only at the start of phase 0, the flush clears every valid bit, the flush
arrives in phase 1, the transition pulses are one-hot, a capture error leaves a zero word, and the history
outputs change only at the start of phase 6.

Matching and merge
------------------

The match unit (``lia_corr_match``) holds the ALCT window and the CLCT delay line, runs the two searches of
every BX and forms the LCTs of the CLCTs and of the ALCTs that leave the window. The merge unit
(``lia_corr_merge``) delays the CLCT-side LCTs by ``h`` BX, picks the two best LCTs of each aligned BX and
drives ``o_lct``. Both units work on BX ``k``, in which the pair of aligned BX ``k - 2`` is on the input
ports, the CLCTs of aligned BX ``u = k - 2 - h`` are matched and the ALCTs of aligned BX ``k - 2 - 2 h``
leave. Every register loads in one fixed phase, so the latency is ``2 h + 3`` BX at every occupancy.

Phase schedule
~~~~~~~~~~~~~~

A step listed under phase ``q`` is registered at the end of phase ``q`` and seen from phase ``q + 1``.

=====  ==================================================================================================
Phase  Step in BX ``k``
=====  ==================================================================================================
0      The window and the CLCT delay line shift by one. The ALCT pair enters the window at age 0 with
       its used flags clear, and the CLCTs due for matching are taken from the line (or from the input
       for ``h = 0``). The free flags (valid and not used) of the shifted window are registered in
       search order.
1      Search of ``clct0`` for the first free ALCT in search order. A flush acts in this phase.
2      Search of ``clct1`` on the same flags without the ALCT of ``clct0``. The ``clct0`` pick is
       mapped back to its window entry and that ALCT is selected.
3      The used flags of both picks are set, and the ALCT of ``clct1`` is selected.
4      The LCTs of both CLCTs are formed, including the shared ALCT. The pair at age ``2 h`` leaves,
       its free ALCTs give ALCT-only LCTs or unmatched counts, and its entry is cleared. Both LCT pairs
       are registered for the merge.
5      The merge candidates are registered, the CLCT-side LCTs formed ``h`` BX ago followed by the
       ALCT-only LCTs of this BX. The merge delay line shifts.
6      The best two candidates are registered.
7      ``o_lct`` loads the best two with the sync error bit.
=====  ==================================================================================================

The used flags of BX ``k`` are set in phase 3 and the leaving pair is read in phase 4, so the last match
that may take an ALCT acts before the ALCT leaves. The next BX's search reads the flags in its phase 0,
after both. The longest logic of a cycle is the search-order multiplexer with the shift in front of it
(phase 0), a priority pick over 30 candidates (phases 1 and 2), a one-hot selection of one ALCT among 30
(phases 2 and 3) or the sort of four LCTs by their 4-bit quality (phase 6).

Window and search order
~~~~~~~~~~~~~~~~~~~~~~~

The window has 15 pair entries, and entry ``a`` holds the ALCTs of aligned BX ``k - 2 - a`` after the
shift of BX ``k``. The CLCTs of aligned BX ``u`` reach ALCT BX ``s = u + d`` at age ``h - d``. A search
position ``p`` (0 to ``2 h``) names the ALCT BX in the order of the rule. Position 0 is age ``h``,
position ``2 j - 1`` is age ``h + j`` (``s = u - j``) and position ``2 j`` is age ``h - j``
(``s = u + j``). The free flags are registered as a 30-bit vector with slot ``i`` of position ``p`` at bit
``2 p + i``, so the first set bit is the ALCT that the rule picks. Positions above ``2 h`` are zero. The
same mapping, selected by ``h``, turns a one-hot pick back into a window entry.

A ``clct1`` that finds no free ALCT while ``clct0`` found one is matched with the ALCT of ``clct0``. That
ALCT's used flag is set once.

The CLCT delay line has eight pair entries, and entry ``j`` holds the CLCTs of aligned BX ``k - 3 - j``
before the shift of BX ``k``. At the shift, entry ``h - 1`` goes to the search and is cleared as it moves
to entry ``h``. A pair that leaves the window is cleared as well. Every valid segment in the window, the
line and the search register is therefore still waiting for its match or its exit. The eighth entry is
used only in the BX of a change of ``h``, whose new value already drives the shift of phase 0. It keeps
the pair that a shorter line would push out before the flush counts it.

Interface between the units
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Signal
     - Timing and contents
   * - ``o_clct_lcts``
     - LCTs of ``clct0`` and ``clct1`` of aligned BX ``k - 2 - h`` (matched or CLCT-only, zero when
       none), held from phase 5 of BX ``k`` to phase 4 of BX ``k + 1``. ``sync_error`` is zero.
   * - ``o_alct_lcts``
     - ALCT-only LCTs of slots 0 and 1 of aligned BX ``k - 2 - 2 h``, same timing.

Merge
~~~~~

The merge delay line has seven pair entries. In phase 5 the candidates are the input LCTs for ``h = 0``
and entry ``h - 1`` of the line otherwise, followed by the ALCT-only LCTs in slot order. The line then
shifts, and the entry just taken is cleared as it moves, so only LCTs still to be merged stay in it.

At most two candidates are valid, because a CLCT searches the ALCTs of its own BX first. The merge
therefore drops no LCT, and ``merge_events.lost`` counts only the LCTs dropped by a flush. In phase 6 each
candidate's place is the number of candidates with a higher quality plus the number before it with an
equal one, and the valid candidates at places 0 and 1 become ``lct0`` and ``lct1``. In phase 7 they load
``o_lct`` with ``i_sync_error`` in their ``sync_error`` bit. An absent LCT is zero. ``o_lct`` is not
cleared by a flush.

Event pulses
~~~~~~~~~~~~

Every count is registered and is non-zero in one cycle only. A count dated to BX ``d`` pulses between
phase 0 and phase 6 of BX ``d``, so that after the register at the counter boundary it reaches its
counter within BX ``d``.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Field
     - Cycle
     - Count
   * - ``match_events.clct_unmatched``
     - phase 5 of BX ``k``
     - CLCTs of aligned BX ``k - 2 - h`` without an LCT
   * - ``match_events.alct_unmatched``
     - phase 5 of BX ``k``
     - free ALCTs leaving the window with ``alct_only`` clear
   * - ``match_events.flushed``
     - phase 2 of BX ``c``
     - free ALCTs in the window and CLCTs in the delay line and the search register
   * - ``merge_events.lost``
     - phase 2 of BX ``c``
     - LCTs in the merge delay line
   * - ``merge_events.matched``, ``alct_only``, ``clct_only``
     - phase 0 of BX ``k + 1``
     - valid LCTs loaded into ``o_lct``, by quality (3 and above, 1, 2)

Flush
~~~~~

A flush pulse in phase 1 of BX ``c`` clears the window with its used flags, the CLCT delay line, the
search registers, the LCTs handed to the merge, the merge delay line and the merge candidates. The ALCT
and CLCT pairs taken in phase 0 of BX ``c`` belong to the match unit by then, so it counts them with the
rest. The match of BX ``c`` therefore finds nothing, the first LCTs of the new settings come from the pair
taken in BX ``c + 1``, and ``o_lct`` of BX ``c + 1`` is zero. Because every entry is cleared once it has
been used, the counts need no knowledge of the old half-width.

Assertions
~~~~~~~~~~

Both units end with concurrent assertions. The match unit checks that a used flag is never set on an
ALCT that is already used or absent, that the picks are one-hot, that window and line entries change only
at the shift or by being cleared, that every pair from age ``2 h`` on has left before the shift, that
line entries from ``h`` on are empty, that a flush leaves all state zero and that the input pairs are
compacted. The merge unit checks that at most two candidates are valid, that ``lct1`` is valid only with
``lct0`` and not better than it, that an absent LCT is zero, that ``o_lct`` changes only at the start of
phase 0, that a flush clears its delay line and that only LCTs still to be merged stay in it.

Configuration
-------------

``lia_corr_cfg`` holds the register map of the correlator behind the JTAG TAP. It is built like the
cathode block's unit from the common configuration units, and only the register bank, the counter map,
the two sticky flags and the flush detection are its own. The addresses and fields are in
``lia_corr_reg_pkg``, and ``sw/lia_corr_regs.h`` carries the same names and values.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Contents
   * - ``lia_cfg_access``
     - TAP with ``LIA_CORR_IDCODE`` and the write hold, common
   * - ``lia_corr_cfg_regs``
     - SCRATCH, ALCT_CTRL, CLCT_CTRL and MATCH_CTRL, the common ``lia_cfg_fast_regs`` (FAST_CTRL and
       ORBIT) and the common ``lia_cfg_write`` (load enables of each copy and ``lia_cfg_upset``)
   * - ``lia_corr_cfg_counters``
     - Event inputs registered at the boundary, the counter clears (``lia_cfg_clear``), the block and
       input counters and the common ``lia_cfg_strobe_counters``
   * - ``lia_corr_cfg_flag``
     - One triplicated sticky flag dated by BX, used for the sync error and the format error
   * - ``lia_corr_cfg_read``
     - Control word assembly and the common two-stage ``lia_cfg_read_stages``

``lia_cfg_fast_pkg`` holds the layout of FAST_CTRL and ORBIT, which is the same in every block, and the
functions that assemble their read words. The anode and cathode blocks use the same four common units.

Writes and commands
~~~~~~~~~~~~~~~~~~~

A committed write waits in the hold and is applied in phase 7, so the new value is in effect from phase 0
of the next BX. ``lia_cfg_write`` turns the address decode of the bank into one load enable per copy, so
each copy of the addressed ``lia_tmr_reg`` loads on its own copy of the apply strobe. A
write to COMMAND is registered into one-cycle pulses in phase 0 of the BX in which it takes effect: the
upset flag clear, ``clear_sync_error`` and ``clear_format_error``. Counter clears are described under
"Counters".

Each RW word is one ``lia_tmr_reg`` that stores only its defined fields.

==============  ==========  ==========
Register        Instances   Bits each
==============  ==========  ==========
SCRATCH         1           32
ALCT_CTRL       1           15
CLCT_CTRL       1           15
MATCH_CTRL      1           5
FAST_CTRL       1           9
ORBIT           1           24
==============  ==========  ==========

This is 100 configuration bits. The mismatch flags of instances not written in a cycle feed
``lia_cfg_upset``, so the upset flag sets three cycles after a correction and CNT_UPSET counts it one
cycle later.

Sync error and format error flags
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``lia_corr_cfg_flag`` gathers the set and clear requests of one BX and applies them together at the end of
phase 7, where a set wins. The flag register therefore changes only at the start of phase 0, and during BX
``k + 1`` it holds ``F(k)``. The merge unit copies it into the LCTs it loads into ``o_lct`` at the start of
the following BX, which gives ``F(j - 2)`` in the LCTs sent in BX ``j``.

The flag (``u_flag``) and the set and clear requests gathered during the BX (``u_pending``) are
``lia_tmr_reg`` instances that load in every cycle. Each copy computes its next value from its own votes,
so an upset or a transient on one copy's logic is corrected in the next cycle. Their corrections are not
counted. The request pulses and the COMMAND pulses that feed the unit are held once, so an upset of one of
them acts as one request.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Request of BX ``k``
     - Seen in
     - Source
   * - set, capture error or BXN error
     - phase 7
     - ``input_events_t`` of either input, for capture BX ``k - 1``
   * - set, BX0 error
     - phase 4
     - ``fast_events_t.bx0_error``, for a BX0 of BX ``k - 1``
   * - clear, resync
     - phase 7
     - ``bx_rec_t.resync``. The record seen in phase 7 of BX ``k`` is that of BX ``k - 1``, so the
       resync is taken in that phase only.
   * - clear, ``clear_sync_error``
     - phase 0
     - COMMAND pulse
   * - set, format error
     - phase 7
     - ``format_errors`` of either input
   * - clear, ``clear_format_error``
     - phase 0
     - COMMAND pulse

STATUS shows both flags, the upset flag and the BX0 error flag of the record as they stand.

Flush detection
~~~~~~~~~~~~~~~

The flush-relevant settings (sample phase, BX delay and enable of both inputs, ``half_width``,
``alct_only`` and ``clct_only``) are compared in every cycle with their values of the cycle before. Because
writes are applied in phase 7, a change shows in phase 0 of BX ``c``, and the flush pulse is registered
from it into phase 1 of BX ``c``. The copy of the cycle before is a ``lia_tmr_reg`` that loads in every
cycle, so a single upset of it cannot fake a change. Its corrections are not configuration corrections and
are not counted. A write that leaves these settings unchanged gives no pulse, and a change of the BXN
check or the fast control settings is not compared.

Counters
~~~~~~~~

The event inputs are registered at the boundary of ``lia_corr_cfg_counters``, and every counter is a
``lia_cfg_counter``. CNT_FLUSHED adds the flushed counts of both input units and of the match unit in one
increment. The LCT counters take the kinds counted by the merge unit as it loads ``o_lct``. Counter
addresses without a counter, strobes 2 and 4 among them, read as zero without flops.

A counter write applied in cycle ``8 c - 1`` must remove the counts dated before BX ``c`` and keep the
later ones, and a clear wins over an increment in the same cycle. The counts reach their counters at
different cycles, so the clear is timed per group. The write address stays in the hold until the next write,
so ``lia_cfg_clear`` decodes it with a delayed copy of the apply strobe, one cycle late for most counters
(parameter DELAY) and four cycles late for the counters marked in LATE (LATE_DELAY).

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Counters
     - Clear in cycle
     - Reason
   * - event and input counters
     - ``8 c``
     - the input events dated to BX ``c - 1`` pulse in its phase 7 and reach the counter in cycle ``8 c``,
       the LCTs sent in BX ``c`` reach it in cycle ``8 c + 1``
   * - CNT_TRANSITIONS, CNT_GLITCH, CNT_TOO_WIDE
     - ``8 c + 3``
     - a pin sample ``t`` reaches its counter in cycle ``t + 4``, so samples up to ``8 c - 1`` are removed
   * - CNT_UPSET
     - ``8 c + 2``
     - the common rule, corrections up to cycle ``8 c - 1`` are removed

Reads
~~~~~

The control area (addresses below 0x0100) and the counter area (0x0300 to 0x037F) are decoded in the first
read stage, which registers the control word, assembled from the voted ``corr_cfg_t``, and the addressed
counter. The second stage selects one of them or zero, so a read answers two cycles after its request and
returns the value in effect.
