Liathach-ALCT interface specification
=====================================

Liathach-ALCT is the anode trigger and readout block of one cathode strip chamber. It samples 672 wire
group discriminator outputs at 320 MHz, finds collision and accelerator track segments in every bunch
crossing (BX), sends the best two at a fixed latency, and reads out raw hits and LCTs around each L1A
through an eight-event derandomizer. This document defines what is seen at the ports and registers. The
testbench and its reference model are written from it, and where the design and this document disagree
the design is changed.

The chamber is cut into slices of 16 wire groups by six layers. The top parameter ``NUM_SLICES`` is 7 for
the full chamber (112 wire groups, 672 channels) and 2 for the reduced build used in layout. In this
document NCH = 96 * NUM_SLICES, NWG = 16 * NUM_SLICES and NGROUPS = 6 * NUM_SLICES.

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
   * - ``i_wire``
     - in
     - NCH
     - Discriminator outputs, asynchronous levels. Channel numbering is given below.
   * - ``i_bx0``, ``i_bc_reset``, ``i_l1a``, ``i_resync``, ``i_test_pulse``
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
     - 32
     - The two LCTs of the current BX, changing at the start of phase 0.
   * - ``o_bx_strobe``
     - out
     - 1
     - High in every cycle of phase 0, and during reset.
   * - ``o_daq_data``, ``o_daq_valid``, ``o_daq_last``
     - out
     - 32, 1, 1
     - Readout stream. ``o_daq_last`` marks the final word of an event.
   * - ``i_daq_ready``
     - in
     - 1
     - Readout stream ready.
   * - ``o_busy``
     - out
     - 1
     - Six or more events pending.

Channel ``c`` belongs to slice ``s = c / 96``, layer ``L = (c / 16) mod 6`` and wire group
``w = 16 s + (c mod 16)``, so ``c = (6 s + L) * 16 + (w mod 16)``. The 16-channel group ``g = c / 16`` is one
layer of one slice and has its own phase delay. Within a slice, bit ``16 L + (w mod 16)`` of the slice's
96-bit vector is that channel. Every hit vector inside the block and in the event format uses this order.

Time base
---------

Cycle 0 is the first cycle in which ``i_rst_n`` is high. Cycle ``t`` has phase ``t mod 8`` and belongs to
BX ``m = t / 8`` (integer division). BX numbers in this document count from reset and are unbounded. The
release of reset therefore sets the BX phase, and the system releases it on the cycle it wants as phase 0.

Pin sample ``t`` is the value of an asynchronous input during cycle ``t``, as captured by the rising edge
that ends the cycle. The synchronizers are reset, so samples before cycle 0 read as zero and no strobe or
TAP pin acts while ``i_rst_n`` is low.

The BX counter value ``bxn(m)`` is 12 bits. It is 0 in BX 0. It counts up by one per BX and returns to 0
after ``orbit_length - 1`` (a value at or above ``orbit_length - 1`` is followed by 0). An ``orbit_length``
of 0 keeps ``bxn`` at 0 in every BX but that of a BC reset, and no automatic resync realigns then. A BC
reset dated to BX ``m`` makes ``bxn(m) = bxn_offset``, and counting continues from there. An automatic
resync does the same in the BX of the BX0 that causes it.

The strobes of BX ``m`` are dated in BX ``m + 1``, and ``bxn(m)`` is formed then. The ``orbit_length``
and ``bxn_offset`` that apply to BX ``m`` are therefore the values in effect during BX ``m + 1``. This
holds for the return to 0, for the value a BC reset or an automatic resync of BX ``m`` loads, for the BX0
check of BX ``m`` and for the orbit between the two BX0s of an automatic resync. A write that takes effect
in BX ``m + 1`` already applies to ``bxn(m)``.

Wire inputs and edge dating
---------------------------

The delayed sample ``a`` of a channel is its pin sample ``a - D``, where ``D`` (0 to 7) is the phase delay
of its group. With the filter width ``W`` (``filter_width`` clamped to 1 to 8, so 0 acts as 1) the filtered
level is ``f(a) = 1`` when delayed samples ``a - W + 1`` to ``a`` are all 1. The phase delay and filter
width that apply to delayed sample ``a`` are those in effect during BX ``a / 8``. A leading edge is accepted
at ``a`` when ``f(a) = 1`` and ``f(a - 1) = 0``, and its BX is ``a / 8``. A pulse that starts at pin sample
``s`` and stays high for at least ``W`` samples is therefore accepted at ``s + D + W - 1``. A shorter pulse
is lost, and a low sample inside a longer pulse makes a new edge when the level has been high for ``W``
samples again.

The raw edge vector ``E(m)`` has bit ``c`` set when channel ``c`` has an accepted edge in BX ``m``. Several
edges of one channel in one BX count once.

Masks, injector and one-shots
-----------------------------

The mask of channel ``c`` for BX ``m`` is ``M(c) = hot_mask[c] | mask_all | automask[c]``, with the
configuration in effect during BX ``m + 1`` and the automatic mask bit as it stands for BX ``m``. The hit
vector of BX ``m`` is ``H(m) = E(m) & ~M``, or ``H(m) = I & ~M`` when the injector fires for BX ``m``, where
``I`` is the injected vector. A masked channel therefore never reaches the hit ring, the one-shots or the
pattern finder, even through the injector.

The injector modes are off, collision track, accelerator track and pattern. The built-in tracks are placed
in every slice ``s`` whose bit is set in ``inject_slices``. With key wire group ``k = 16 s + inject_key``,
layer ``L`` is hit at wire group ``k + off(L)`` where this lies inside the chamber. The offsets are -2, -1,
0, 0, +1, +2 on layers 0 to 5 for the collision track and 0 on every layer for the accelerator track. The
pattern mode injects the ``INJECT_PATTERN`` registers. A write of COMMAND bit 0 that takes effect in BX
``k`` fires for BX ``k + 1 + inject_delay``, and is dropped when the mode is off. A test pulse dated to BX
``t`` fires for BX ``t + 1 + inject_delay`` when ``inject_on_test_pulse`` is set. A COMMAND fire that takes
effect in BX ``k`` replaces a waiting fire for BX ``k - 1`` or later, and a test pulse dated to BX ``t`` one
for BX ``t + 1`` or later. Nothing fires while the mode is off.

Each channel has a one-shot of ``S`` BX (``stretch`` clamped to 1 to 15) with a lockout of ``K`` BX
(``lockout`` clamped to 1 to 3). A hit ``H(c, m)`` qualifies when it is injected, or when one of the
channel's accepted edges in BX ``m`` had ``f`` low at all of the ``8 K`` delayed samples before it (the
level counts as low before cycle 0). The stretch that applies to a hit of BX ``m`` is the one in effect
during BX ``m + 1``, and the lockout that applies to an edge at delayed sample ``a`` is the one in effect
during BX ``(a + 4) / 8``. The remaining length is

``r(c, m) = 0`` if ``M(c)``, else ``S`` if the hit qualifies, else ``max(r(c, m - 1) - 1, 0)``,

and the stretched hit is ``h(c, m) = (r(c, m) > 0)``. A hit that does not qualify still appears in
``H(m)`` and in the readout, but it does not restart the one-shot, so a level that stays high or bounces
never retriggers.

Automatic masking
-----------------

Automatic detection counts over half-windows of ``HW = max(automask_window / 2, 1)`` BX, where half-window
``j`` holds BX ``j HW`` to ``(j + 1) HW - 1`` counted from BX 0. A new window value is used from the next
half-window boundary. Each channel has a 6-bit saturating count of the BX in the current half-window with
a raw edge ``E(c, m)``, and a bit that records whether ``f`` was ever 0 in the half-window. Both clear at
every boundary.

* When the count reaches ``hot_threshold`` in BX ``m``, the channel's automatic mask bit is set and masks
  from BX ``m + 1``. A threshold of 0 turns hot detection off.
* When ``f`` was 1 at every delayed sample of half-window ``j``, the bit is set at its end and masks from
  BX ``(j + 1) HW``.

A channel that becomes hot or stuck is therefore masked within ``automask_window`` BX of its onset. Counting
goes on while ``automask_enable`` is clear, but no bit is set then. For BX ``m`` the enable and the
threshold in effect during BX ``m + 1`` are used, the stuck test of a half-window counting as made on its
last BX, and the half-window that starts at BX ``b`` uses the window in effect during BX ``b``. The bits are
sticky status and are cleared by writing 1 to them in the AUTOMASK registers. A clear that takes effect in
BX ``k`` applies from BX ``k - 1``, and a detection on BX ``k - 1`` sets the bit again after it. A bit that
detection sets in the cycle of the clear stays set.

The half-window position, length and last-BX mark are triplicated and corrected in the next cycle, so an upset
never moves a half-window boundary. Each channel's count and low-seen bit carry an even parity bit. In a cycle
in which a channel's parity fails, the channel sets no mask bit, its count becomes 0 and its low-seen bit
becomes 1, which drops the half-window so far. When that cycle starts a new half-window, the new half-window
begins from its first sample as usual. A single upset of the detection state therefore never sets a mask bit.
A channel that stays hot or stuck is masked by the end of the half-window after the one in which the upset
came, which is within ``automask_window`` BX of the upset.

Pattern finder
--------------

The key of a pattern is a wire group of layer 2, so there are NWG keys. For key ``k``, layer ``L`` and
envelope ``e`` (collision or accelerator) the layer bit is the OR of ``h`` over the wire groups ``k + o``
of layer ``L`` for which bit ``o + 2`` of the layer's 5-bit envelope mask is set (``o`` from -2 to +2).
Wire groups outside the chamber read as zero, and slice boundaries play no part. ``C_e(k, m)`` is the
number of layers whose bit is set. The power-up envelopes are collision offsets -2..0, -1..0, 0, 0..+1,
0..+2, 0..+2 on layers 0 to 5 and accelerator offset 0 on every layer.

.. list-table:: Trigger modes
   :header-rows: 1
   :widths: 10 30 60

   * - ``trig_mode``
     - Name
     - Envelopes that pre-trigger
   * - 0
     - either
     - collision and accelerator
   * - 1
     - accelerator only
     - accelerator
   * - 2
     - collision only
     - collision
   * - 3
     - accelerator veto
     - collision, vetoed when the accelerator count reaches the threshold

The pre-trigger count ``PC(k, m)`` is the largest ``C_e(k, m)`` over the envelopes that the trigger mode
enables. With ``Tp = max(pretrig_threshold, 1)`` key ``k`` pre-triggers in BX ``n`` when
``PC(k, n) >= Tp``, ``PC(k, n - 1) < Tp`` and, in mode 3, ``C_acc(k, n) < Tp``. The count before BX 0 is 0.
Because one count decides, one crossing pre-triggers a key once even when its two envelopes reach the
threshold in different BX.

At the validation BX ``v = n + d``, with the drift delay ``d`` from 0 to 15, the key is judged on the
counts of BX ``v``. The allowed envelopes are those the trigger mode enables, less the accelerator under
preference mode 0 and less the collision envelope under preference mode 3. The best allowed envelope is the
one with more layers, and a tie goes to the collision envelope under preference mode 1 and to the
accelerator under mode 2. The key is a candidate when the best envelope has at least
``Tv = max(valid_threshold, 1)`` layers. Its layer count is that of the best envelope and its accelerator
flag says which envelope it is.

.. list-table:: Preference modes
   :header-rows: 1
   :widths: 10 90

   * - ``pref_mode``
     - Meaning
   * - 0
     - ignore accelerator patterns
   * - 1
     - prefer collision patterns
   * - 2
     - prefer accelerator patterns
   * - 3
     - ignore collision patterns

Ghost cancellation and best-two sort
------------------------------------

With ``G = ghost_distance`` (0 to 3), the candidate at key ``k`` in BX ``v`` is suppressed when

* a candidate ``j`` of the same BX with ``0 < |j - k| <= G`` has more layers, or equal layers and
  ``j > k``, or
* a candidate ``j`` with ``|j - k| <= G`` (``j = k`` included) survived cancellation in BX ``v - 1`` with
  at least as many layers as ``k`` has in BX ``v``.

The second condition does not apply to the candidates pre-triggered in a BX ``B`` in which one of the
settings listed under "Configuration change with LCTs in flight" ("Requests that meet") differs from its
value in BX ``B - 1``. The survivors of the BX before are not defined then, so these candidates are
compared within their own BX only. A setting counts as changed when its register field changes, even if
its clamped value stays the same.

The survivors are ranked by ``{layers, preferred, key}``, where ``preferred`` is 1 for a collision
candidate under preference mode 1 and for an accelerator candidate under mode 2. The best becomes ``lct0``
and the second ``lct1``.

.. list-table:: LCT word on ``o_lct``
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 31:16
     - ``lct1``
     - second LCT, same layout as ``lct0``
   * - 15:11
     - ``bxn``
     - ``bxn(n)[4:0]`` of the pre-trigger BX
   * - 10:4
     - ``key``
     - key wire group
   * - 3
     - ``accel``
     - accelerator pattern
   * - 2:1
     - ``quality``
     - layers minus 3 for four or more layers, else 0
   * - 0
     - ``valid``
     - LCT present

An absent LCT is all zero. ``lct1`` is valid only when ``lct0`` is.

Latency
-------

Note that a key is validated on the counts of BX ``n + d``, so a track whose hits all arrive in BX ``n``
is found only when the stretch is longer than the drift delay.

The LCTs pre-triggered in BX ``n`` are on ``o_lct`` throughout BX ``n + d + 4``, that is in cycles
``8 (n + d + 4)`` to ``8 (n + d + 4) + 7``, for every drift delay and at every occupancy. ``o_lct`` is zero
in a BX with no LCT. There is no dead time and no busy in the trigger path.

Fast control
------------

Each strobe passes a synchronizer and a filter with ``Wmin`` = ``strobe_min_width`` clamped to 1 to 8 and
``Wmax`` = ``strobe_max_width`` clamped to ``Wmin`` to 15. While idle, the filter counts consecutive high
samples. At ``Wmin`` of them the strobe is accepted at that sample ``a`` and acts once, dated to BX
``a / 8``. A run of fewer high samples that ends low is a glitch, which is counted and does nothing. After
acceptance the filter returns to idle only when the input has been low for ``Wmin`` consecutive samples, so
a bounce shorter than that does not act again. A pulse that stays high for more than ``Wmax`` consecutive
samples is too wide. It is counted once per acceptance, also when the strobe bounces and stays high again
before the filter is idle, and has still acted once. Nominal strobes of four samples on consecutive BX act
twice. With a minimum width of three or less two strobes of one kind can be accepted in one BX. They act
once, as a single strobe of that BX, and each is counted as accepted. The widths must be changed only while
the strobes are low, because a pulse in progress during a change is filtered in no specified way.

The synchronizer and the filter of each strobe are held three times. Each copy of the filter takes the
samples of its own synchronizer and steps from the majority of the three copies, so a transition reaches
the filter once two of the three synchronizers have it. Without an upset the synchronizers agree and the
filter acts as described above. The accepted strobes and the register that collects them for the BX they
are dated to are held three times as well, and each copy of the BX counter, the L1A counter, the
automatic resync candidate and the BX0 error flag is loaded from its own copy of that register. An upset
of one copy of a filter, of an accepted strobe or of that register is corrected in the next cycle, and a
sample of one synchronizer that differs from the other two is outvoted. Neither loses a strobe or makes
one act twice. The record of a BX, which carries its BXN, L1A number, strobes and BX0 error flag to the
trigger and readout paths and to the status register, the pulse that counts a BX0 error in
CNT_BX0_ERROR and ``o_bx_strobe`` are held three times too. Each copy is loaded from its own copies of
the state above and the majority goes out, so an upset of one copy changes no output and is corrected
in the next cycle.

.. list-table:: Strobe actions
   :header-rows: 1
   :widths: 20 80

   * - Strobe
     - Action in the BX ``m`` it is dated to
   * - BC reset
     - ``bxn(m) = bxn_offset``.
   * - BX0
     - Checks ``bxn(m) == bxn_offset``, after a BC reset of the same BX. A mismatch counts a BX0 error and
       sets the sticky BX0 error flag.
   * - L1A
     - The L1A takes the L1A counter's value as its number, the counter increments, and the readout
       receives the L1A.
   * - Resync
     - Loads the L1A counter with ``l1a_offset`` and clears the BX0 error flag. It acts before an L1A and a
       BX0 of the same BX.
   * - Test pulse
     - Fires the injector when ``inject_on_test_pulse`` is set.

The L1A counter is 24 bits and counts every L1A, including those that overflow or are lost, so the first
L1A after reset or resync has the number ``l1a_offset``.

With ``auto_resync`` set, a mismatching BX0 in BX ``m`` realigns the counter (``bxn(m) = bxn_offset``)
when the previous BX0 came exactly ``orbit_length`` BX earlier and also mismatched. Any other mismatching
BX0 only becomes the candidate for the next one. A matching BX0, a BC reset or a resync clears the
candidate. A single stray BX0 therefore changes no BXN, and a real slip is corrected one orbit later. Both
BX0s of a realignment are counted as errors.

The ``auto_resync`` that applies to BX ``m`` is the value in effect during BX ``m + 1``. It decides whether
a mismatching BX0 of BX ``m`` realigns the counter and whether it becomes the candidate. While it is clear
no candidate is kept: a mismatching BX0 does not become one and a candidate kept before is dropped.

Readout
-------

Hit ring and copy
~~~~~~~~~~~~~~~~~

The hit vector ``H(b)`` of every BX is stored in a ring of 512 BX together with the LCT word whose
pre-trigger BX is ``b``. An L1A dated to BX ``l`` with latency ``L`` (``l1a_latency``, 0 to 480), window
``N`` (``window``, 1 to 32, where 0 acts as 1 and larger values as 32) and pre-bins ``P`` (``pre_bins``,
where values above ``N - 1`` act as ``N - 1``) asks for the bins ``b = l - L - P`` to ``l - L - P + N - 1``.
Bin ``i`` of the event is BX ``l - L - P + i``.

Bin ``b`` is read once, in BX ``b + L + P + 1``, when an accepted L1A wants it, however many windows share
it. The hits of bin ``b`` are stored no earlier than BX ``b + 1`` and the ring slot of ``b`` is not
overwritten before BX ``b + 513``, so every ``L + P`` up to 511 finds its data. The LCT word of bin ``b`` is
stored in BX ``b + d + 4``, so ``L + P`` must be at least ``d + 3``. With a smaller sum the LCT words of an
event may be missing. A ring entry whose LCT word was stored for a pre-trigger BX 512 BX earlier, which can
happen after the drift delay is lowered, reads as zero.

``L``, ``P`` and ``N`` and the dump mode are taken from the configuration only while no window is open, and
every event keeps the values it was copied with.

Events and the derandomizer
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every L1A becomes exactly one event in order, unless it is lost. When 32 events are pending it is lost: it
makes no event, is counted, and sets the lost flag of the next event. Otherwise, when eight events with data
are pending, it becomes an empty event with the overflow flag. An event is pending from the L1A until the
last word of its trailer is accepted. An L1A dated to BX ``l`` reaches the readout in phase 4 of BX
``l + 1``. An event whose last word is accepted in the cycle in which an L1A reaches the readout still
counts as pending for that L1A.

``o_busy`` is high while six or more events are pending. It rises in phase 5 of BX ``l + 1`` after the
L1A of BX ``l`` that makes the sixth pending event, and falls in the cycle after the last word of an event
that leaves five. A trigger source that issues no L1A later than one BX after it sees ``o_busy`` high never
has more than eight events pending, so no event overflows and none is lost.

Event format
~~~~~~~~~~~~

.. list-table:: Event words, in order
   :header-rows: 1
   :widths: 12 40 48

   * - Word
     - Layout
     - Notes
   * - H0
     - ``{4'hA, 4'h0, l1a_number[23:0]}``
     - 
   * - H1
     - ``{4'hB, 4'h0, chamber_id[11:0], bxn[11:0]}``
     - ``bxn(l)`` of the L1A's BX. H1 is formed when it enters the link's output pipeline, which is
       internal. It carries the chamber ID in effect in one cycle between the cycle in which the previous
       event's last word (T1) is first presented (cycle 0 for the first event after reset) and the cycle
       before the event's own H0 is first presented. Which cycle is not specified, so a chamber ID that
       changes within that span may appear in either form.
   * - H2
     - ``{4'hC, dump_mode[1:0], pre_bins[4:0], window[5:0], 11'h0, upset, bx0_error, lost, overflow}``
     - the values the event uses
   * - MAP
     - bit ``i`` set when bin ``i`` has an LCT word
     - data events only
   * - LCT
     - the stored 32-bit LCT word
     - one per MAP bit, in bin order
   * - F
     - ``{4'hD, 7'h0, bin[4:0], 9'h0, slice_mask[6:0]}``
     - frame header, one per bin with a selected slice that has hits
   * - D
     - bits ``[32 k +: 32]`` of a slice's 96-bit vector, ``k`` = 0, 1, 2
     - three per slice in ``slice_mask``, in ascending slice order
   * - T0
     - ``{4'hE, 12'h0, word_count[15:0]}``
     - number of words from H0 to T1 inclusive
   * - T1
     - CRC-32
     - ``o_daq_last`` is high on this word

A bin has an LCT word when either LCT of its stored word is valid. Frames follow the LCT words, one for each
bin in order whose selected slices include at least one slice with a hit. The selected slices depend on the
dump mode.

.. list-table:: Dump modes
   :header-rows: 1
   :widths: 12 88

   * - Mode
     - Selected slices
   * - 0
     - none (no frames)
   * - 1, 3
     - every slice
   * - 2
     - local: the slices that hold any wire group within two of the key of a valid LCT among the event's
       LCT words

The flags in H2 are ``overflow`` (the event is empty because eight events with data were pending), ``lost``
(an L1A was lost since the previous event was created), ``bx0_error`` (the sticky BX0 error flag when the
L1A arrived, including a BX0 error of the L1A's own BX) and ``upset`` (the sticky configuration upset flag
when the L1A arrived). For an L1A dated to BX ``l``, ``upset`` is set when a configuration correction came
in a cycle up to phase 1 of BX ``l + 1`` and no clear of the flag took effect after that cycle and by BX
``l + 1``. The upset flag is triplicated, so an upset of the flag itself is corrected in the next cycle and
reaches no header. The correction pulses that set it and count in CNT_UPSET are held once, because an upset
of one of them lasts a single cycle and adds at most one count, and the flag it sets reports an upset that
did happen. An overflow event is H0, H1, H2, T0 and T1 with a word count of 5. Its H2 carries the
``dump_mode``, ``pre_bins`` and ``window`` that a data event of the same L1A would use.

T1 is the CRC-32 of IEEE 802.3 over the words H0 to T0. It equals zlib's ``crc32`` of the byte string in
which each word is taken little-endian (least significant byte first).

Link
~~~~

A word is transferred in a cycle with ``o_daq_valid`` and ``i_daq_ready`` both high. While ``o_daq_valid``
is high and ``i_daq_ready`` low, ``o_daq_data`` and ``o_daq_last`` hold. At most one word is sent per cycle.
``o_daq_valid`` may be low between words, and it is low during reset.

Configuration access
--------------------

The TAP follows the IEEE 1149.1 state machine. TMS and TDI are taken at rising TCK edges and TDO changes at
falling edges, all as seen through the synchronizers. The instruction register is 4 bits and captures
``0101``. Boundary-scan instructions are not implemented, because the block has no pads.

.. list-table:: Instructions
   :header-rows: 1
   :widths: 10 16 10 64

   * - Code
     - Name
     - Length
     - Function
   * - 0x1
     - IDCODE
     - 32
     - Reset instruction. Captures the IDCODE.
   * - 0x2
     - ADDRESS
     - 16
     - Update-DR sets the register address.
   * - 0x3
     - WRITE
     - 32
     - Update-DR writes the shifted word to the addressed register.
   * - 0x4
     - READ
     - 32
     - Capture-DR loads the addressed register.
   * - 0x5
     - WRITE_INC
     - 32
     - As WRITE, then the address increments. A WRITE_INC that is not committed writes nothing and leaves
       the address.
   * - 0x6
     - READ_INC
     - 32
     - As READ, and the address increments after the capture.
   * - 0xF
     - BYPASS
     - 1
     - Also selected by every other code.

The IDCODE is ``{4'h1, 16'hA1C7, 11'h000, 1'b1}``. Its version, part number and manufacturer fields are
placeholders, and 0 is not a JEDEC manufacturer code.

An instruction or data register is committed at Update-IR or Update-DR only when at least its length has
been shifted since Capture, and then it holds the last bits shifted in. The TAP therefore works in a chain
with other devices in BYPASS, and a reset by five TCK with TMS high in the middle of a shift, which passes
Update-DR, commits nothing. ``i_trst_n`` low or five TCK with TMS high reset the TAP alone (Test-Logic-Reset,
instruction IDCODE). Configuration, counters and the data path keep running.

Capture-DR of ADDRESS loads the current address and Capture-DR of WRITE and WRITE_INC loads zero.

A register write takes effect at a BX boundary. Let ``t`` be the pin sample at which TCK is first seen
low after the rising TCK edge that entered Update-DR of a committed WRITE or WRITE_INC. The written value
is in effect from the first phase-0 cycle ``c`` with ``c >= t + 5``, that is from BX
``ceil((t + 5) / 8)``. Until then it waits in a holding register, and in cycle ``c`` it is applied to all
three copies. Commands, counter clears and automatic mask clears act in the same BX. A read returns the
value in effect. Writes come at most once per 32 TCK periods, so one holding register suffices.

The four TAP pins pass three synchronizers. The TAP controller state, the instruction, the instruction
shift register, the count of bits shifted since Capture, the address, the TCK edge detector and the write
request are each stored three times. Every copy takes its next value from the majority of the three
copies and from the pins as its own synchronizer gives them, so the copies together follow the majority
of the three samples. A pin change that the synchronizers see in different cycles takes effect in the
cycle in which two of them have it. An upset of one copy or of one synchronizer is corrected within three
cycles, before the next TCK edge is seen, and changes no access. These corrections are not counted in
CNT_UPSET. The data shift register, the read request and read data, TDO and the address and data of a
write are held once, with the effects of one upset given below.

.. list-table:: Single upsets in the TAP
   :header-rows: 1
   :widths: 24 76

   * - Upset in
     - Effect
   * - Data shift register
     - A wrong bit in the scan in progress. Capture-DR reloads it. In an ADDRESS scan the wrong bit goes
       into the address, which the following accesses then use. Software verifies an address or a
       written word by reading it back, the address with an ADDRESS scan, whose Capture-DR loads the
       current address.
   * - Read request, read data
     - An extra read of the current address, or a wrong word in the read in progress. Every read loads
       the read data again before its Capture-DR, and reads have no side effects.
   * - TDO, TDO enable
     - A wrong TDO bit or enable until the next falling TCK edge.
   * - Write address and data
     - They are used only in the cycle in which the write request rises. An upset in that cycle writes a
       wrong value or address in the access in progress, and at any other time is overwritten before use.

Triplication
~~~~~~~~~~~~

Every configuration bit is stored three times and the logic uses the majority. In every cycle without a
write, each copy that differs from the majority is rewritten with it. Each cycle with such a correction
increments CNT_UPSET once and sets the sticky upset flag. A write and a correction in one cycle give the
written value and count nothing. A correction in the cycle in which the upset flag is cleared leaves it
set.

The state below is triplicated in the same way without counting. Each copy forms its next value from the
majority of the three and from its own copy of the inputs named, so a single upset of one copy is
corrected in the next cycle and reaches no output.

* Fast control: the three strobe synchronizers, the strobe filters with their accepted strobes, the
  register that gathers the strobes of a BX, the phase counter, the BX and L1A counters, the automatic
  resync candidate, the BX0 error flag and its count pulse, the record of each BX and ``o_bx_strobe``
  ("Fast control").
* TAP: the three pin synchronizers, the controller state, the instruction and its shift register, the
  count of bits shifted, the address, the TCK edge detector and the write request ("Configuration
  access"). The write waits in a holding register whose pending flag is triplicated.
* Readout: the ring and L1A counters, the copy engine's state, the event pointers and counts.
* Automatic masking: the mask bits and the half-window position, length and last-BX mark. The count and
  low-seen bit of each channel carry a parity bit instead ("Automatic masking").
* The sticky upset flag.

The state below is held once. A single upset in it spoils at most what the second column gives.

.. list-table:: State held once
   :header-rows: 1
   :widths: 30 70

   * - State
     - Effect of one upset, and why it is held once
   * - Input conditioning of one channel (synchronizer, phase delay, glitch filter, edge dating,
       lockout)
     - One hit of that channel is lost, moved by one BX or added. The state is rewritten by every
       sample.
   * - One-shot count of one channel
     - The stretched hit of that channel can last up to 15 BX, so LCTs at keys within two wire groups
       of it can gain or lose that layer in those BX, as with a noisy channel. Protecting the 672
       counts was not done in this release.
   * - Count and low-seen bit of one channel, with its parity bit
     - The half-window so far is dropped for that channel, so a hot or stuck channel can be masked one
       half-window later, within 1.5 times ``automask_window`` of its onset. Two upsets of one channel in
       one half-window can go undetected.
   * - Pattern finder, drift delay, ghost cancellation and sort pipeline
     - One LCT or the LCTs of one BX. Every stage is rewritten every BX.
   * - Hit ring, LCT history and derandomizer bin memories, and the slice summary of a bin
     - The data of one BX in the events whose windows hold it. A bin shared by overlapping windows is
       read into each of them. The memories carry no parity.
   * - Event descriptors and the formatter's state and word count
     - The event in progress or one pending event is malformed. A hang of the readout after such an
       upset has not been excluded by test.
   * - Pending register write (address and data), TAP data shift register, read data, TDO and write
       latches
     - One register access. An upset during an ADDRESS scan moves the following writes of a burst,
       which software finds by reading the address back.
   * - Correction and upset pulses ahead of the upset flag
     - One extra count in CNT_UPSET and a set flag, which report an upset that did happen.
   * - Event counters (CNT registers)
     - One count, until the counter is cleared. They are monitoring only.
   * - Spy buffer and control, injector delay and pending fire
     - One spy capture or one injection, and only while the spy is armed or the injector is on.

The settings, the voted phase outside the fast control, the readout's notice and release pulses, the
automatic mask's set and clear bits and the shared next value of the copy engine reach all three copies
of the state they load as one signal. A transient on one of these nets at a clock edge can therefore
write one wrong value into every copy.

Register map
------------

Addresses are 16-bit word addresses and data are 32 bits. Unused addresses and bits read as zero and
ignore writes. RW registers are triplicated and reset to the values shown.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - Address
     - Register
     - Access
     - Fields (reset value)
   * - 0x0000
     - ID
     - RO
     - ``{8'h4C, 8'h41, NUM_SLICES[7:0], 8'h01}``
   * - 0x0001
     - SCRATCH
     - RW
     - [31:0] (0)
   * - 0x0002
     - STATUS
     - RO
     - [5:0] pending events, [6] busy, [7] BX0 error flag, [8] upset flag, [9] spy armed, [10] spy done
   * - 0x0003
     - COMMAND
     - WO
     - [0] fire injector, [1] arm spy, [2] clear upset flag. COMMAND reads as zero.
   * - 0x0010
     - INPUT_CTRL
     - RW
     - [3:0] filter_width (2), [7:4] stretch (6), [9:8] lockout (1), [12] mask_all (0)
   * - 0x0011
     - INJECT_CTRL
     - RW
     - [1:0] inject_mode (0), [2] inject_on_test_pulse (0), [7:4] inject_key (5), [14:8] inject_slices
       (0x7F in every build), [23:16] inject_delay (0)
   * - 0x0012
     - AUTOMASK_CTRL
     - RW
     - [15:0] automask_window (1024), [21:16] hot_threshold (20), [24] automask_enable (1)
   * - 0x0020
     - TRIG_CTRL
     - RW
     - [2:0] pretrig_threshold (2), [6:4] valid_threshold (4), [11:8] drift_delay (3), [13:12] trig_mode
       (0), [15:14] pref_mode (1), [17:16] ghost_distance (2)
   * - 0x0021
     - COLLISION_ENVELOPE
     - RW
     - [5L+4:5L] mask of layer L, bit 5L+i for offset i-2 (reference collision envelope)
   * - 0x0022
     - ACCEL_ENVELOPE
     - RW
     - as COLLISION_ENVELOPE (offset 0 on every layer)
   * - 0x0030
     - FAST_CTRL
     - RW
     - [3:0] strobe_min_width (2), [7:4] strobe_max_width (6), [8] auto_resync (0)
   * - 0x0031
     - ORBIT
     - RW
     - [11:0] orbit_length (3564), [27:16] bxn_offset (0)
   * - 0x0032
     - L1A_OFFSET
     - RW
     - [23:0] l1a_offset (0)
   * - 0x0040
     - READOUT_CTRL
     - RW
     - [8:0] l1a_latency (120), [21:16] window (8), [28:24] pre_bins (2)
   * - 0x0041
     - READOUT_ID
     - RW
     - [1:0] dump_mode (1), [27:16] chamber_id (0)
   * - 0x0050
     - SPY_CTRL
     - RW
     - [1:0] spy_trigger (1), [7:4] spy_post (4), [27:16] spy_bxn (0)
   * - 0x0051
     - SPY_STATUS
     - RO
     - [0] armed, [1] done, [7:4] trigger slot, [11:8] next write slot
   * - 0x0100 + w
     - PHASE_DELAY
     - RW
     - bits [3j+2:3j] are the delay of group 8w+j (0), for w < NGROUPS/8 rounded up
   * - 0x0200 + w
     - HOT_MASK
     - RW
     - bit i masks channel 32w+i (0), for w < 3 * NUM_SLICES
   * - 0x0240 + w
     - INJECT_PATTERN
     - RW
     - bit i is channel 32w+i (0)
   * - 0x0280 + w
     - AUTOMASK
     - RO, W1C
     - bit i is the automatic mask of channel 32w+i, a write of 1 clears it
   * - 0x0300 to 0x0308
     - counters
     - RO, WC
     - CNT_PRETRIG, CNT_LCT, CNT_L1A, CNT_EVENTS_SENT, CNT_OVERFLOW, CNT_LOST, CNT_BX0_ERROR, CNT_UPSET,
       CNT_AUTOMASKED
   * - 0x0310 + i
     - CNT_GLITCH
     - RO, WC
     - glitches of strobe i
   * - 0x0318 + i
     - CNT_TOO_WIDE
     - RO, WC
     - too-wide pulses of strobe i
   * - 0x0400 + 32 slot + w
     - SPY_DATA
     - RO
     - raw edge word w (channels 32w to 32w+31) of the BX in spy slot ``slot`` (0 to 15)

The strobe index ``i`` is 0 for BX0, 1 for BC reset, 2 for L1A, 3 for resync and 4 for test pulse. The
counters are 32 bits and saturate. A write of any value clears a counter, and a clear wins over an increment
in the same cycle. CNT_PRETRIG counts BX with at least one pre-trigger, CNT_LCT counts valid LCTs on
``o_lct``, CNT_L1A counts accepted L1A strobes, CNT_EVENTS_SENT counts events whose last word was accepted,
CNT_UPSET counts cycles with a configuration correction and CNT_AUTOMASKED counts channels newly masked by
automatic detection. A clear that takes effect in BX ``B`` removes the counts taken before cycle ``8 B`` and
keeps those taken from then on. A counter takes the pre-triggers of BX ``n`` in BX ``n + 2`` and an LCT in
the BX in which it is on ``o_lct``, so a clear that takes effect in BX ``B`` keeps every pre-trigger of BX
``B - 2`` on and every LCT sent from BX ``B`` on. CNT_OVERFLOW and CNT_LOST take an L1A dated to BX ``l`` in
BX ``l + 1``, CNT_BX0_ERROR takes a BX0 error of BX ``m`` in BX ``m + 1``, and CNT_AUTOMASKED takes a
detection on BX ``m`` in BX ``m + 2``. CNT_L1A, CNT_GLITCH and CNT_TOO_WIDE take a strobe accepted, or a
glitch or too-wide pulse decided, at pin sample ``a`` in cycle ``a + 4``. CNT_EVENTS_SENT takes an event in
the cycle after its last word is accepted, and CNT_UPSET takes a correction in the cycle in which it is
made. The register header ``sw/lia_alct_regs.h`` lists the same addresses and fields for software.

Raw-hit spy
-----------

While armed, the spy stores ``E(m)`` of every BX in slot ``m mod 16``. The trigger BX ``t`` depends on
``spy_trigger``: 0 is the BX in which the arm takes effect, 1 is the pre-trigger BX of the first LCT word
with a valid ``lct0`` after arming, 2 is the first BX with ``bxn(m) == spy_bxn``, and 3 never triggers. The
first BX stored is the one in which the arm takes effect, and an LCT word on ``o_lct`` in that BX counts as
after arming. An arm while armed starts the capture again from the BX in which it takes effect. Storing
stops once BX ``t + spy_post`` has been stored, or at once if it already was. If it already was, the last BX
stored is ``v - 2`` for an LCT word on ``o_lct`` in BX ``v``, or the BX in which the arm takes effect if
that is later. The spy is then done and no longer armed, and SPY_STATUS gives the slot of ``t``. With the
default ``spy_post`` of 4 and drift delays up to 9 the capture holds the pre-trigger BX of the triggering
LCT when that BX is not before the arm. SPY_DATA is meaningful only while the spy is not armed.

Resets
------

``i_rst_n`` resets all control state, loads the reset values of the register map and resets the TAP. The
RAM contents are not reset and are never read before being written. While ``i_rst_n`` is low no port
accepts a transfer: the strobes and TAP pins are held inactive and ``o_daq_valid`` is low. From the
first clock edge with ``i_rst_n`` low, ``o_busy`` and ``o_tdo_en`` are also low and ``o_lct`` is zero.
Before that edge they hold whatever the flops powered up with. A strobe, a wire edge or a TCK edge sampled in cycle 0 is
accepted as usual.

A TAP reset, by ``i_trst_n`` or by five TCK with TMS high, resets the TAP controller, its instruction and
its shift state. ``i_rst_n`` sets the address to 0, and a TAP reset keeps it. A TAP access can start in the
first TCK cycle after it.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - L1A and resync dated to one BX
     - The resync acts first. The L1A gets ``l1a_offset`` as its number.
   * - BC reset and BX0 dated to one BX
     - The BX0 is checked after the BC reset, so it matches.
   * - Register write and scrub in one cycle
     - The written value is stored in all copies, and no correction is counted.
   * - Counter clear and increment in one cycle
     - The counter is zero afterwards.
   * - Automatic mask clear and detection in one cycle
     - The bit stays set.
   * - Last word of an event and an L1A in one cycle
     - The leaving event still counts as pending for that L1A.
   * - Injector firing while masks change
     - The injected vector is masked with the mask in effect for the BX it replaces.
   * - Configuration change with LCTs in flight
     - A change of ``HOT_MASK`` or ``mask_all`` acts on the hit vectors as dated in "Masks, injector and
       one-shots". A change of the envelopes, a threshold, the trigger or preference mode, the drift
       delay, the stretch, the lockout, the ghost distance, the filter width or a phase delay that takes
       effect in BX ``B`` may lose or malform the LCTs on ``o_lct`` in BX ``v`` with ``v - d - 4`` in
       ``B - 20`` to ``B - 1``, where ``d`` is the drift delay before or after the change, and
       CNT_PRETRIG may count or miss the pre-triggers of BX ``B - 20`` to ``B - 1``. Every other
       LCT follows the algorithm. The ring stores the word sent on ``o_lct`` in BX ``v`` as the LCT word
       of bin ``v - d - 4``, with the drift delay ``d`` in effect in BX ``v - 2``.
   * - Configuration change with events pending
     - Events keep the window, pre-bins and dump mode they were created with. No event hangs and none is
       lost. Their LCT words may be missing or stale only when ``L + P`` is below ``d + 3``.
   * - Chamber ID change while an event waits for the link
     - An event whose H1 span (H1 in "Event format") contains the change may carry either chamber ID, and
       its T1 is the CRC of the H1 that is sent. An event whose span lies wholly before or after the
       change carries the old or the new ID.
   * - Drift delay lowered with L1As in flight
     - Ring entries skipped by the change read as zero and never return words from 512 BX earlier.
