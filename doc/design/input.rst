Input conditioning
==================

The input unit (``lia_input``) turns the wire inputs into a hit vector once per BX.
``lia_input_front`` holds the per-channel pipeline of one 16-channel group (synchronizer, phase
delay, glitch filter, edge dating and lockout timer). ``lia_input_inject`` schedules injector
fires, ``lia_input_automask`` holds the occupancy counters and the automatic mask, and
``lia_input_capture`` applies mask and injector and holds the one-shots and output registers.

Pipeline
--------

Every stage holds one cycle of logic. Delayed sample a is in the tap register in cycle a+3 and
its filtered level in cycle a+4, so the edges of BX m are seen in cycles 8m+4 to 8m+11. The
table gives the cycle in which each register holds the last sample of BX m (D = 0).

======  =====  =========================================================================
cycle   phase  step
======  =====  =========================================================================
8m+8    0      first synchronizer flop
8m+9    1      second synchronizer flop
8m+10   2      tap register (history entry D)
8m+11   3      run counter and filtered level f
8m+12   4      edge and qualified bits of BX m, feeding mask, injector, one-shots and automask
8m+13   5      ``o_hits`` and ``o_raw_edges`` for BX m, stretched-level register loads
8m+14   6      ``o_stretched`` for BX m
8m+15   7      ``o_events.automasked`` for BX m (after two adder stages)
======  =====  =========================================================================

The filter keeps a 3-bit count of consecutive high delayed samples, saturating at 7. The filtered
level is the current delayed sample ANDed with "count at least W-1", which is the AND of the last
W delayed samples for every W from 1 to 8. A leading edge is a high level after a low one.
A 5-bit count of consecutive low filtered samples, saturating at 24, marks an edge as qualifying
when it is at least 8 times the lockout. The count resets to 24 because the level counts as low
before reset ends.

The capture in phase 4 forms H = (fire ? P : E) & ~M. A one-shot restarts when its hit qualifies
or was injected, a masked one loads 0, and any other counts down to 0.

Injector
--------

A fire waits in one register with a countdown of capture phases. A register command in phase 0
of BX k loads inject_delay + 2, because the captures of BX k-1 and BX k come first, and a test
pulse seen in the record at phase 4 loads inject_delay. The fire flag is raised in phase 3 when
the countdown is 0. A new request replaces a waiting one. Built-in track bits are decoded from
inject_key and inject_slices at fixed wire groups and need no storage.

Automatic masking
-----------------

The half-window length is latched at every boundary, and one position counter with a registered
last-BX flag serves all channels. The three fields are one ``lia_tmr_reg`` (``u_window``), each copy
computing its next value from its own vote, and their corrections are not counted. Reset makes the
capture in phase 4 of BX 0 close an empty half-window, so counting starts at BX 0 without special
cases. In the capture of the last BX of a half-window the counts clear and every channel with no low
filtered sample in it is marked stuck. The seen-low bit restarts with the first filtered sample of the
next BX. A hot channel is marked in the capture where its count steps from threshold-1 to the threshold.

Each channel's count and seen-low bit are held once with an even parity bit (``parity_r``). A channel
whose parity fails is blocked from setting its mask bit in that cycle, and its next count is 0 and its
next seen-low bit 1, or the cycle's own sample when the cycle opens a new half-window. The next value
and its parity are computed as if the parity were good, and the parity check selects the dropped value
last, so the check is not in series with the increment and the parity tree. Triplicating the count and
seen-low bit instead would add 14 flops per channel, against one for the parity bit.

The count of newly set bits is added in three registered stages (groups, slices, total).

``lia_input_automask`` is the common automatic masking unit, also used by the cathode block on its
comparator lines. Its parameters are the channel count (``NUM_CHANNELS``), the capture phase
(``CAPTURE_PHASE``, 4 here) and the half-window loaded by reset (``HALF_WINDOW_DEFAULT``, 512 here, half
the reset value of ``automask_window``).

Storage
-------

================================  ====================  ==================
item                              flops per channel     triplicated
================================  ====================  ==================
synchronizer                      2                     no
delay history and tap             8                     no
run count and filtered level      4                     no
low count                         5                     no
edge and qualified accumulators   2                     no
raw edge and hit outputs          2                     no
one-shot count and output         5                     no
count, seen-low and parity        8                     no
automask                          3                     yes
================================  ====================  ==================

This is 39 flops per channel (26,208 at seven slices), with the 93 flops of the triplicated
half-window state beside them. The automask bits and the half-window state are the only triplicated
state of the unit.
