Liathach-CORR interface specification
=====================================

The correlator ``lia_corr`` pairs the anode LCTs (ALCTs) and the cathode CLCTs of one cathode strip chamber
in time and sends at most two correlated LCTs per bunch crossing (BX) to the track finder, at a fixed
latency and with no dead time. It is a block of its own, with its own top level, register map and register
header (``sw/lia_corr_regs.h``). It takes the ALCT word of the anode block (``doc/interface.rst``, "LCT
word") and the CLCT word of the cathode block (``doc/clct_interface.rst``, "CLCT word"), and it shares the
clock, time base, fast control and configuration access of those blocks. This document defines what is seen
at its ports and registers. The testbench and its reference model are written from it, and where the design
and this document disagree the design is changed.

In this document an LCT is the correlator's output. The top parameters ``NUM_WIRE_GROUPS`` (112) and
``NUM_HALF_STRIPS`` (224) set the key ranges that the format check accepts.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 6 14 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_clk``
     - in
     - 1
     - 320 MHz clock, eight cycles per BX.
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous active-low reset of the whole block.
   * - ``i_alct``
     - in
     - 32
     - Two ALCTs, asynchronous levels that change at most once per BX.
   * - ``i_clct``
     - in
     - 40
     - Two CLCTs, asynchronous levels that change at most once per BX.
   * - ``i_bx0``, ``i_bc_reset``, ``i_resync``
     - in
     - 1 each
     - Fast control strobes, asynchronous pulses, nominally four samples wide.
   * - ``i_tck``, ``i_tms``, ``i_tdi``, ``i_trst_n``
     - in
     - 1 each
     - JTAG, oversampled in ``i_clk``. TCK must stay high and low for at least 8 cycles each (20 MHz).
   * - ``o_tdo``, ``o_tdo_en``
     - out
     - 1 each
     - JTAG data out and its enable (high in Shift-IR and Shift-DR).
   * - ``o_lct``
     - out
     - 64
     - The two LCTs ``{lct1, lct0}`` of the current BX, changing at the start of phase 0.
   * - ``o_bx_strobe``
     - out
     - 1
     - High in every cycle of phase 0, and during reset.

Time base
---------

The time base is that of the anode block (``doc/interface.rst``, "Time base"). Cycle 0 is the first cycle in
which ``i_rst_n`` is high. Cycle ``t`` has phase ``t mod 8`` and belongs to BX ``m = t / 8``. Pin sample
``t`` is the value of an asynchronous input during cycle ``t``, and samples before cycle 0 read as zero.
``bxn(m)`` is the BX counter value of BX ``m`` as defined there, with the orbit length, offset, BC reset and
automatic resync of the fast control.

A setting "in effect during BX ``m``" is the register value that holds in cycles ``8 m`` to ``8 m + 7``.
Register writes take effect at a BX boundary, as given in "Configuration access".

Segment input
-------------

Segment words
~~~~~~~~~~~~~

``i_alct`` carries ``{alct1, alct0}`` and ``i_clct`` carries ``{clct1, clct0}``. Each segment has a valid
bit. A segment whose valid bit is low is absent, whatever its other bits.

.. list-table:: ALCT, 16 bits, ``alct0`` in ``i_alct[15:0]``
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 15:11
     - ``bxn``
     - low five bits of the sender's BX number
   * - 10:4
     - ``key``
     - key wire group
   * - 3
     - ``accel``
     - accelerator pattern
   * - 2:1
     - ``quality``
     - 0 to 3
   * - 0
     - ``valid``
     - ALCT present

.. list-table:: CLCT, 20 bits, ``clct0`` in ``i_clct[19:0]``
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 19:15
     - ``bxn``
     - low five bits of the sender's BX number
   * - 14:7
     - ``key``
     - key half-strip
   * - 6:4
     - ``pattern``
     - pattern number
   * - 3:1
     - ``layers``
     - number of layers hit
   * - 0
     - ``valid``
     - CLCT present

Capture
~~~~~~~

Each input has a sample phase ``p`` (0 to 7), a BX delay ``D`` (0 to 15), an enable, a BXN check enable and
an expected BXN difference ``diff`` (0 to 63), in ``ALCT_CTRL`` and ``CLCT_CTRL``. Every setting that applies
to capture BX ``m`` is the one in effect during BX ``m + 1``.

The word taken in capture BX ``m`` is pin sample ``8 m + p`` of all bits of the input. It is stable when it
equals pin sample ``8 m + p - 1`` in every bit. A word that is not stable was caught in transition: the
word of BX ``m`` is replaced by zero, a capture error is counted in ``CNT_CAPTURE_ERROR`` of the input and
the sync error flag is set.

Each input has eight transition counters, one per sample phase. For every pin sample ``t``, counter
``t mod 8`` of the input increments when any bit of the input differs between samples ``t - 1`` and ``t``.
A sender that changes its word between samples ``8 m + q - 1`` and ``8 m + q`` in every BX is best taken
at a sample phase far from ``q``, which is what software reads from these counters. The transition counters
run whether or not the input is enabled.

A disabled input delivers no segment, and no capture, format or BXN error of it is counted or flagged.

Format check and compaction
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each present segment of a stable word of an enabled input is checked on its own. An ALCT is malformed when
its key is ``NUM_WIRE_GROUPS`` or more. A CLCT is malformed when its key is ``NUM_HALF_STRIPS`` or more, its
pattern is above 4, or its layers are 0 or above 6. A malformed segment is dropped, counted in
``CNT_FORMAT_ERROR`` of the input (one count per segment) and sets the format error flag.

The well-formed segments of the word are then compacted: when slot 0 is absent or malformed and slot 1 is
well formed, the segment of slot 1 moves to slot 0. After compaction slot 1 holds a segment only when slot 0
does. These are the delivered segments of capture BX ``m``. Each is counted in ``CNT_ALCT_IN`` or
``CNT_CLCT_IN``. Every rule below speaks of delivered segments and of their slots after compaction.

BXN check
~~~~~~~~~

With the BXN check enabled, each delivered segment of capture BX ``m`` is checked when ``m >= diff``. It must
carry ``bxn(m - diff)[4:0]`` in its ``bxn`` field. The user sets ``diff`` to the sender's latency plus the
cable delay. A mismatch is counted in ``CNT_BXN_ERROR`` of the input (one count per segment) and sets the
sync error flag. The segment is still used. For ``m < diff`` no segment is checked, because BX ``m - diff``
lies before reset.

Note that ``bxn(m - diff)`` is the value the counter had in that BX, so a BC reset or an automatic resync
between the segment's BX and its capture causes no false mismatch.

Alignment
~~~~~~~~~

The aligned BX of a delivered segment is ``t = m + D``, with ``m`` its capture BX and ``D`` its input's BX
delay. The user sets the two delays so that the ALCT and the CLCT of one track have the same aligned BX. With
both blocks on one chip, for example, an anode drift delay of 3 and a cathode drift delay of 2 give an ALCT
delay one more than the CLCT delay.

Matching
--------

The window half-width ``h`` (``half_width``, 0 to 7) lets the CLCTs of aligned BX ``t`` pair with the ALCTs
of aligned BX ``s`` for ``|s - t| <= h``.

Every delivered ALCT is free until a CLCT takes it. The CLCTs are matched one aligned BX at a time, in
increasing order of ``t``, and within aligned BX ``t`` ``clct0`` first. A CLCT takes the first free ALCT in
the order

``s = t, t - 1, t + 1, t - 2, t + 2, ..., t - h, t + h``, and within one ``s`` slot 0 before slot 1.

The ALCT it takes is no longer free. A ``clct1`` that finds no free ALCT while ``clct0`` of the same BX took
one is paired with the ALCT that ``clct0`` took, and that ALCT appears in both LCTs. This is the only case
in which a segment is in two LCTs.

A CLCT that finds no ALCT is a CLCT-only LCT when ``clct_only`` is set, and is counted in
``CNT_CLCT_UNMATCHED`` otherwise. An ALCT never waits for a CLCT: an ALCT of aligned BX ``s`` that is still
free after the CLCTs of aligned BX ``s + h`` have been matched is an ALCT-only LCT of aligned BX ``s`` when
``alct_only`` is set, and is counted in ``CNT_ALCT_UNMATCHED`` otherwise.

The rule gives the invariant of the block. Every delivered CLCT is in exactly one LCT, or is counted as
unmatched, or is counted as flushed ("Changes of setting"). Every delivered ALCT is taken by at most one
CLCT's search and is in an LCT (taken or ALCT-only), or is counted as unmatched, or is counted as flushed.
An LCT formed before a change of setting can still be lost to it, where it is counted.

Quality
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Quality
     - LCT
   * - 0
     - none
   * - 1
     - ALCT-only
   * - 2
     - CLCT-only
   * - 3
     - matched, with an ALCT whose ``accel`` is set
   * - 4 to 15
     - matched, with an ALCT whose ``accel`` is clear: ``4 + 4 a + c``, where ``a = max(quality, 1) - 1``
       of the ALCT and ``c = min(max(layers, 3), 6) - 3`` of the CLCT

Merge
~~~~~

The LCTs of aligned BX ``t`` are the LCTs of the CLCTs of ``t`` (matched or CLCT-only) and the ALCT-only LCTs
of the ALCTs of ``t``. Of these, at most four, the two with the highest quality are sent as ``lct0`` (the
better) and ``lct1``. Ties go in the order: the LCT of ``clct0``, of ``clct1``, the ALCT-only LCT of slot 0,
of slot 1. Every further LCT would be lost and counted in ``CNT_LCT_LOST``. Note that this cannot happen: a
CLCT searches the ALCTs of its own BX first, so an ALCT of aligned BX ``t`` is still free after the CLCTs of
``t`` have been matched only when each of them took another ALCT of ``t``, and at most two LCTs of one aligned
BX are ever formed. ``CNT_LCT_LOST`` therefore counts the LCTs lost to a change of setting.

LCT word
~~~~~~~~

.. list-table:: LCT, 32 bits, ``lct0`` in ``o_lct[31:0]`` and ``lct1`` in ``o_lct[63:32]``
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Meaning
   * - 31
     - ``valid``
     - LCT present
   * - 30:27
     - ``quality``
     - as in "Quality"
   * - 26:20
     - ``wg_key``
     - the ALCT's key, zero for a CLCT-only LCT
   * - 19:12
     - ``hs_key``
     - the CLCT's key, zero for an ALCT-only LCT
   * - 11:9
     - ``pattern``
     - the CLCT's pattern, zero for an ALCT-only LCT
   * - 8
     - ``accel``
     - the ALCT's ``accel``, zero for a CLCT-only LCT
   * - 7:3
     - ``bxn``
     - the CLCT's ``bxn``, or the ALCT's for an ALCT-only LCT
   * - 2
     - ``sync_error``
     - the sync error flag, as given in "Sync error flag"
   * - 1:0
     - zero
     -

An absent LCT is all zero. ``lct1`` is valid only when ``lct0`` is. A matched LCT carries its CLCT's
``bxn`` even when its ALCT came from a neighbouring aligned BX, so every LCT of aligned BX ``t`` carries the
BXN of ``t`` as the inputs give it.

Latency
-------

The LCTs of aligned BX ``t`` are on ``o_lct`` throughout BX ``t + 2 h + 3``, that is in cycles
``8 (t + 2 h + 3)`` to ``8 (t + 2 h + 3) + 7``, at every occupancy, with no dead time. ``o_lct`` is zero in
a BX with no LCT. A segment of capture BX ``m`` with delay ``D`` thus leaves in BX ``m + D + 2 h + 3``.

The steps of one aligned BX ``t`` are dated as follows. They matter for the counters and for changes of
setting.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Step
     - BX
   * - capture, format check, BXN check of capture BX ``m``; counts of capture, format and BXN errors and of
       delivered segments
     - ``m + 1``
   * - matching of the CLCTs of aligned BX ``t``; their LCTs formed, unmatched CLCTs counted
     - ``t + h + 2``
   * - ALCTs of aligned BX ``t`` leave; ALCT-only LCTs formed, unmatched ALCTs counted
     - ``t + 2 h + 2``
   * - merge of aligned BX ``t``; lost LCTs counted
     - ``t + 2 h + 2``
   * - LCTs of aligned BX ``t`` on ``o_lct``; sent LCTs counted
     - ``t + 2 h + 3``

Sync error flag
---------------

The sync error flag is sticky. It is set by a capture error or a BXN mismatch on either input, dated to BX
``m + 1`` for capture BX ``m``, and by a BX0 error of the fast control, dated to BX ``m + 1`` for a BX0 of BX
``m``. It is cleared by a resync, dated to BX ``m + 1`` for a resync of BX ``m``, and by a write of
``COMMAND`` with ``clear_sync_error`` set, dated to the BX in which the write takes effect. With ``F(k)``
the flag after BX ``k`` and ``F(-1) = 0``,

``F(k) = (F(k - 1) and not clear(k)) or set(k)``,

so a set wins over a clear dated to the same BX. Every LCT sent in BX ``j`` carries ``F(j - 2)`` in its
``sync_error`` bit. ``STATUS`` shows the flag as it stands.

The format error flag is sticky in the same way. It is set by a malformed segment, dated to BX ``m + 1``,
and cleared only by a write of ``COMMAND`` with ``clear_format_error`` set. It is shown in ``STATUS`` and is
not carried in the LCTs.

Both flags, and the set and clear requests gathered during a BX, are triplicated and corrected in the next
cycle. A single upset of them therefore never sets or clears a flag and reaches no LCT. The registers that
carry an input's segments and the results of its checks are held once, so an upset there can look like an
error of that input and then sets a flag like one.

Changes of setting
------------------

A change of the sample phase, BX delay or enable of either input, of ``half_width``, of ``alct_only`` or of
``clct_only`` flushes everything taken before it. Let the changed value be in effect from BX ``c``. A write
that leaves every one of these values unchanged flushes nothing.

* The LCTs on ``o_lct`` up to and including BX ``c`` are those of the old settings.
* From BX ``c + 1`` on, ``o_lct`` carries only LCTs formed from the segments of capture BX ``c - 1`` and
  later, by the rules above with the new settings, as if no segment of capture BX ``c - 2`` or earlier had
  been delivered.
* Every delivered segment of capture BX ``c - 2`` or earlier that is in no LCT formed before BX ``c`` and was
  not counted as unmatched before BX ``c`` is counted once in ``CNT_FLUSHED``.
* Every LCT formed before BX ``c`` and not sent by BX ``c`` is lost and counted in ``CNT_LCT_LOST``.

With the old half-width ``h'``, the LCTs of the old settings of aligned BX ``c - 2 - 2 h'`` and later are
therefore not sent. With the new delays ``D_A`` and ``D_C``, no LCT of the new settings has an aligned BX
below ``c - 1 + min(D_A, D_C)``, and an LCT of the new settings whose window reaches a segment of capture BX
``c - 2`` or earlier is formed without that segment. The settings of the BXN check, the fast control and
the counters are not part of this rule, and a change of them flushes nothing.

Fast control
------------

The fast control is the anode block's (``doc/interface.rst``, "Fast control"), with the BX0, BC reset and
resync strobes only. Their filters, glitch and too-wide counts, the BX counter with orbit length and offset,
BC reset, the BX0 check with its error count and flag, and automatic resync behave as there. Resync clears
the BX0 error flag and the automatic resync candidate. The block has no L1A counter.
The synchronizers, the filters, the accepted strobes and their dating, the BX counter, the candidate
and the BX0 error flag are held three times as there, so an upset of one copy is corrected in the next
cycle and no strobe is lost or acts twice. The record of a BX, the pulse that counts a BX0 error and
``o_bx_strobe`` are held three times as there, so an upset of one copy changes no output.

Configuration access
--------------------

The TAP, its instructions, its rules and the effects of single upsets in it are those of the anode block
(``doc/interface.rst``, "Configuration access"), with the IDCODE ``{4'h1, 16'hC022, 11'h000, 1'b1}``,
whose fields are placeholders as in the anode block.

A register write takes effect at a BX boundary. Let ``t`` be the pin sample at which TCK is first low after
the rising TCK edge that entered Update-DR of a committed WRITE or WRITE_INC. The written value is in
effect from the first phase-0 cycle ``c`` with ``c >= t + 5``, that is from BX ``ceil((t + 5) / 8)``. A
read returns the value in effect.

Every configuration bit is stored three times and the logic uses the majority. In every cycle without a
write, each copy that differs from the majority is rewritten with it. Each cycle with such a correction
increments ``CNT_UPSET`` once and sets the sticky upset flag. A write and a correction in one cycle give
the written value and count nothing. A correction in the cycle in which the upset flag is cleared leaves it
set.

The fast control (its strobe synchronizers and filters, the register that gathers the strobes of a BX,
the phase and BX counters, the BX0 error flag, the record of each BX and ``o_bx_strobe``), the TAP (its
pin synchronizers, controller state, instruction and its shift register, shift count, address, TCK edge
detector and write request), the pending flag of a register write, the upset flag and the sync and format
error flags with their gathered requests are triplicated in the same way without counting. Each copy
forms its next value from the majority of the three and its own copy of the inputs, so a single upset of
one copy is corrected in the next cycle and reaches no output.

.. list-table:: State held once
   :header-rows: 1
   :widths: 30 70

   * - State
     - Effect of one upset, and why it is held once
   * - Capture, check and delay registers of one input, and the BXN history
     - One segment is lost or wrong, or the upset looks like an error of that input, which is counted
       and sets the sync or format error flag as a real one would. The flags exist to report such
       errors, and the registers are rewritten every BX.
   * - Match and merge pipeline, used flags
     - The LCTs of one aligned BX.
   * - Pending register write (address and data), TAP data shift register, read data, TDO and write
       latches
     - One register access. An upset during an ADDRESS scan moves the following writes of a burst,
       which software finds by reading the address back.
   * - Correction and upset pulses ahead of the upset flag, command and resync pulses
     - One extra count in ``CNT_UPSET`` and a set upset flag, or one clear of a flag.
   * - Counters (``CNT`` registers)
     - One count, until the counter is cleared. They are monitoring only.

The settings and the voted phase outside the fast control reach all three copies of the state they load
as one signal, so a transient on one of these nets at a clock edge can write one wrong value into every
copy.

Register map
------------

Addresses are 16-bit word addresses and data are 32 bits. Unused addresses and bits read as zero and
ignore writes. RW registers are triplicated and reset to the values shown.

.. list-table::
   :header-rows: 1
   :widths: 12 20 8 60

   * - Address
     - Register
     - Access
     - Fields (reset value)
   * - 0x0000
     - ID
     - RO
     - ``{8'h43, 8'h52, 8'h00, 8'h01}``
   * - 0x0001
     - SCRATCH
     - RW
     - [31:0] (0)
   * - 0x0002
     - STATUS
     - RO
     - [0] BX0 error flag, [1] upset flag, [2] sync error flag, [3] format error flag
   * - 0x0003
     - COMMAND
     - WO
     - [0] clear upset flag, [1] ``clear_sync_error``, [2] ``clear_format_error``. COMMAND reads as zero.
   * - 0x0010
     - ALCT_CTRL
     - RW
     - [2:0] sample_phase (0), [7:4] bx_delay (0), [8] enable (1), [9] bxn_check (0), [21:16] bxn_diff (0)
   * - 0x0011
     - CLCT_CTRL
     - RW
     - as ``ALCT_CTRL``, for the CLCT input
   * - 0x0020
     - MATCH_CTRL
     - RW
     - [2:0] half_width (1), [4] alct_only (0), [5] clct_only (0)
   * - 0x0030
     - FAST_CTRL
     - RW
     - [3:0] strobe_min_width (2), [7:4] strobe_max_width (6), [8] auto_resync (0)
   * - 0x0031
     - ORBIT
     - RW
     - [11:0] orbit_length (3564), [27:16] bxn_offset (0)
   * - 0x0300
     - CNT_ALCT_IN
     - RO, WC
     - delivered ALCTs
   * - 0x0301
     - CNT_CLCT_IN
     - RO, WC
     - delivered CLCTs
   * - 0x0302
     - CNT_LCT_MATCHED
     - RO, WC
     - matched LCTs sent
   * - 0x0303
     - CNT_LCT_ALCT_ONLY
     - RO, WC
     - ALCT-only LCTs sent
   * - 0x0304
     - CNT_LCT_CLCT_ONLY
     - RO, WC
     - CLCT-only LCTs sent
   * - 0x0305
     - CNT_ALCT_UNMATCHED
     - RO, WC
     - ALCTs counted as unmatched
   * - 0x0306
     - CNT_CLCT_UNMATCHED
     - RO, WC
     - CLCTs counted as unmatched
   * - 0x0307
     - CNT_LCT_LOST
     - RO, WC
     - LCTs lost to a change of setting (or in the merge, which cannot happen)
   * - 0x0308
     - CNT_FLUSHED
     - RO, WC
     - segments of both inputs flushed by a change of setting
   * - 0x0309
     - CNT_BX0_ERROR
     - RO, WC
     - BX0 errors
   * - 0x030A
     - CNT_UPSET
     - RO, WC
     - cycles with a configuration correction
   * - 0x0310 + i
     - CNT_GLITCH
     - RO, WC
     - glitches of strobe ``i``
   * - 0x0318 + i
     - CNT_TOO_WIDE
     - RO, WC
     - too-wide pulses of strobe ``i``
   * - 0x0320 + n
     - CNT_CAPTURE_ERROR
     - RO, WC
     - capture errors of input ``n``
   * - 0x0322 + n
     - CNT_FORMAT_ERROR
     - RO, WC
     - malformed segments of input ``n``
   * - 0x0324 + n
     - CNT_BXN_ERROR
     - RO, WC
     - BXN mismatches of input ``n``
   * - 0x0340 + 8 n + q
     - CNT_TRANSITIONS
     - RO, WC
     - transitions of input ``n`` at sample phase ``q``

The input index ``n`` is 0 for the ALCT input and 1 for the CLCT input. The strobe index ``i`` is 0 for BX0, 1
for BC reset and 3 for resync, as in the anode block, and indices 2 and 4 read as zero. The counters are 32
bits and saturate. A write of any value clears a counter, and a clear wins over an increment in the same
cycle. A counter write in effect from BX ``c`` removes the counts dated to BX ``c - 1`` and earlier and keeps
those dated to BX ``c`` and later, with the dating of "Latency" and "Sync error flag". For the transition,
glitch and too-wide counters the boundary is pin sample ``8 c``: a transition of sample ``t``, or a glitch or
too-wide pulse decided at sample ``t``, is removed for ``t < 8 c`` and kept otherwise. For ``CNT_UPSET`` it is
cycle ``8 c`` alike. The LCT counters count the valid LCTs on ``o_lct`` by kind, so a ``clct1`` that shares
the ALCT of ``clct0`` counts as a matched LCT. A register is read as it stands when the read is captured, so a
counter read under traffic may be a few BX behind. The register header ``sw/lia_corr_regs.h`` lists the same
addresses and fields for software.

Resets
------

``i_rst_n`` resets all control state, loads the reset values of the register map and resets the TAP. While
``i_rst_n`` is low no port accepts a transfer: the strobes, the segment inputs and the TAP pins are held
inactive. From the first clock edge with ``i_rst_n`` low, ``o_tdo_en`` is low and ``o_lct`` is zero. A
strobe, a segment sample or a TCK edge sampled in cycle 0 is taken as usual, so the first word taken is that
of capture BX 0, and pin sample ``-1`` that it is compared with reads as zero. After reset no segment is
delivered before capture BX 0, and the BXN check starts as given in "BXN check".

A TAP reset, by ``i_trst_n`` or by five TCK with TMS high, resets the TAP controller, its instruction and
its shift state alone. ``i_rst_n`` sets the address to 0, and a TAP reset keeps it. Configuration, counters
and the trigger path keep running, and a TAP access can start in the first TCK cycle after it.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Register write and scrub in one cycle
     - The written value is stored in all copies, and no correction is counted.
   * - Counter clear and increment in one cycle
     - The counter is zero afterwards.
   * - Flag set and flag clear (a ``COMMAND`` write or a resync) dated to one BX
     - The flag is set.
   * - Resync and BX0 error in one BX
     - The resync acts first, so the BX0 error sets the BX0 error flag and the sync error flag again.
   * - BC reset and BX0 dated to one BX
     - The BX0 is checked after the BC reset, so it matches.
   * - Setting change and a segment in the same BX
     - As given in "Changes of setting": the segment belongs to the old settings when its capture BX is
       ``c - 2`` or earlier and to the new ones otherwise.
   * - Two CLCTs of one BX want the same ALCT
     - ``clct0`` takes it. ``clct1`` takes the next free ALCT in its order, or shares the ALCT of ``clct0``
       when none is free.
   * - CLCTs of two aligned BX want the same ALCT
     - The CLCT of the earlier aligned BX takes it.
   * - An ALCT leaves the window in the BX in which the last CLCTs that may take it are matched
     - The match acts first. The ALCT is an ALCT-only LCT or unmatched only when those CLCTs leave it free.
   * - Two LCTs of one aligned BX in the wrong order, such as a ``clct1`` match of higher quality than the
       ``clct0`` match
     - The LCT of higher quality is ``lct0``, with the tie order of "Merge".
