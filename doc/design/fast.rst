Fast control and timing
=======================

The fast control unit (``lia_fast``) owns the time base of the block and turns the five
asynchronous strobes, each through its own filter (``lia_fast_strobe``), into one record per BX. It takes
its settings as ``fast_cfg_t`` from ``lia_common_pkg``, so the cathode block uses the same unit.

Time base
---------

The phase counter runs 0 to 7 from the first cycle after reset. ``o_bx_free`` increments in the
cycle after phase 7. Both counters are triplicated registers, and each copy loads its own vote plus
one, so an upset is corrected in the next cycle. The free BX index and the start flag take the load
enable of each copy from the matching copy's vote of the phase. ``o_bx_strobe`` is the output vote of
a triplicated register (``u_bx_strobe``) that is set by reset. Copy k is loaded in every cycle with
the test of its own vote of the phase for phase 7, so the strobe is high in every cycle of phase 0
and during reset. Without an upset the three copies switch at the same edge and in the same
direction, so the vote does not glitch.

Strobe filter
-------------

A synchronized sample of pin sample a reaches the filter in cycle a+2. The filter keeps its state
(low or high), a count of consecutive high samples and a count of consecutive low samples, each
saturating at 15. In the low state a run that reaches the minimum width accepts the strobe. A
shorter run that ends low is a glitch. In the high state a run of low samples as long as the
minimum width returns the filter to the low state. A high run that passes the maximum width is
flagged once per accepted pulse. The accept, glitch and too-wide pulses are registered and go to
``o_events`` in cycle a+3.

Each pin has three synchronizers (``g_sync_copy[k].u_sync``), and each filter holds three copies of
its state (``u_state``: level, both run lengths and the too-wide mark), of its accept pulse
(``u_accept``) and of its glitch and too-wide pulses (``u_events``), all triplicated registers. Copy
k steps from its own vote of the state and the sample of synchronizer k. Two agreeing copies therefore
outvote the third, and the three together act as one filter fed by the majority of the three samples.
A copy that differs, from an upset or from a sample of its own, takes the majority's next state in the
next cycle. The synchronizer instances carry ``keep_hierarchy``, because synthesis would otherwise
join the three equal flops of each pin into one, whose upset would then reach every copy. A single
synchronizer would not be enough: an upset there is a one-sample dip in a strobe, which a minimum width
of 3 or more turns into a glitch and a lost strobe.

The widths are clamped once from the voted settings and go to all three copies, as the other
settings go to all copies of the counters.

Pipeline
--------

Acceptances of BX m arrive in cycles 8m+3 to 8m+10 and are ORed into one bit per strobe of the
dating register ``u_seen``, which is cleared at phase 3. Phase 3 of BX m+1 evaluates BX m and the
record is published at phase 4. The dating register is triplicated. Copy k takes copy k's vote of each
filter's accept pulse and its own vote of the register, and clears at its own vote of the phase, so an
upset of one copy of an accept pulse or of the dating register reaches one copy of the counters at
most and is gone in the next cycle.

======  =====  ==================================================================
cycle   phase  step
======  =====  ==================================================================
8m+9    1      synchronized sample 8m+7 reaches the filter
8m+10   2      last acceptance of BX m registered
8m+11   3      BX m evaluated, counters and candidate loaded
8m+12   4      ``o_bx_rec`` of BX m and the ``bx0_error`` pulse
======  =====  ==================================================================

The wrapped increment of the BX counter, its comparison with the BXN offset, the two L1A increments
and the candidate age tests are computed in phase 3 once for each copy from that copy's own vote,
so a transient in this logic reaches one copy of a triplicated register at most. Copy k reads its
own vote of the dating register. The votes of the dating register enter this logic after the
increment and the comparisons, so they do not lengthen the phase 3 path. The settings are single
copies. The sticky BX0 error flag (``u_bx0_error_flag``) is loaded in the same way as the counters.
The phase 3 of BX 0 evaluates no BX and is skipped by a triplicated start flag. The BX counter resets
to 4095, whose wrapped increment is 0 for every orbit length.

The BX record (``u_record``) is a triplicated register loaded at the dating phase by the load
enable of each copy. Copy k takes the next values of copy k of the BX counter and the error flag,
copy k's votes of the dating register, the L1A counter and the free BX index, and the L1A offset.
``o_bx_rec`` is the output vote, so it changes in phase 4 and holds for one BX. The
``bx0_error`` pulse (``u_bx0_error``) is triplicated in the same way, copy k being set for one cycle
when copy k finds a mismatching BX0 at its dating phase. An upset of one copy of either register
reaches no output and is rewritten in the next cycle. Held once, a flipped L1A bit of the record
would give the readout an extra event with the current L1A number, a flipped resync bit would clear
the correlator's sync error flag, and a false pulse would set it.

Evaluation of BX m
------------------

==================  ==============================================================
value               rule
==================  ==============================================================
bxn(m)              offset if BC reset or realignment, else the wrapped increment
BX0 match           BX0 and (BC reset or increment equal to the offset)
realignment         auto resync, mismatching BX0, no resync, candidate age + 1
                    equal to the orbit length
candidate           cleared by auto resync off, realignment, matching BX0 or BC
                    reset, set to age 0 by another mismatching BX0 (also with a
                    resync), aged while age + 1 is below the orbit length and no
                    resync came, otherwise cleared
L1A number          offset if resync, else the counter
L1A counter         number, plus one if an L1A is dated to BX m
error flag          (flag and not resync) or mismatching BX0
==================  ==============================================================

Storage
-------

======================  =====  ===========
register                bits   triplicated
======================  =====  ===========
phase counter           3      yes
free BX index           10     yes
BX counter              12     yes
L1A counter             24     yes
resync candidate        13     yes
start flag              1      yes
synchronizers           5x2    yes
strobe filters          5x13   yes
dating                  5      yes
BX0 error flag          1      yes
BX record               52     yes
BX0 error pulse         1      yes
BX strobe               1      yes
======================  =====  ===========
