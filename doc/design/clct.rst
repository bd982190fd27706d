Cathode pattern finder
======================

The cathode block (``lia_clct``) turns the comparator lines of its CFEBs into the two best CLCTs of every
BX. It has its own input, pattern and ghost units, and it takes the fast control, the TAP, the automatic
masking, the ghost cancellation, the best-two sort, the triplicated registers and the counters from the
units it shares with the anode block. Every stage of the trigger path is a register loaded in one fixed
phase from one cycle of logic, so the path needs no multicycle constraint and the latency from validation
to ``o_clct`` does not depend on the settings or on the occupancy.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``lia_fast`` (common)
     - Strobe filters, phase counter, BX counter and BX record. The L1A and test pulse inputs are tied
       low, and its settings are the ``fast`` field of ``clct_cfg_t``.
   * - ``lia_clct_input``
     - Settings of the previous BX, hold per CFEB, setting mask, automatic masking
       (``lia_input_automask``)
   * - ``lia_clct_input_sample``
     - Synchronizer, capture register and BX delay line of one CFEB, with its transition pulses
   * - ``lia_clct_triad``
     - Triad decoders of one CFEB and its triad count
   * - ``lia_clct_input_persist``
     - Mask delay and the one-shots of every half-strip
   * - ``lia_clct_pattern``
     - Validation and the candidate register
   * - ``lia_clct_pattern_count``, ``lia_clct_pattern_best``
     - Layer bits and counts, best pattern and pre-trigger
   * - ``lia_clct_pattern_drift``
     - Drift ring with its BX numbers and event pulses
   * - ``lia_clct_ghost_sort``
     - CLCT rank, ghost cancellation (``lia_ghost``), sort (``lia_best_two``), CLCT word and ``o_clct``
   * - ``lia_clct_cfg``
     - TAP and write hold (``lia_cfg_access``), register bank with upset detection (``lia_cfg_upset``),
       counters and their clears (``lia_cfg_clear``), read multiplexer and the automatic mask clear pulses

The types are in ``lia_common_pkg`` and ``lia_clct_pkg``, and the register map is in ``lia_clct_reg_pkg``.
The cathode modules import none of the anode's packages.

Pipeline
--------

A start bit of line ``c`` is taken in BX m at pin sample t = 8m+p, where p is the sample phase of its
CFEB. With the BX delay D it has aligned BX j = m+D, and a pre-trigger dated to aligned BX n is validated
in BX v = n+d. A register that loads at the end of phase q presents its data from the start of phase q+1.

=================================  =============  ===========  ==========================================
Stage                              Loads at end   Data from    Logic
                                   of phase       cycle
=================================  =============  ===========  ==========================================
synchronizer, two flops            every cycle    t+2          ``lia_sync``
capture register                   (p+2) mod 8    8m+p+3       sample of the CFEB's sample phase
delay line, first stage            2              8m+11        shift of the eight stages and flags
decoder state, bit j               3              8j+12        tap D, hold, decoder step
automask capture                   4              8j+13        start count, hot and stuck detection
mask delay, stages 1 to 3          3              8j+12, 20,   M(c, j) carried to the one-shots
                                                  28
decoder state, bit j+2             3              8j+28        triad of start j complete
one-shots (``o_persist``)          4              8j+29        mask, hit, count down
layer bits                         5              8j+30        OR of the selected offsets, 5 x 6 per key
layer counts                       6              8j+31        popcount of each pattern's 6 bits
best pattern, pre-trigger          7              8j+32        compare tree, thresholds, rising edge
ring, candidate (``o_cand``)       0              8v+33        ring write, read of v-d, validation
ghost comparison                   1              8v+34        neighbours in BX v and survivors of v-1
survivors                          2              8v+35        candidate kept if no neighbour beats it
sort stages 1 to 4                 3 to 6         8v+36..39    best-two merges, 8 levels for 224 keys
CLCT word                          7              8v+40        BX number, unused CLCT cleared
``o_clct``                         7              8v+48        output register, phase 0 of BX v+6
=================================  =============  ===========  ==========================================

Each setting is read by the stage where it acts. The sample phase is latched in phase 1 of the BX in which
the bit is taken, D is applied at the tap in phase 3 of BX j+1, the persistence in phase 4 of BX j+3 and
the patterns and pre-trigger settings in phases 5 to 7 of BX j+3. The drift delay, the validation settings
and the ghost distance are read in phases 0 and 1 of BX v+4, so all of them are those in effect during the
BX that the specification names.

Sampling and delay line
-----------------------

Each CFEB has its own ``lia_clct_input_sample``. The synchronizer shows pin sample t in cycle t+2, so the
capture register loads when the phase of the cycle minus 2 equals the latched sample phase. The sample
phase register loads at the end of phase 1. Every sample of BX m, also those of phases 6 and 7, which are
captured in BX m+1, therefore uses the phase in effect during BX m. The delay line shifts the capture
register into its first stage at the end of phase 2 of BX m+1, and stage D holds the bit from phase 3 of
BX m+1+D. The tap is selected by the D in effect in phase 3, which gives ``B(c, j)`` as the specification
defines it.

Two flags per CFEB travel down the line beside the 48 data bits.

=====================  =====================================================================================
Flag                   Meaning
=====================  =====================================================================================
real bit               The bit was taken at or after BX 0. An armed flag is set at the first shift after
                       reset and shifted in with every later bit, so a stage whose flag is clear holds a
                       reset bit, which reads 0.
phase change           The bit was taken with a sample phase other than that of the BX before. It is
                       computed when the sample phase is latched and captured with the data, so it reaches
                       the decoders with the first bit of the new phase for every D. The first latch after
                       reset raises no flag, because a reset bit has no sample phase.
=====================  =====================================================================================

The transition pulses compare each synchronized sample with that of the cycle before. The OR over the 48
lines is registered as a one-hot vector indexed by the sample phase of the sample, which is the phase of the
cycle minus 2. The comparison register is reset to zero, so samples before cycle 0 read as zero.

Triad decoders
--------------

Each line has a 3-bit state that loads only in phase 3, when the bit of aligned BX j is read in BX j+1.
The strip and half-strip bits are stored in one flop each per line.

=====================  ======================================================================================
State                  Next state on the bit read
=====================  ======================================================================================
``STATE_IDLE``         ``STATE_START`` on a 1, otherwise ``STATE_IDLE``.
``STATE_START``        Start bit taken at j. Goes to ``STATE_STRIP`` and stores the bit as ``s``.
``STATE_STRIP``        Goes to ``STATE_DONE`` and stores the bit as ``t``.
``STATE_DONE``         Triad of start j complete, for one BX. Acts as ``STATE_IDLE``.
``STATE_HELD``         ``STATE_HELD_ZERO`` on a real 0, otherwise ``STATE_HELD``.
``STATE_HELD_ZERO``    ``STATE_IDLE`` on a real 0, ``STATE_HELD`` on a 1, unchanged on a reset bit.
=====================  ======================================================================================

Reset loads ``STATE_HELD``. A hold replaces the state of every decoder of the CFEB by ``STATE_HELD`` for the
bit being read, so a triad in progress is dropped and the count of zeros restarts with that bit. The hold is
the phase change flag at the tap, ORed with a registered compare of the BX delay and enable in effect with
the values latched at the end of the BX before. In phase 3 of BX j+1 that compare covers BX j+1 against BX
j, as the specification requires for bit j.

The triad count of a CFEB is the number of decoders in ``STATE_DONE``, registered in phase 4. It counts
masked triads and those of a disabled CFEB as well.

Masks and one-shots
-------------------

The setting mask (hot mask OR not enable) is latched at the end of phase 7, so in phase 3 of BX j+1 it
holds the settings of BX j. It is ORed with the automatic mask bits as they stand in that cycle and enters
a three-stage delay that shifts in phase 3. The last stage holds ``M(c, j)`` when the triad of start j
ends. In phase 4 of BX j+3 it both blocks the triad's hit and clears the four one-shots of the line, so a
triad whose start bit was masked never contributes.

Each of the four half-strips of a line has a 4-bit one-shot. It loads the persistence (0 acts as 1) on a
hit, loads 0 when masked and otherwise counts down to 0. ``o_persist`` is the one-shot count not zero,
arranged by layer and half-strip ``h = 4 (8 f + q) + 2 s + t``.

Automatic masking
-----------------

The common ``lia_input_automask`` runs on the NL comparator lines with ``CAPTURE_PHASE`` 4 and
``HALF_WINDOW_DEFAULT`` 512 (half the reset window). Its edge input is ``STATE_START``, which shows the
start bit of aligned BX j in phase 4 of BX j+1, masked or not. The unit accumulates its stuck input in every
cycle, so the aligned bits are passed in phase 3 only and all ones in the other phases. A bit set by the
capture of aligned BX j, in phase 4 of BX j+1, masks from aligned BX j+1, and a clear pulse in phase 0 of BX
k removes the bit before the decode of aligned BX k-1. The mask bits and the half-window state are
``lia_tmr_reg`` instances, each line's count and seen-low bit carry a parity bit that blocks the line's
detection and drops its half-window when it fails, as in the anode block ("Automatic masking"), and the
count of newly set bits is added in three registered stages for CNT_AUTOMASKED.

Pattern counts and pre-trigger
------------------------------

For every key and pattern the layer bit is the OR of the persisted half-strips that the layer's mask
selects, with half-strips beyond either end of the layer read as 0. The six bits are registered in phase 5
and counted in phase 6. The best pattern of a key comes from a compare tree (4 against 3, 2 against 1, the
two winners, then pattern 0) in which the higher pattern wins a tie. In phase 7 the best count and pattern,
the qualification and the pre-trigger (qualified now and not in the BX before) are registered. A count of
the first three phase 7 cycles after reset keeps qualification off until aligned BX 0 reaches the stage.

Drift ring and validation
-------------------------

The ring holds 16 entries of NHS pre-trigger bits, a 5-bit BX number and an occupied flag. Everything
happens at the end of phase 0 of BX j+4. The entry of the write slot loads the pre-triggers of aligned BX j,
the entry of the read slot (write slot minus d, which holds BX j-d) is read and cleared, and the write slot
advances. With d = 0 the read slot is the write slot. The pre-triggers then bypass the ring straight to
validation, and the entry is cleared instead of written. The BX record of BX m is published only in phase 4
of BX m+1, so a two-stage history loaded in phase 0 supplies ``bxn(j)[4:0]`` in phase 0 of BX j+4.

A write that finds the occupied flag of its slot set loses a pre-trigger, and the skipped pulse goes to
CNT_SKIPPED. The pre-trigger pulse goes to CNT_PRETRIG when any key pre-triggers.

Validation compares the read bits with the best count and pattern of aligned BX v, which hold from
phase 0 to phase 7 of BX v+4. A key is a candidate when its count reaches max(``valid_threshold``, 1) and
its pattern reaches ``valid_min_pattern``. ``o_cand`` and ``o_cand_bxn`` load in phase 0 and hold for the
BX. An invalid candidate is all zero.

Ghost cancellation and sort
---------------------------

``lia_clct_ghost_sort`` ranks a candidate by ``{valid, layers, pattern}`` and passes the rank to the common
units, with their data lanes tied off. ``lia_ghost`` compares in phase 1 with ``MAX_DISTANCE`` 7 and
selects in phase 2. Its survivor register is also the previous-BX state, read by the comparison of BX v one
cycle before the survivors of BX v replace it. ``lia_best_two`` merges the survivors over 256 leaves (64 in
the two-CFEB build) with registers after merge levels 2, 4, 6 and 8 (2, 3, 5 and 6), loaded in phases 3 to
6. The right-hand input of each merge holds the higher keys and wins a tie, which gives the order
``{layers, pattern, key}`` of the specification.

The CLCT word is formed in phase 7 with the BX number registered from ``o_cand_bxn`` in phase 1, and an
absent CLCT is cleared. The output register loads it in phase 7 of the next BX, so ``o_clct`` changes at
the start of phase 0 of BX v+6, and the number of valid CLCTs pulses in that cycle for CNT_CLCT.

Configuration
-------------

``lia_clct_cfg`` has the structure of the anode block's unit, described in "Configuration and monitoring".
The TAP and the write hold are the common ``lia_cfg_access`` with ``LIA_CLCT_IDCODE``, and the upset
detection and counter clears are the common ``lia_cfg_upset`` and ``lia_cfg_clear``. The load enables of
each copy, FAST_CTRL and ORBIT, the glitch and too-wide counters and the two read stages are the common
``lia_cfg_write``, ``lia_cfg_fast_regs``, ``lia_cfg_strobe_counters`` and ``lia_cfg_read_stages``, shared
with the anode block and the correlator. A committed write waits in the hold and is applied in phase 7,
so the value is in effect from the next phase 0. Writes to COMMAND and AUTOMASK become one-cycle pulses
in phase 0. The read multiplexer has two registered stages. The first selects one word in each area
(control registers and CFEB settings, patterns, mask words, counters) and the second selects the area, so
a read answers two cycles after its request.

Each RW word of the register bank is one ``lia_tmr_reg`` that stores only its defined fields.

==================  ===========================  ==========
Register            Instances                    Bits each
==================  ===========================  ==========
SCRATCH             1                            32
INPUT_CTRL          1                            4
AUTOMASK_CTRL       1                            23
TRIG_CTRL           1                            19
FAST_CTRL           1                            9
ORBIT               1                            24
CFEB_CTRL           NUM_CFEBS                    7
PATTERN             30                           11
HOT_MASK            ceil(NL / 32)                32, the last word fewer
==================  ===========================  ==========

This is 826 bits at seven CFEBs. The mismatch flags of instances not loaded in a cycle are registered, ORed
and registered again, so the upset flag sets three cycles after a correction and CNT_UPSET counts it a
cycle later. The clear of CNT_UPSET is delayed by the same three cycles and the clear of the upset flag,
which comes one cycle later, by two, so both remove exactly the corrections up to the cycle of the write.
Every counter is a ``lia_cfg_counter`` behind registered event inputs. The CFEB counters are generated for
the CFEBs present, and the addresses of absent CFEBs and strobes 2 and 4 read as zero without flops.

Triplication and resets
-----------------------

The triplicated state is the register bank, the upset flag, the automatic mask bits and half-window state,
the write request of the TAP, the pending flag of the write hold and, in ``lia_fast``, the phase counter, the BX counter, the resync candidate
and the start flag. The free BX index and the L1A counter of
``lia_fast`` are not used by the cathode block and are removed by synthesis. Only the register bank counts
its corrections. Each copy of a triplicated register votes the three copies and loads on its own load
enable, as in the anode block ("Configuration and monitoring", "Triplication and counters"), and each copy
of the TAP's write request and of the pending flag drives the load enables of one copy of the register
bank.

Every register of the block has a synchronous reset, the data registers of the trigger path included. The
synchronizers reset to zero, so the comparator lines, strobes and TAP pins are inactive in reset, and
``o_clct`` is zero from the first edge with ``i_rst_n`` low. Reset puts the decoders in ``STATE_HELD``,
clears the real-bit and phase flags, loads the previous-BX settings with their reset values and makes the
automatic mask's capture of BX 0 close an empty half-window. The TAP controller and its shift state are also
reset by ``i_trst_n`` and by Test-Logic-Reset.

Storage
-------

The total below is the register count of ``make synth-clct`` at seven CFEBs, and its split by unit was
read from the hierarchical register names of that netlist. Triplicated registers count all three copies.

================================  =======  =============
Unit                              Flops    Triplicated
================================  =======  =============
sampling and decoders (7 CFEBs)   5,911    0
previous-BX settings and mask     371      0
automatic masking                 3,931    1,101
mask delay and one-shots          6,384    0
layer bits and counts             10,080   0
best pattern and pre-trigger      1,794    0
drift ring                        3,696    0
candidates                        1,573    0
ghost cancellation                3,360    0
sort stages                       1,453    0
CLCT word and output              89       0
configuration                     5,747    2,480
fast control                      157      87
total                             44,546   3,668
================================  =======  =============
