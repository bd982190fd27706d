Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it and saw only the
requirements and the plan. Each finding below was shown with a failing case. The plan was fixed before the
RTL was written, and every finding has a test or run that covers it. A second review of the plan added
the findings R-13 to R-16, which were settled while the units were built.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R-1
     - A key's collision count crosses the pre-trigger threshold two BX before its accelerator count, so
       the same track pre-triggers the key twice and gives a second LCT past the ghost look-back.
     - high
     - The pre-trigger uses the larger count of the enabled envelopes, so one crossing pre-triggers a key
       once.
     - ``tb_pattern dr1``, ``tb_alct trig_dr1``; every random run of ``tb_pattern``
   * - R-2
     - With drift times uniform over 0 to 60 ns, the second hit of a five-layer track lands in the
       crossing BX in only about 70% of tracks, so the efficiency target fails by construction of the test.
     - high
     - Each layer's time is the earliest of its ionization clusters. The expected efficiency per
       live-layer count is worked out in the document on trigger efficiency before any run. The target is
       unchanged.
     - ``tb_alct trig_efficiency`` (``make targets``) against the expectation
   * - R-3
     - Window 32, link stalled, eight events filling the 256 bins. A ninth L1A overflows but its window
       is still copied over the oldest pending event's bins, which then leaves with another event's hits
       under a valid CRC.
     - high
     - Only L1As accepted with data want bins. An assertion checks that the bin write pointer never
       passes the first bin of the oldest pending event.
     - ``tb_match derand_full``, ``tb_alct readout_derand_full``, the formal proof of the event queue
       (bounded)
   * - R-4
     - The spy's next-LCT trigger started the capture at the LCT output, d + 4 BX after the hits, so the
       capture never held the triggering track.
     - medium
     - The spy records a 16-BX circular buffer while armed and stops a programmable number of BX after the
       trigger. The default keeps the pre-trigger BX.
     - ``tb_alct cfg_spy``
   * - R-5
     - An L1A accepted late in BX l is seen only in BX l + 1, after bin l - L - P was read, so the event
       waits for a bin that only a later L1A copies.
     - high
     - Bin b is read in BX b + L + P + 1, and L + P = 511 still finds its data in the 512-BX ring.
     - ``tb_alct readout_l1a_phase``, ``tb_match limits``, ``tb_alct readout_limits``
   * - R-6
     - The window is shrunk while an event is copied. The descriptor still expects 32 bins and the
       formatter waits for ever.
     - high
     - The copy engine loads latency, window and pre-bins only while no window is open, and every
       descriptor records the values its event was copied with.
     - ``tb_match mode_change``, ``tb_alct readout_mode_change``
   * - R-7
     - The host resets the TAP with five TMS-high TCKs in the middle of a write. The path passes
       Update-DR and commits a half-shifted value.
     - medium
     - A register is committed only when at least its length was shifted since Capture.
     - ``tb_alct cfg_tms_reset_mid_write``, the formal proof of the TAP
   * - R-8
     - The drift delay is lowered from 3 to 0. Three LCT history entries are skipped and keep words from
       512 BX earlier, which a later event reads.
     - medium
     - Each history entry stores a lap bit and reads as zero when it does not match.
     - ``tb_match drift_lower``, ``tb_alct readout_drift_lower``
   * - R-9
     - With automatic resync on, one stray BX0 reloads the BX counter and every BXN is wrong for the rest
       of the orbit.
     - medium
     - The counter is realigned only when two BX0s one orbit apart agree with each other and disagree
       with the counter.
     - ``tb_alct fast_stray_bx0``, ``fast_slip``, ``fast_bx0_error``, ``readout_bx0_error``
   * - R-10
     - Random L1As 20 BX apart with no throttling occasionally find eight events pending, because empty
       bins and empty LCT words are sent.
     - medium
     - Summary flops let the formatter skip empty bins, LCT words are sent only for bins with an LCT, and
       the readout target is measured with the trigger source honouring busy.
     - ``tb_alct readout_target`` and ``readout_target_unthrottled`` (``make targets``),
       ``readout_busy_reaction``
   * - R-11
     - Counters cleared every window W mask a channel that sticks just after a boundary only 2W after its
       onset.
     - medium
     - Counting runs over half-windows, so a channel is masked within W of its onset.
     - ``tb_alct trig_robustness``
   * - R-12
     - A noise edge a few BX before a track edge on the same channel kept a non-retriggerable one-shot
       from restarting, so the layer was lost at validation.
     - medium
     - An edge restarts the one-shot when the channel has been low for the lockout time before it.
     - ``tb_alct trig_lockout``
   * - R-13
     - Ordinary register merging reduces the three copies of a configuration bit to one flop, the voter to
       a wire and the correction to a constant, and every sign-off check still passes.
     - high
     - Each copy is its own module, kept as a separate hierarchy level in synthesis, so its flops cannot
       be merged with the other copies.
     - ``make pnr`` counts three copies of every triplicated register in the routed netlist, and ``make
       netlist`` forces one copy in the synthesized netlist and requires its correction and one count
   * - R-14
     - One upset in the phase counter shifts every later BX boundary, and one in the pending count can hold
       busy high for good. Only a reset recovers either.
     - high
     - The phase, BX, ring and L1A counters, the event pointers and counts and the automatic mask bits are
       triplicated, each copy's next value computed from the vote.
     - ``tb_alct cfg_tmr_force``, ``cfg_tmr_control``, ``cfg_tmr_write_scrub``
   * - R-15
     - In a scan chain with BYPASS devices a write shifts more than 32 bits, and a rule that commits only
       exactly 32 bits drops every configuration write.
     - medium
     - A register commits when at least its length was shifted and keeps the last bits shifted in.
     - ``tb_alct cfg_chain``, the formal proof of the TAP
   * - R-16
     - A window of 13 or more bins that crosses the orbit wrap can hold two LCT words with the same 5-bit
       BXN, so their bins cannot be told apart.
     - medium
     - A map word after the header marks the bins that have an LCT word.
     - ``tb_alct readout_orbit_wrap``

Cathode pattern finder
----------------------

The plan of the cathode pattern finder was reviewed in the same way by one reviewer who saw the
requirements, the anode plan and the cathode plan. No fault was found in ordinary operation or in the
budgets (latency with K of 5 or 6, the best-two tree over 224 keys, logic depth per stage, about 40,000
flops, the noise rate and the expected efficiency). The three findings below are at mode changes. A
fourth finding, CR-4, came up while the decoder was specified.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - CR-1
     - A line sends the triad 1, 0, 1 in aligned BX 100 to 102 and the BX delay goes from 2 to 3 at
       BX 101, so bit 100 is repeated. The decoder sees 1, 1, 0, emits the wrong half-strip dated 100 and
       then a phantom triad built from the last bit. A dropped bit, or reset released in mid-triad, breaks
       the framing in the same way.
     - medium
     - After reset and a change of BX delay, sample phase or enable, the CFEB's decoders are held until
       their line shows two 0 bits in a row.
     - ``tb_clct clct_cr1_delay``, ``clct_cr1_reset``; the formal proofs of the triad decoder and of the
       cathode input unit
   * - CR-2
     - A CFEB is enabled at the start of BX 200 and one of its lines started a triad in BX 199. The enable
       is checked on the decoded hit in BX 201, finds the CFEB enabled, and the hit dated 199 turns a
       nearby three-layer track into a CLCT. Clearing a mask bit does the same.
     - medium
     - The mask and enable in effect in the aligned BX of the start bit are taken with it and gate the
       emitted hit. Setting a mask still clears the line's one-shots at once.
     - ``tb_clct clct_cr2_enable``; the masked-line invariant of every ``tb_clct`` test; the formal proof of
       the cathode input unit
   * - CR-3
     - Key 100 pre-triggers in BX 297 and is sent at 299 with a drift delay of 2. The delay becomes 4 at
       BX 300, the tap reads the entry of 297 again at 301 and a second CLCT with the same BXN leaves.
       Lowering the delay from 4 to 2 skips the entries of 296 and 297 without a count.
     - medium
     - The drift delay line is a ring addressed by BX and cleared when read, so a pre-trigger is validated
       at most once. Lost pre-triggers are counted, and the specification lists which are lost.
     - ``tb_clct clct_cr3_drift``, ``tb_clct_pattern drift_changes``; the formal proof of the drift ring
   * - CR-4
     - A sample phase change takes effect in BX k on a CFEB with a BX delay of 2. Holding from aligned bit
       k - 1 releases the decoders on two bits still taken with the old phase, and the next triad is built
       from bits of both phases.
     - medium
     - A phase change holds the decoders from aligned bit k + D, the first bit taken with the new phase.
     - ``tb_clct clct_cr1_delay``, ``tb_clct_input settings``; the formal proof of the cathode input unit

Correlator
----------

The plan of the correlator was reviewed in the same way by reviewers who saw the requirements, the plans
of the anode and cathode blocks and the correlator plan. The findings XR-1 to XR-5 below were fixed in the
plan before the specification was written. XR-6 came up while the tests were written from the
specification.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - XR-1
     - A track at BX 100 whose ALCT pre-triggers one BX late is aligned one BX after its CLCT. The CLCT of
       100 takes it from window BX 101, and the LCT sent for aligned BX 100 carried the ALCT's BXN 101,
       while the CLCT-only and ALCT-only LCTs of the same word carried 100. About 1% of LCTs were
       mis-dated with no flag.
     - high
     - Every LCT of aligned BX t carries the BXN of t: the CLCT's for matched and CLCT-only LCTs, the
       ALCT's for ALCT-only ones.
     - ``tb_corr corr_late_alct``; the model checks the BXN of every LCT in every test
   * - XR-2
     - A sample phase change on the ALCT input cleared the ALCT delay, the window and the delayed CLCTs,
       but not the CLCT delay. A CLCT taken before the change then took the ALCT of another track taken
       after it and sent one track's wire group with the other's half-strip, and the second track's CLCT
       found its ALCT used.
     - medium
     - Any change of sample phase, BX delay, enable, half-width or only-enable flushes everything taken
       before it on both inputs, counting each flushed segment once. LCTs are then formed as if nothing
       had been taken before the change.
     - ``tb_corr corr_changes_inputs``, ``corr_changes_match``, ``corr_random_changes``
   * - XR-3
     - ``alct0`` is malformed (key 115) and dropped, ``alct1`` is well formed. The pairing read ``alct0``
       as absent and gave either a valid LCT with wire key 0 or a CLCT in no LCT and not counted.
     - medium
     - After the check each pair is compacted, so slot 1 is valid only when slot 0 is, with an assertion.
     - ``tb_corr corr_malformed_first``, ``tb_corr_input random``
   * - XR-4
     - ALCTs P and Q in BX t, only P's CLCT in t and Q's CLCT one BX late. The pair rule sent a ghost Q+P
       and marked the whole ALCT pair used, so Q's own CLCT found nothing and Q's LCT was never formed.
     - low
     - A used flag per ALCT. Each CLCT searches in turn, ``clct0`` first, and takes the first free ALCT in
       window order. Only a ``clct1`` that finds none shares the ALCT of ``clct0``.
     - ``tb_corr corr_p_and_q``, ``corr_shared_alct``; assertion ``a_taken_once`` in the match unit
   * - XR-5
     - A BC reset at BX r after BXN 999: an ALCT pre-triggered at r - 2 carries 7, and the expected value
       computed modulo the orbit from the reset counter gave 10, a false mismatch that set the sticky sync
       error flag. The modulo also failed for an orbit shorter than the expected difference.
     - low
     - A 64-BX history of the low five bits of the block's own BX counter. A segment is compared with the
       entry of its capture BX minus the expected difference, and the check is off until the history
       covers that BX after a reset.
     - ``tb_corr corr_bxn_resync``, ``tb_corr_input random``
   * - XR-6
     - The plan's corner case of more than two LCTs of one aligned BX cannot be built. A CLCT searches the
       ALCTs of its own BX first, so an ALCT of BX t is still free after the match of BX t only when every
       CLCT of t took another ALCT of t, and at most two LCTs of one aligned BX are ever formed. A count of
       LCTs lost in the merge would never move.
     - low
     - The specification states it. The merge ranks the two LCTs without a loss count, an assertion checks
       that no aligned BX has more than two, and ``CNT_LCT_LOST`` counts the LCTs lost to a change of
       setting.
     - assertion ``a_two_candidates`` in every ``tb_corr`` run; ``tb_corr corr_many_candidates``

RTL review findings
-------------------

A review of the cathode RTL against its specification found the faults below in units that both blocks
share. Each was fixed in the design. The tests of RV-1 and RV-3 fail on the old design. RV-2, RV-4 and
RV-5 change the structure, not the waveforms, so their tests check that the fixed design keeps its
behaviour, and the upset they guard against was shown only on the unit alone. A later review of the
released RTL found RV-6, whose tests force the node in one copy and check that the other two outvote it,
and runs on new seeds found RV-7, whose seed fails on the old design.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Case
     - Fault and fix
     - Test or run
   * - RV-1
     - A correction one or two cycles before a clear of the upset flag left the flag set, because the
       flag was set two cycles after the correction and cleared at once. The clear is now delayed by the
       same two cycles.
     - ``tb_alct cfg_upset_clear_timing``, ``tb_clct clct_upset_clear_timing``
   * - RV-2
     - The three copies of the BX counter, the resync candidate and the L1A counter loaded one
       precomputed register, so an upset in it reached every copy. The next values are now formed from
       the vote in the loading cycle.
     - ``tb_alct cfg_tmr_control``, ``tb_clct clct_tmr_control``
   * - RV-3
     - Checks that compare with the previous cycle fired after a reset one edge long.
     - ``tb_alct reset_one_edge``, ``tb_clct clct_reset_one_edge``
   * - RV-4
     - A single upset of the pending flag of the write hold or of the TAP's write request could replay or
       drop a register write. Both are triplicated.
     - ``make formal`` (TAP proof with the triplicated request)
   * - RV-5
     - ``o_bx_strobe`` left the fast control unit from a decoder of the voted phase. It now comes from a
       flop.
     - every top-level test (the scoreboards check ``o_bx_strobe`` in every cycle)
   * - RV-6
     - The vote and the load multiplexer of a triplicated register were formed once and fed all three
       copies, so a transient on that node at a clock edge wrote one wrong value into every copy, which
       scrubbing could not correct. Each copy now votes the three copies itself and loads its own next
       value on its own load enable, taken from its own copy of the write request. Counters and pointers
       form their next value per copy.
     - ``tb_alct cfg_tmr_vote_load``, ``cfg_tmr_control_vote_load``, ``cfg_tmr_write_request``, the same
       three ``clct_`` tests in ``tb_clct``; ``make formal`` (triplicated register proof)
   * - RV-7
     - After a change of trigger settings the anode's ghost cancellation compared the first pre-triggers
       of the new settings with survivors of the last BX of the old ones, which the specification leaves
       free, so the design and the model disagreed (``cfg_change_trigger`` at seed 239). Candidates
       pre-triggered in the first BX of new settings now skip the look-back, in the specification, the
       model and the design.
     - ``tb_alct cfg_change_trigger`` at seed 1, and at seeds 205 and 239 at two slices

Upsets that outlast their cycle
-------------------------------

A review of the released RTL found state held once whose single upset spoils more than the one LCT, event
or register access it hits (U-1 to U-4). The plan to protect it was then reviewed in the same way as the
architecture, by a reviewer who saw the requirements, the anode plan, the specifications and the
hardening plan, which added H-1 to H-7. Each test of U-1 to U-4 and H-1 to H-3 flips one copy at a chosen
cycle under traffic, compares every output with the model and fails when the same flip is made in two
copies, so the vote no longer hides it.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - U-1
     - One upset in the L1A or BC reset filter of the fast control makes or drops an L1A or a BC reset,
       which all three copies of the L1A and BX counters take from the one accepted strobe. Event numbers
       or the BXN of every later event and LCT are out of step until the next resync. The BX0 error flag,
       held once, can be set for ever by one upset.
     - high
     - Three synchronizers and three filters per strobe, each filter copy stepping from the majority and
       its own synchronizer. The register that gathers a BX's strobes is triplicated, and copy k of the
       counters and of the BX0 error flag loads from its copy k.
     - ``tb_alct fast_strobe_upsets``, ``fast_bx0_flag_upset``, the same two ``clct_`` and ``corr_``
       tests; ``make formal`` (strobe filter upset proof)
   * - U-2
     - After a WRITE_INC that leaves the TAP in Run-Test/Idle, one flip of the controller state to
       Exit1-DR lets the next access's first TMS-high edge enter Update-DR, which commits the last data
       again at the next address. Scrubbing then keeps the wrong value.
     - high
     - The controller state, instruction, shift count, address and TCK edge detector are triplicated,
       each copy stepping from its own vote.
     - ``tb_alct cfg_tap_state_upset``, ``tb_clct clct_tap_state_upset``, ``tb_corr
       corr_tap_state_upset``; ``make formal`` (TAP upset proof)
   * - U-3
     - One upset of the correlator's sync error flag marks every later LCT of the chamber until software
       clears it. The configuration upset flag, held once, marks every later anode event header.
     - high
     - Both correlator flags with their gathered requests, and the upset flag, are triplicated.
     - ``tb_corr corr_flag_upsets``, ``corr_upset_flag_copy``, ``tb_alct cfg_upset_flag_copy``,
       ``tb_clct clct_upset_flag_copy``
   * - U-4
     - One upset of a quiet channel's occupancy count to one below the hot threshold, or of its low-seen
       bit at the end of a half-window, masks the channel until software clears it.
     - medium
     - An even parity bit per channel over the count and low-seen bit. A channel whose parity fails drops
       its half-window and sets no mask bit. The half-window state is triplicated.
     - ``tb_alct input_automask_upset``, ``tb_clct clct_automask_upset``; ``make targets``
       (``trig_robustness``, ``clct_robustness``)
   * - H-1
     - The TAP's pin synchronizers were single. One TMS upset at a TCK edge steps all three controller
       copies the same wrong way, so the rest of a WRITE_INC burst lands at wrong addresses, and with
       TCK running while idle it can lead the TAP into Shift-DR and a later spurious write.
     - medium
     - Three synchronizers, copy k of the TAP's triplicated state stepping on synchronizer k.
     - ``tb_alct cfg_tap_sync_upset``, ``tb_clct clct_tap_sync_upset``, ``tb_corr corr_tap_sync_upset``;
       ``make formal`` (TAP upset proof with one synchronizer copy free)
   * - H-2
     - One flip of the instruction shift register during Shift-IR of WRITE_INC commits READ, which holds
       for the whole burst.
     - medium
     - The instruction shift register is triplicated. The data shift register, which also carries an
       address, stays single, and the specification says that software reads the address back.
     - the TAP tests of H-1; ``make formal`` (TAP upset proof)
   * - H-3
     - The record of each BX was held once. A flip of its L1A bit gives the readout's triplicated pointers
       an extra event that shares its number with the next, and a flip of its resync or BX0 error bit
       clears or sets the correlator's sync error flag in all three copies.
     - medium
     - The record, the BX0 error count pulse and ``o_bx_strobe`` are triplicated, each copy loaded from
       its own copies of the fast control's state.
     - ``tb_corr corr_fast_record_upsets``, ``tb_alct fast_record_upset``, ``tb_clct
       clct_fast_record_upset``
   * - H-4
     - A parity failure in a stuck channel's first complete half-window drops that half-window, so the
       channel is masked up to 1.5 times ``automask_window`` after its onset.
     - low
     - The bound is stated in both specifications. A correcting code was not chosen because of its area.
     - none, the bound is not tested
   * - H-5
     - If the parity were recomputed from a corrupted count when the low-seen bit is rewritten, a flipped
       count would become consistent and could later mask a quiet channel.
     - none
     - Not a fault of the design: the parity is checked in every cycle before any write, and a failure
       drops the channel's state in that cycle.
     - ``input_automask_upset``, ``clct_automask_upset``
   * - H-6
     - An upset of one channel's one-shot count stretches its hit up to 15 BX, so LCTs near it can gain a
       layer in several BX.
     - low
     - None in this release. Listed as held once in the specification.
     - none
   * - H-7
     - An upset of the slice summary of a bin, or of a bin memory word, shared by overlapping windows
       spoils every event that reads that bin.
     - low
     - None in this release. Listed as held once in the specification.
     - none
