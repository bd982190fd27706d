Liathach-CLCT interface specification
=====================================

The cathode pattern finder ``lia_clct`` finds cathode track segments (CLCTs) in one cathode strip chamber
from the comparator outputs of its cathode front-end boards (CFEBs), and sends the best two in every
bunch crossing (BX) at a fixed latency. It is a block of its own, with its own top level, register map and
register header (``sw/lia_clct_regs.h``), and it shares the clock, time base, fast control and
configuration access of the anode block (``doc/interface.rst``). Its output word is meant to be read by a
correlator block. This document defines what is seen at its ports and registers. The testbench and its
reference model are written from it, and where the design and this document disagree the design is
changed.

A CFEB serves 16 strips by six layers. The top parameter ``NUM_CFEBS`` is 7 for the full chamber and 2 for
the reduced build used in layout. In this document NL = 48 * NUM_CFEBS is the number of comparator lines
and NHS = 32 * NUM_CFEBS the number of half-strips in a layer (224 at seven CFEBs).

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
   * - ``i_comparator``
     - in
     - NL
     - Comparator triad lines, asynchronous levels. Line numbering is given below.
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
   * - ``o_clct``
     - out
     - 40
     - The two CLCTs of the current BX, changing at the start of phase 0.
   * - ``o_bx_strobe``
     - out
     - 1
     - High in every cycle of phase 0, and during reset.

Line ``c`` belongs to CFEB ``f = c / 48``, layer ``L = (c / 8) mod 6`` and distrip ``q = c mod 8``, so
``c = (6 f + L) * 8 + q``. A distrip covers two strips and four half-strips. The half-strip
``h = 4 (8 f + q) + 2 s + t`` of layer ``L``, with ``s`` and ``t`` from 0 to 1, is half-strip ``t`` of strip
``s`` of the distrip. Half-strips run from 0 to NHS - 1 in every layer, and CFEB boundaries play no part in
the pattern finder.

Time base
---------

The time base is that of the anode block. Cycle 0 is the first cycle in which ``i_rst_n`` is high. Cycle
``t`` has phase ``t mod 8`` and belongs to BX ``m = t / 8``. Pin sample ``t`` is the value of an
asynchronous input during cycle ``t``, and samples before cycle 0 read as zero. The BX counter ``bxn(m)``
is the anode block's (``doc/interface.rst``, section "Time base"), with BC reset and automatic resync.

A setting "in effect during BX ``m``" is the register value that holds in cycles ``8 m`` to ``8 m + 7``.
Register writes take effect at a BX boundary, as given in "Configuration access".

Comparator input
----------------

Triad format
~~~~~~~~~~~~

A comparator line idles low. A hit on half-strip ``t`` of strip ``s`` of its distrip is sent as a triad,
three bits in three successive BX: 1 (the start bit), then ``s``, then ``t``. Each bit is held for a whole
BX. The line is free in the BX after ``t``, so a new start bit can follow at once.

Sampling and alignment
~~~~~~~~~~~~~~~~~~~~~~

Each CFEB has a sample phase ``p`` (0 to 7), a BX delay ``D`` (0 to 7) and an enable bit (``CFEB_CTRL``).
The bit of line ``c`` taken in BX ``m`` is pin sample ``8 m + p``, where ``p`` is the sample phase of the
line's CFEB in effect during BX ``m``. The aligned bit of line ``c`` for BX ``j`` is

``B(c, j)`` = the bit taken in BX ``j - D``, where ``D`` is the BX delay of the CFEB in effect during BX
``j + 1``.

``j`` is the aligned BX of the bit. A bit with ``j - D < 0`` was taken before reset. It reads as 0 and is
called a reset bit.

Each CFEB has eight transition counters, one per sample phase. For every pin sample ``t`` (samples before
cycle 0 read as zero), counter ``t mod 8`` of CFEB ``f`` increments when any of the 48 lines of the CFEB
differs between samples ``t - 1`` and ``t``. The counters run whether or not the CFEB is enabled. A line
whose level changes between samples ``8 m + q - 1`` and ``8 m + q`` in every BX is best taken at a sample
phase far from ``q``, which is what software reads from these counters.

Triad decoding and resynchronization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each line has a decoder that reads the aligned bits ``B(c, j)`` in order of ``j``. It is idle, inside a
triad, or held.

* An idle decoder that reads a 1 at ``j`` takes a start bit at ``j``. It then reads ``s = B(c, j + 1)``
  and ``t = B(c, j + 2)`` and emits a triad of half-strip ``(q, s, t)`` with aligned BX ``j``, and is idle
  again for bit ``j + 3``.
* A held decoder reads bits and counts consecutive 0 bits. A reset bit neither counts as a zero nor ends
  a run of zeros. After the second 0 in a row it is idle for the next bit. A held bit is never part of a
  triad.

The decoders of a CFEB are held, and a triad in progress is dropped, from every aligned bit ``j`` that does
not continue the stream of bit ``j - 1``:

* after reset, from aligned bit 0;
* when the BX delay in effect during BX ``j + 1`` differs from that in effect during BX ``j``, because bits
  are then repeated or skipped;
* when the sample phase of the BX in which bit ``j`` was taken differs from that of the BX in which bit
  ``j - 1`` was taken (a bit taken before reset has no sample phase and starts no hold);
* when the enable in effect during BX ``j + 1`` differs from that in effect during BX ``j``.

A change of BX delay or enable that takes effect in BX ``k`` therefore holds the decoders from aligned bit
``k - 1``, and a change of sample phase that takes effect in BX ``k`` holds them from aligned bit
``k + D``, the first bit taken with the new phase. Each of these events restarts the count of zeros, also for a decoder
that is already held, because only two zeros of one stream guarantee the framing.

Two 0 bits in a row are always followed by a start bit or an idle bit in a well-formed triad stream, so a
decoder that has lost the framing finds it again. A line stuck high decodes one triad on its last
half-strip (``s = t = 1``) every three BX, and a decoder never emits a triad without a start bit.

Masks and enable
~~~~~~~~~~~~~~~~

The mask of line ``c`` for aligned BX ``j`` is

``M(c, j) = hot_mask[c] | ~enable[f] | A(c, j)``,

with the hot mask and the enable of its CFEB ``f`` in effect during BX ``j``, and the automatic mask bit
``A(c, j)`` as it stands for aligned BX ``j`` (below). A triad with aligned BX ``j`` becomes a hit
``HS(L, h, j)`` on its layer and half-strip only when ``M(c, j) = 0``. The mask is taken with the start
bit, so a triad that starts while its line is masked never contributes, even when the mask is cleared
before the triad ends.

Hit persistence
~~~~~~~~~~~~~~~

Each half-strip of each layer has a one-shot. With ``S`` = ``persistence`` in effect during BX ``j + 3``,
clamped to 1 to 15 (0 acts as 1), and ``c`` the line of the half-strip, the remaining length is

``r(L, h, j) = 0`` if ``M(c, j)``, else ``S`` if ``HS(L, h, j)``, else ``max(r(L, h, j - 1) - 1, 0)``,

and the persisted hit is ``P(L, h, j) = (r(L, h, j) > 0)``. Before aligned BX 0 every ``r`` is 0. A new hit
restarts the one-shot, and masking a line clears its four half-strips' one-shots at once.

Automatic masking
~~~~~~~~~~~~~~~~~

The anode block's automatic masking is applied to the comparator lines, in aligned BX. Detection counts
over half-windows of ``HW = max(automask_window / 2, 1)`` BX, where half-window ``i`` holds aligned BX
``i HW`` to ``(i + 1) HW - 1``. A new window value is used from the next half-window boundary. Each line
has a 6-bit saturating count of the aligned BX in the current half-window in which its decoder took a
start bit (masked or not), and a bit that records whether ``B(c, j)`` was ever 0 in the half-window. Both
clear at every boundary.

* When the count reaches ``hot_threshold`` in aligned BX ``j``, the line's bit ``A`` is set and masks from
  aligned BX ``j + 1``. A threshold of 0 turns hot detection off.
* When ``B(c, j)`` was 1 for every aligned BX of half-window ``i``, the bit is set at its end and masks
  from aligned BX ``(i + 1) HW``.

A line that becomes hot or stuck is therefore masked within ``automask_window`` BX of its onset. The
count reaches the threshold only in the aligned BX of the start bit that takes it from ``hot_threshold -
1`` to ``hot_threshold``, so a threshold lowered below a count already made sets nothing until a later
half-window. Counting goes on while ``automask_enable`` is clear, but no bit is set then. For aligned BX
``j`` the enable and the threshold in effect during BX ``j + 1`` are used, and the half-window that starts
at aligned BX ``b`` uses the window in effect during BX ``b``.

The bits are sticky status and are cleared by writing 1 to them in the AUTOMASK registers. With ``S(c, j)``
set when detection on aligned BX ``j`` sets the bit, and ``K(c, k)`` set when a clear of the bit takes
effect in BX ``k``,

``A(c, j) = (A(c, j - 1) | S(c, j - 1)) & ~K(c, j + 1)``,

so a clear that takes effect in BX ``k`` applies from aligned BX ``k - 1``, and a detection on aligned BX
``k - 1`` sets the bit again after it. CNT_AUTOMASKED counts every ``S(c, j)`` that finds its bit
clear.

The half-window position, length and last-BX mark are triplicated and corrected in the next cycle, so an upset
never moves a half-window boundary. Each line's count and low-seen bit carry an even parity bit. In a cycle in
which a line's parity fails, the line sets no bit ``A``, its count becomes 0 and its low-seen bit becomes 1,
which drops the half-window so far. When that cycle starts a new half-window, the new half-window begins from
its first aligned BX as usual. A single upset of the detection state therefore never sets a bit ``A``. A line
that stays hot or stuck is masked by the end of the half-window after the one in which the upset came, which
is within ``automask_window`` BX of the upset.

Pattern finder
--------------

The key of a pattern is a half-strip of layer 2, so there are NHS keys. A pattern is six 11-bit layer
masks. For key ``k``, pattern ``n`` (0 to 4) and layer ``L`` the layer bit in aligned BX ``j`` is the OR of
``P(L, k + o, j)`` over the offsets ``o`` from -5 to +5 for which bit ``o + 5`` of the layer's mask is set.
Half-strips outside 0 to NHS - 1 read as zero. The layer count ``C(k, n, j)`` is the number of layer bits
set. The best pattern of key ``k`` in BX ``j`` is the one with the largest count, and among equal counts
the highest pattern number. ``Cb(k, j)`` and ``pb(k, j)`` are its count and number. The patterns are
those in effect during BX ``j + 3``.

.. list-table:: Power-up patterns (centre offset per layer, each mask is the centre and its two
   neighbours, except layer 2, which is offset 0 alone)
   :header-rows: 1
   :widths: 12 24 64

   * - Pattern
     - Bend
     - Centres, layers 0 to 5
   * - 4
     - straight
     - 0, 0, 0, 0, 0, 0
   * - 3
     - mild, positive
     - -1, -1, 0, +1, +1, +2
   * - 2
     - mild, negative
     - +1, +1, 0, -1, -1, -2
   * - 1
     - steep, positive
     - -3, -1, 0, +1, +3, +4
   * - 0
     - steep, negative
     - +3, +1, 0, -1, -3, -4

Pre-trigger
~~~~~~~~~~~

With ``Tp = max(pretrig_threshold, 1)`` and the pre-trigger minimum pattern ``Np``, both in effect during BX
``j + 3``, key ``k`` qualifies in aligned BX ``j`` when ``Cb(k, j) >= Tp`` and ``pb(k, j) >= Np``. It
pre-triggers in BX ``j`` when it qualifies in ``j`` and did not qualify in ``j - 1``. Nothing qualifies
before aligned BX 0.

Drift delay and validation
~~~~~~~~~~~~~~~~~~~~~~~~~~

The pre-triggers of BX ``n`` wait in a ring of 16 entries addressed by ``n mod 16``, together with
``bxn(n)[4:0]``. In validation BX ``v`` the entry of BX ``v - d(v)`` is read and cleared, where ``d(v)``
is ``drift_delay`` (0 to 15) in effect during BX ``v + 4``. The entry of BX ``n`` is written in validation
BX ``n`` before that BX's read, so with ``d(v) = 0`` the pre-triggers of BX ``v`` are read in the same BX.
An entry that is rewritten while it still holds a pre-trigger loses it.

So a pre-trigger of BX ``n`` is validated in the first BX ``v`` with ``n <= v <= n + 15`` and
``v - d(v) = n``, and never if there is no such ``v``. Each pre-trigger is validated at most once. With a
constant drift delay ``d`` it is validated at ``n + d``. A change of drift delay that takes effect for
validation BX ``v0`` (that is, written so that it is in effect from BX ``v0 + 4``) does this:

* Lowered from ``d1`` to ``d2``: the pre-triggers of BX ``v0 - d1`` to ``v0 - d2 - 1`` are never validated,
  and so are lost. No other pre-trigger is lost.
* Raised from ``d1`` to ``d2``: none is lost or validated twice. The pre-triggers of BX ``v0 - d1`` to
  ``v0 - 1`` are validated ``d2 - d1`` BX later than they would have been, on the counts of their new
  validation BX, and validation BX ``v0`` to ``v0 + d2 - d1 - 1`` validate nothing.

The loss is counted. CNT_SKIPPED increments once for every ring entry that is rewritten while it still
holds at least one pre-trigger, so each BX whose pre-triggers were lost counts once.

With ``Tv = max(valid_threshold, 1)`` and the validation minimum pattern ``Nv``, both in effect during BX
``v + 4``, a key ``k`` whose pre-trigger is read in validation BX ``v`` is a candidate when
``Cb(k, v) >= Tv`` and ``pb(k, v) >= Nv``. The candidate carries ``Cb(k, v)`` as its layer count,
``pb(k, v)`` as its pattern and the stored ``bxn(n)[4:0]`` of its pre-trigger BX. A pre-trigger that fails
validation is gone.

Ghost cancellation and best-two sort
------------------------------------

The rank of a candidate is ``{layers, pattern}``. With ``G = ghost_distance`` (0 to 7) in effect during BX
``v + 4``, the candidate at key ``k`` in validation BX ``v`` is suppressed when

* a candidate ``j`` of the same BX with ``0 < |j - k| <= G`` has a higher rank, or an equal rank and
  ``j > k``, or
* a candidate ``j`` with ``|j - k| <= G`` (``j = k`` included) survived cancellation in BX ``v - 1`` with a
  rank equal to or higher than that of ``k``.

Every cathode setting is dated to a BX, so the survivors of BX ``v - 1`` are defined in every validation
BX, and the second condition applies in the first validation BX after a change of setting as in any
other. After a change of drift delay, BX ``v - 1`` may have validated another pre-trigger BX or none, and
its survivors are still the ones compared.

The survivors are ranked by ``{layers, pattern, key}``. The best becomes ``clct0`` and the second
``clct1``.

CLCT word
~~~~~~~~~

.. list-table:: CLCT word on ``o_clct``
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 39:20
     - ``clct1``
     - second CLCT, same layout as ``clct0``
   * - 19:15
     - ``bxn``
     - ``bxn(n)[4:0]`` of the pre-trigger BX
   * - 14:7
     - ``key``
     - key half-strip, 0 to NHS - 1
   * - 6:4
     - ``pattern``
     - pattern number, 0 to 4
   * - 3:1
     - ``layers``
     - number of layers hit, 1 to 6
   * - 0
     - ``valid``
     - CLCT present

An absent CLCT is all zero. ``clct1`` is valid only when ``clct0`` is.

Latency
-------

The CLCTs of validation BX ``v`` are on ``o_clct`` throughout BX ``v + 6``, that is in cycles
``8 (v + 6)`` to ``8 (v + 6) + 7``, at every occupancy, with no dead time. With a constant drift delay a
CLCT whose pre-trigger is dated to aligned BX ``n`` appears in BX ``n + d + K`` with ``K = 6``.
``o_clct`` is zero in a BX with no CLCT.

Note that a key is validated on the persisted hits of BX ``n + d``, so a track whose triads all start in
BX ``n`` is found only when the persistence is longer than the drift delay.

Fast control
------------

The fast control is the anode block's (``doc/interface.rst``, section "Fast control"), with the BX0, BC
reset and resync strobes only. Their filters, glitch and too-wide counts, the BX counter with orbit length
and offset, BC reset, the BX0 check with its error count and flag, and automatic resync behave as there.
Resync clears the BX0 error flag and the automatic resync candidate. The block has no L1A counter.
The synchronizers, the filters, the accepted strobes and their dating, the BX counter, the candidate
and the BX0 error flag are held three times as there, so an upset of one copy is corrected in the next
cycle and no strobe is lost or acts twice. The record of a BX, the pulse that counts a BX0 error and
``o_bx_strobe`` are held three times as there, so an upset of one copy changes no output.

Configuration access
--------------------

The TAP, its instructions, its rules and the effects of single upsets in it are those of the anode block
(``doc/interface.rst``, section "Configuration access"), with the IDCODE ``{4'h1, 16'hC1C7, 11'h000,
1'b1}``, whose fields are placeholders as in the anode block.

A register write takes effect at a BX boundary. Let ``t`` be the pin sample at which TCK is first low after
the rising TCK edge that entered Update-DR of a committed WRITE or WRITE_INC. The written value is in
effect from the first phase-0 cycle ``c`` with ``c >= t + 5``, that is from BX ``ceil((t + 5) / 8)``. A
read returns the value in effect.

Every configuration bit is stored three times and the logic uses the majority. In every cycle without a
write, each copy that differs from the majority is rewritten with it. Each cycle with such a correction
increments CNT_UPSET once and sets the sticky upset flag. A write and a correction in one cycle give the
written value and count nothing. A correction in the cycle in which the upset flag is cleared leaves it
set.

The fast control (its strobe synchronizers and filters, the register that gathers the strobes of a BX,
the phase and BX counters, the BX0 error flag, the record of each BX and ``o_bx_strobe``), the TAP (its
pin synchronizers, controller state, instruction and its shift register, shift count, address, TCK edge
detector and write request), the pending flag of a register write, the automatic mask bits, the
half-window state of automatic masking and the upset flag are triplicated in the same way without
counting. Each copy forms its next value from the majority of the three and its own copy of the inputs,
so a single upset of one copy is corrected in the next cycle and reaches no output. The count and
low-seen bit of each line are protected by parity as given in "Automatic masking".

.. list-table:: State held once
   :header-rows: 1
   :widths: 30 70

   * - State
     - Effect of one upset, and why it is held once
   * - Comparator synchronizers, sample and BX delay registers, triad decoder of one line
     - One triad of that line is lost or wrong, or its decoder waits for two zeros to find the framing
       again. The state is rewritten by every sample.
   * - Persistence count of one half-strip
     - The hit can persist up to 15 BX, so CLCTs near it can gain or lose that layer in those BX, as with
       a noisy line. Protecting the counts was not done in this release.
   * - Count and low-seen bit of one line, with its parity bit
     - The half-window so far is dropped for that line, so a hot or stuck line can be masked one
       half-window later. Two upsets of one line in one half-window can go undetected.
   * - Pattern finder, pre-trigger, drift ring, ghost cancellation and sort pipeline
     - One CLCT or the CLCTs of one BX. A ring entry is cleared when it is read.
   * - Pending register write (address and data), TAP data shift register, read data, TDO and write
       latches
     - One register access. An upset during an ADDRESS scan moves the following writes of a burst,
       which software finds by reading the address back.
   * - Correction and upset pulses ahead of the upset flag
     - One extra count in CNT_UPSET and a set flag, which report an upset that did happen.
   * - Counters (CNT registers)
     - One count, until the counter is cleared. They are monitoring only.

The settings, the voted phase outside the fast control and the automatic mask's set and clear bits reach
all three copies of the state they load as one signal, so a transient on one of these nets at a clock
edge can write one wrong value into every copy.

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
     - ``{8'h43, 8'h4C, NUM_CFEBS[7:0], 8'h01}``
   * - 0x0001
     - SCRATCH
     - RW
     - [31:0] (0)
   * - 0x0002
     - STATUS
     - RO
     - [0] BX0 error flag, [1] upset flag
   * - 0x0003
     - COMMAND
     - WO
     - [0] clear upset flag. COMMAND reads as zero.
   * - 0x0010
     - INPUT_CTRL
     - RW
     - [3:0] persistence (6)
   * - 0x0012
     - AUTOMASK_CTRL
     - RW
     - [15:0] automask_window (1024), [21:16] hot_threshold (20), [24] automask_enable (1)
   * - 0x0020
     - TRIG_CTRL
     - RW
     - [2:0] pretrig_threshold (3), [6:4] pretrig_min_pattern (0), [10:8] valid_threshold (4),
       [14:12] valid_min_pattern (0), [19:16] drift_delay (2), [22:20] ghost_distance (3)
   * - 0x0030
     - FAST_CTRL
     - RW
     - [3:0] strobe_min_width (2), [7:4] strobe_max_width (6), [8] auto_resync (0)
   * - 0x0031
     - ORBIT
     - RW
     - [11:0] orbit_length (3564), [27:16] bxn_offset (0)
   * - 0x0040 + f
     - CFEB_CTRL
     - RW
     - CFEB ``f`` < NUM_CFEBS: [2:0] sample_phase (0), [6:4] bx_delay (0), [8] enable (1)
   * - 0x0100 + 8 n + L
     - PATTERN
     - RW
     - pattern ``n`` < 5, layer ``L`` < 6: [10:0] mask, bit ``o + 5`` for offset ``o`` (power-up patterns)
   * - 0x0200 + w
     - HOT_MASK
     - RW
     - bit i masks line 32w+i (0), for w < ceil(NL / 32)
   * - 0x0280 + w
     - AUTOMASK
     - RO, W1C
     - bit i is the automatic mask of line 32w+i, a write of 1 clears it
   * - 0x0300 to 0x0305
     - counters
     - RO, WC
     - CNT_PRETRIG, CNT_CLCT, CNT_SKIPPED, CNT_BX0_ERROR, CNT_UPSET, CNT_AUTOMASKED
   * - 0x0310 + i
     - CNT_GLITCH
     - RO, WC
     - glitches of strobe i
   * - 0x0318 + i
     - CNT_TOO_WIDE
     - RO, WC
     - too-wide pulses of strobe i
   * - 0x0320 + f
     - CNT_TRIADS
     - RO, WC
     - triads decoded on the lines of CFEB ``f``
   * - 0x0340 + 8 f + q
     - CNT_TRANSITIONS
     - RO, WC
     - transitions of CFEB ``f`` at sample phase ``q``

The strobe index ``i`` is 0 for BX0, 1 for BC reset and 3 for resync, as in the anode block, and indices 2
and 4 read as zero. Bits of HOT_MASK and AUTOMASK above line NL - 1 read as zero. The counters are 32 bits
and saturate. A write of any value clears a counter, and a clear wins over an increment in the same cycle.
CNT_PRETRIG counts BX with at least one pre-trigger, CNT_CLCT counts valid CLCTs on ``o_clct``,
CNT_SKIPPED counts ring entries lost as given in "Drift delay and validation", CNT_UPSET counts cycles with
a configuration correction, CNT_AUTOMASKED counts lines newly masked by automatic detection, and
CNT_TRIADS counts every decoded triad, masked or not, whatever the CFEB's enable. A counter takes the
pre-triggers of aligned BX ``j`` in BX ``j + 4``, when they enter the drift ring, and a CLCT in the BX in
which it is on ``o_clct``, so a clear that takes effect in BX ``B`` keeps every pre-trigger of aligned BX
``B - 4`` on and every CLCT sent from BX ``B`` on. A register is read as it
stands when the read is captured, so a counter read under traffic may be one BX behind. The register
header ``sw/lia_clct_regs.h`` lists the same addresses and fields for software.

Resets
------

``i_rst_n`` resets all control state, loads the reset values of the register map and resets the TAP.
While ``i_rst_n`` is low no port accepts a transfer: the strobes, the comparator lines and the TAP pins are
held inactive. From the first clock edge with ``i_rst_n`` low, ``o_tdo_en`` is low and ``o_clct`` is zero.
A strobe, a comparator sample or a TCK edge sampled in cycle 0 is taken as usual. The decoders are held
after reset as given in "Triad decoding and resynchronization", so a triad in progress when reset is
released is dropped.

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
   * - Automatic mask clear and detection in one cycle
     - The bit stays set.
   * - BC reset and BX0 dated to one BX
     - The BX0 is checked after the BC reset, so it matches.
   * - Sample phase, BX delay or enable changed with triads in flight
     - The CFEB's decoders drop the triads in progress at the first bit of the new setting and are held
       until two 0 bits in a row. No triad is decoded from bits of the old and the new setting together.
   * - Hot mask, enable or automatic mask cleared with triads in flight
     - A triad whose start bit was masked never contributes.
   * - Hot mask or enable set with hits persisting
     - The line's one-shots are cleared for the aligned BX in which the mask holds.
   * - Drift delay changed with pre-triggers in flight
     - As given in "Drift delay and validation". No pre-trigger is validated twice.
   * - Patterns, thresholds, persistence or ghost distance changed under traffic
     - Each setting applies to the aligned BX given in its section, so the CLCTs are exactly those of the
       rules above with the settings dated per BX.
