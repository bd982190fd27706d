Liathach-ALCT verification
==========================

The block is verified at its top level by one module-based SystemVerilog testbench, ``tb_alct``, against
one transaction-level reference model. The model and the tests are written from the interface
specification. Expected values come from the model, never from the design. The pattern finder and the
L1A matcher also have unit testbenches of their own (``tb_pattern`` and ``tb_match``).

Testbench
---------

``tb_alct`` instantiates ``lia_alct`` with ``NUM_SLICES`` taken from ``LIA_NUM_SLICES``, drives random
levels on every pin while ``i_rst_n`` is low, and counts cycles from the release of reset exactly as the
specification does (cycle 0 is the first cycle with ``i_rst_n`` high). Every run starts the block from a
random register state, which the simulator sets, and then resets it. A cycle watchdog ends a run that
exceeds its cycle limit (``+WATCHDOG=n``) and fails it.

.. list-table:: Bus-functional models
   :header-rows: 1
   :widths: 24 76

   * - Model
     - Function
   * - ``lia_tb_chamber``
     - Sloped tracks inside the collision envelope and straight accelerator tracks. Each live layer's
       arrival time is the earliest of 1 + Poisson(3) clusters, each uniform over 0 to 60 ns, plus one
       sample of jitter. The crossing is placed so that a zero-drift hit is accepted in the first sample
       of the crossing's BX. Layers are missing with probability 2 %, one layer can be dead, noise is
       0.1 % per channel per BX, and hot, stuck and chattering channels start at chosen BX.
   * - ``lia_tb_discriminator``
     - Turns each charge into a pulse with a random time over threshold (6 to 30 samples) and a bounce
       after the falling edge in 10 % of pulses.
   * - ``lia_tb_fast_driver``
     - Strobes of any width at any sample: nominal four-sample strobes, glitches, stretched, bounced and
       too-wide pulses, strobes on consecutive BX.
   * - ``lia_tb_jtag``
     - TCK with high and low phases of 8 cycles or more, every TAP path including the pause states,
       TMS-high and ``i_trst_n`` resets in the middle of a shift, and BYPASS devices before and after the
       block in one chain. It keeps a reference of the block's TAP (state, instruction, address, commit
       rule) that checks ``o_tdo_en`` at every rising TCK and passes every committed write to the
       scoreboard.
   * - ``lia_tb_link_sink``
     - Ready high in a random half of the cycles. It checks that a stalled word and ``o_daq_last`` are
       held, that ``o_daq_valid`` is low in reset, and collects the events.

The scoreboard (``lia_tb_scoreboard``) steps the reference model with the pin values of every cycle. The
JTAG driver gives each committed write the pin sample ``t`` at which TCK is first low after Update-DR,
and the scoreboard applies the write in BX ``ceil((t + 5) / 8)``, as the specification does. For a change
of a trigger setting that the specification does not date to a BX, the LCTs it leaves free (``o_lct`` in
BX ``v`` with ``v - d - 4`` in the 20 BX before the change, for the old and the new drift delay) are not
compared and enter the readout model as they were seen, in the bin the specification gives. Every
other LCT is compared. The spy model takes the arms, these LCT words and the model's raw edges, and keeps
the BX that each spy slot holds. Each BX's ``o_lct``
is compared 17 BX after it was sent, once every change that could free it is known, and the summary
line of every run gives the number left free.

.. list-table:: Checks made in every test
   :header-rows: 1
   :widths: 26 74

   * - Check
     - Rule
   * - LCT comparison
     - ``o_lct`` of every BX equals the model's word, and it changes only at phase 0.
   * - Fixed latency
     - Every valid LCT on ``o_lct`` in BX ``v`` carries the BXN of BX ``v - d - 4``, taken from the
       fast-control model alone.
   * - Event comparison
     - Every event equals the model's event word by word, and the number of events equals the model's.
       The chamber ID of H1 is the one in effect in the cycle in which the link sink first saw H1. A bin
       read before the BX in which the ring stores its last LCT word (``L + P`` below ``d + 3``) may carry
       that word, the word the entry held when it was read, or none. Its hits are compared exactly.
   * - One event per L1A
     - Event ``i`` carries the number and the BXN of the L1A notice that the readout model gave it, the
       notices of the fast-control model come in order, and the notices passed over since the previous
       event are lost L1As, which the event flags as lost.
   * - Masked channels
     - No frame holds a hit on a channel that ``HOT_MASK``, ``mask_all`` or the automatic mask of the
       model masked in the bin's BX.
   * - Phase
     - ``o_bx_strobe`` is high exactly in phase 0 and throughout reset.
   * - Reset
     - ``o_lct`` is zero and ``o_busy``, ``o_tdo_en`` and ``o_daq_valid`` are low while ``i_rst_n`` is
       low.
   * - TAP
     - ``o_tdo_en`` is high exactly in Shift-IR and Shift-DR of the reference TAP.

Every test ends with ``TEST <name> PASSED`` or ``TEST <name> FAILED: <reason>``. A test that needs LCTs or
events fails when none was compared, so a check that cannot run is never a pass.

Running
-------

Tests are tasks selected by ``+TEST=<name>``, and ``+SEED=<n>`` seeds the stimulus. The test list
``dv/tests/tests.lst`` holds one run per line (``<top> <test> <seed> [plusargs]``), and ``make test`` runs
it. ``trig_efficiency`` prints the efficiency of the tracks with four or more layers, their number and
the 95% Wilson score interval. The same testbench builds with Verilator (``--binary --timing
--assert``), which measures line and branch coverage.

The layout builds the larger memories of ``lia_ram_sp`` from the ASAP7 RAM macros, split into banks
and lanes, when ``LIA_ASAP7_MACROS`` is defined, and every other build uses its flop array. The list's
runs with ``+define+LIA_ASAP7_MACROS=1`` (``smoke``, ``readout_derand_full``, ``readout_dump_modes``,
``readout_random_ready`` and ``cfg_spy`` in both sizes, ``readout_overlap`` and ``readout_lct_two_laps``
at full size only) build the memories so, with the project's
simulation models of the macros in ``rtl/macros``, and compare the block's ports with the reference
model as every other run does. At full size they reach every macro shape of the block, and in both
sizes a read of a bank other than that of the last write or idle cycle. A model holds its read data
until its next read and starts from random contents, as the simulator starts the block.

``make test``, ``make coverage`` and ``make mutants`` start the longest runs first, in the order of
``dv/coverage/durations.tsv``. The table holds the processor time of every run under the simulator and
under Verilator, of every Verilator build and of every make target that ``make ci`` runs as one job. A run missing from the table starts before all the others,
so a new test never begins last. The table sets only the order, never which runs are made or how they are
judged. Each runner writes the times of its last run to ``times.tsv`` in its build folder, and ``python3
dv/coverage/durations.py`` writes the table again from those of a full ``make ci``.

``make coverage`` builds every testbench once for each set of macro definitions in the test list. A build
compiles one file at a time and takes one of the ``JOBS`` places like a run, and the builds with the most
run time behind them start first. The runs of a build start as soon as it is done. It leaves out the testbenches named
in ``COVERAGE_LEAVE_OUT`` (``tb_chamber``), because their runs reach only RTL that the blocks' own
testbenches measure, and the runs that define a macro named in ``COVERAGE_LEAVE_OUT_DEFINES``
(``LIA_ASAP7_MACROS``), because each of their two sets of definitions would cost one more Verilator
build of ``tb_alct`` (1,069 and 1,311 processor-seconds for the two builds of ``tb_alct`` now made, in
``dv/coverage/durations.tsv`` from a full ``make ci`` on eight cores). It prints the number of runs left out. The macro
branch of ``lia_ram_sp`` is therefore not in the line and branch figures.

The anode, cathode and correlator testbenches force design signals only from processes that never
wait. A test sets a request, and the process serves it in the same time step. The request state and
the processes come from ``dv/tb/lia_tb_force.svh``, which all three testbenches share. Verilator evaluates the
logic behind a signal forced from a waiting process again at every scheduling step, several times per
cycle, and such forces made the coverage runs several times slower. The upsets of the TAP pin
synchronizers and the instruction shift register come from ``dv/tb/lia_tb_tap_sync.svh``, also shared,
in which one process votes the synchronizer outputs as the block does to find the cycles in which a TCK
edge reaches the flops, and makes every force of those tests.

``make mutants`` plants each mutant in a copy of the sources and runs the first test that its row
selects. Only when that test passes do the row's other tests follow, in the row's order and two at a
time, and the mutant stops at the first kill. A row listed in ``dv/mutants/waivers.txt`` or
``proved.txt`` is expected to survive, so all of its tests start at once. A kill counts only when the
same run passes on the unmutated sources. The runner takes that result from the ``times.tsv`` of ``make
test`` when no file that a simulation reads (in ``rtl``, ``dv`` and ``sw``, leaving out the runners'
scripts, lists and tables) has changed since, and otherwise runs the test on an unmutated copy. A copy
that does not build and a run stopped at its wall-clock limit kill nothing.

``make mutant-proofs`` runs the equivalence checker on each ``dv/mutants/equivalence/M<nn>.eqy``
against a copy that carries the mutant's line. A mutant that changes only a reset value is proved by
k-induction (the ``sby`` strategy), because the ``sat`` strategy was seen to pass a flop whose reset
value alone differs. Such a proof wraps the unit in a harness under ``dv/mutants/equivalence`` with the
block's own timing unit, so that the phase restarts at 0 with the reset as in the block, and the
partition that holds the mutated logic is merged with the phase counter. M65 and M92 are proved this
way.

``TB_BLOCKS`` in the Makefile names each block with its RTL file list and the prefix of its mutant units.
``make coverage`` reports the figures of every block so named, and ``make mutants`` allows two waived
rows in each. ``.ci/run`` runs ``make ci``, which puts the jobs of every target (each lint and elaboration
target, each formal and mutant proof, each test run, each Verilator build and run, each mutant run) into
one pool of ``JOBS`` processes, the longest first by ``durations.tsv``. The killing runs of the mutants
are checked against the results of ``make test`` once it is done. The run prints each target's result,
wall time and processor time, and each target's log follows under ``build/ci``. The targets can still be
made one by one, each with a pool of its own.

Fast-control and configuration tests
------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``smoke``
     - Random tracks with noise and random L1As at the defaults, every comparison.
   * - ``fast_consecutive_l1a``
     - Bursts of two to five nominal L1As on consecutive BX, all accepted, one event each, CNT_L1A.
   * - ``fast_pulse_shapes``
     - On every strobe at minimum widths 2 and 4: glitches of every width below the minimum, stretched,
       bounced and too-wide pulses, a low gap of exactly the minimum width. CNT_GLITCH, CNT_TOO_WIDE,
       CNT_L1A and CNT_BX0_ERROR against the model.
   * - ``fast_two_l1a_one_bx``
     - Two L1As accepted in one BX (bounce with a low gap of the minimum width), four times. One event
       and one L1A number per BX, CNT_L1A counts both strobes.
   * - ``fast_strobe_phases``
     - L1As accepted at each of the eight samples of the BX at the default ``L + P``, at the minimum
       (``L + P = 6``) and at the maximum (``L + P = 511``, 32 bins). Every event against the model.
   * - ``fast_bc_reset_resync``
     - BC reset and resync in mid-traffic with a nonzero L1A offset, resync and L1A in one BX, BC reset
       and BX0 in one BX (no error).
   * - ``fast_bx0_error``
     - A matching BX0, then a BX0 at a wrong count while events are read out. Error count, the flag in
       later headers and in STATUS, cleared by resync.
   * - ``fast_stray_bx0``
     - Auto resync on, BX0 every orbit of 200 BX and one stray BX0. Counted once, no BXN change.
   * - ``fast_slip``
     - Auto resync on, the BX0 phase slips by 7 BX. Two errors, realignment one orbit after the slip.
   * - ``fast_resync_bx0_candidate``
     - Auto resync on, orbit of 27. A resync in the BX of a mismatching BX0 (sampled before and after
       it), one or two BX before it, or in the BX of the next one an orbit later, which then only
       becomes the candidate. H1 of an L1A two BX after each BX0 carries the BXN of the specification.
   * - ``fast_orbit_offsets``
     - Orbit length, BXN offset and L1A offset changed, the L1A counter wrapping past 2^24, BXN wrapping
       at both orbit lengths.
   * - ``fast_reset_strobes``
     - Every strobe held high through reset and released in cycle 0 (glitch counted), an L1A held into
       cycles 0 to 3 (accepted in BX 0), strobes during reset ignored.
   * - ``cfg_idcode_bypass``
     - IDCODE after a TMS-high reset and after ``i_trst_n``, Capture-IR value, BYPASS for code 0xF and
       for unused codes, pause states inside scans, every arc of the TAP state machine.
   * - ``cfg_registers``
     - Reset value of every RW register and ID, STATUS after reset, unused addresses read zero, random
       values written to every RW register with WRITE_INC and read back with READ_INC, writes to
       read-only and unused addresses ignored, single WRITE and READ of the registers below 0x0100.
   * - ``cfg_header``
     - Every value of the register header equals the register package's, neither has a name the other
       lacks, and the addresses and writable fields agree with the register map of the model.
   * - ``cfg_tms_reset_mid_write``
     - Five TCK with TMS high after 2 to 27 bits of a WRITE and in an ADDRESS scan. Nothing is committed.
   * - ``cfg_trst_traffic``
     - ``i_trst_n`` in the middle of a write scan with tracks and L1As running. Trigger and readout are
       undisturbed and the configuration is unchanged.
   * - ``cfg_chain``
     - Chains of 2+3, 0+1, 1+0 and 3+2 BYPASS devices around the block. IDCODE, writes and block reads.
   * - ``cfg_first_cycle``
     - A TAP access whose first rising TCK is in cycle 0 after ``i_rst_n``, and one in the first cycle
       after ``i_trst_n``.
   * - ``cfg_tmr_force``
     - One copy of TRIG_CTRL, ORBIT and SCRATCH inverted in one bit for one cycle by a force in traffic.
       Corrected within a cycle, CNT_UPSET counts 3, the upset flag reaches STATUS and the headers, clears
       by COMMAND bit 2, and no LCT or event changes.
   * - ``cfg_tmr_control``
     - One copy of the phase counter, the BX counter, the L1A counter, the event queue state (every
       bit) and 16 automatic mask bits inverted for one cycle in traffic. Each copy agrees again in the
       next cycle, CNT_UPSET stays zero, the upset flag stays clear, and every LCT and event equals the
       model's.
   * - ``cfg_tmr_write_scrub``
     - A SCRATCH copy inverted in the last cycle before a SCRATCH write takes effect, three times. All
       copies hold the written value in the next cycle and CNT_UPSET stays zero.
   * - ``cfg_counter_clear_increment``
     - A SCRATCH copy inverted in the last cycle before a clear of CNT_UPSET takes effect, so that the
       correction meets the clear. CNT_UPSET reads zero afterwards, and a later correction counts one.
   * - ``cfg_counter_clear_boundary``
     - A collision track injected by a test pulse in BX ``n`` of a quiet chamber, and a clear of
       CNT_PRETRIG or CNT_LCT that takes effect in BX ``n - 3`` to ``n + 10``, each counter once in every
       BX. The pre-trigger counted in BX ``n + 2`` and the LCT on ``o_lct`` in BX ``n + 7`` are kept
       exactly when the clear takes effect in their BX or earlier, and both counters equal the model's
       after every clear.
   * - ``cfg_upset_clear_timing``
     - A clear of the upset flag by COMMAND bit 2, each time with one copy of SCRATCH, TRIG_CTRL or ORBIT
       inverted for one cycle 9, 5, 2 or 1 cycles before the cycle in which the clear acts, in that cycle,
       or 1, 2 or 7 cycles after it, twice each in random order under traffic. STATUS shows the flag clear
       after a correction before the clear and set otherwise, and CNT_UPSET counts every correction,
       against the specification and the model.
   * - ``cfg_tmr_vote_load``
     - The voter output of one copy of TRIG_CTRL or SCRATCH inverted in one bit, or its load enable
       asserted, from one falling edge to the next, twelve times in traffic with every copy of each
       register taking both kinds. A forced load enable takes the held data of the last write (zero),
       which differs from the register. The forced copy differs after the edge, the output vote equals
       an untouched copy in both cycles, the copies agree one edge later, and CNT_UPSET counts every
       correction against the model.
   * - ``cfg_tmr_control_vote_load``
     - As ``cfg_tmr_vote_load`` on the phase counter (voter output) and the BX counter (voter output and
       load enable), each copy once, outside the phase in which the BX counter loads. All six registers
       of the fast control agree two edges after the force, CNT_UPSET stays zero, the upset flag stays
       clear, and every LCT and event equals the model's.
   * - ``cfg_tmr_write_request``
     - One copy of the TAP's write request or of the write hold's pending flag inverted for one cycle,
       six times while idle after a clear of CNT_L1A and six times while a SCRATCH write is under way
       (a copy that is high set low). An idle flip applies nothing in the 24 cycles after it, the written
       value reads back, CNT_L1A (which a replayed clear would zero) and CNT_UPSET equal the model's, and
       the upset flag stays clear.
   * - ``fast_strobe_upsets``
     - Every strobe under tracks and L1As with minimum width 3, an orbit of 64 BX and a BXN offset of 5.
       BX0 mostly at the right count after BC resets, test pulses firing the injector, resyncs loading a
       nonzero L1A offset. In 80 rounds one copy of a strobe filter's state is inverted in one bit from
       just before its pulse reaches the filter to after it is idle again, or at a random cycle, one
       copy's accept is set for a cycle with no strobe near or cleared in the cycle of an accept, one
       bit of one copy of the dating register is inverted in each phase of the BX, and one copy's
       filter events are inverted, also during a glitch. Each copy agrees again one edge later, every
       LCT, event and counter equals the model's, and STATUS shows the model's BX0 error flag.
   * - ``fast_bx0_flag_upset``
     - One copy of the BX0 error flag set for a cycle while it is clear, 18 times under traffic, half of
       them within three BX of an L1A's dating. No header carries the flag and STATUS shows it clear.
       A BX0 at a wrong count then sets it, one copy cleared leaves it set, and a resync with an L1A
       in its own BX clears it. Headers, STATUS and CNT_BX0_ERROR against the model.
   * - ``fast_record_upset``
     - One copy of the BX record changed in each phase of a BX under tracks and L1As, with an orbit of
       200 BX and an L1A offset of 0x123. The L1A bit is set in a record without an L1A and cleared in
       one with an L1A, the BX0 error flag and resync bits are set in records with and without an L1A,
       and one bit of the BXN, L1A number, free BX count or another strobe is inverted. One copy of the
       BX0 error pulse is set for a cycle and one copy of the BX strobe inverted in each phase. After a
       BX0 at a wrong count the flag bit is cleared and the resync bit set in the same way, and two more
       BX0 errors have their pulse cleared in one copy. Four resyncs then have their bit cleared in one
       copy. Every LCT, event, event number, BXN, header flag, counter and STATUS equal the model's, and
       the copies agree at the end.
   * - ``cfg_upset_flag_copy``
     - As ``fast_bx0_flag_upset`` for the configuration upset flag. CNT_UPSET stays zero, then one
       correction of SCRATCH sets the flag and counts once, one copy of the flag cleared leaves it set,
       and COMMAND bit 2 clears it.
   * - ``cfg_tap_state_upset``
     - After a WRITE_INC block of INJECT_PATTERN words, one copy of the TAP state set from Run-Test/Idle
       to Exit1-DR with TCK low or high, six times. The next access is a further WRITE_INC word or a
       block read, and the words written, the word after them and SCRATCH read back as the model
       holds them. Then random accesses under single-bit upsets of one copy of the state, instruction,
       shift count, address and TCK edge detector every 3 to 50 cycles. Every read equals the model
       and each copy agrees one edge after its upset.
   * - ``cfg_tap_sync_upset``
     - Four rounds of a WRITE_INC burst of two to four INJECT_PATTERN words, one more word through the
       same instruction, an ADDRESS scan whose capture must give the address the model holds, and a
       block read of the words and the word after them. One bit of the first or second flop of one
       synchronizer is inverted in about a third of the cycles in which a rising TCK edge reaches the
       flops (with TMS high and low), in some cycles of a falling edge, four times with TCK stopped
       after each round and at random cycles, so that every pin is set to 1 and to 0 against its level.
       One copy of the instruction shift register is flipped once in each Shift-IR of WRITE_INC, half of
       the time in a cycle in which it shifts, and now and then at other times. A TMS upset at a rising
       edge with TCK running in Run-Test/Idle and in Test-Logic-Reset must leave every copy of the TAP
       state as it was, and TRST_N is released in one flop for a cycle while the pin is low. Every
       read, IDCODE, SCRATCH and CNT_UPSET equal the model, and the synchronizer, instruction shift and
       TAP copies agree at the end.
   * - ``input_automask_upset``
     - Automatic masking with a threshold of 5 and a window of 32 BX. The count of about 30 quiet
       channels set to 4 (one bit from zero) in successive cycles around the capture of a single edge,
       and the low-seen bit of about 24 quiet channels cleared in successive cycles around the end of a
       half-window, twice each. One copy of the half-window state inverted twelve times, half of them in
       the last BX of a half-window. Then a hot and a stuck channel. The mask of the block is compared
       in every BX with the model's, which it may follow by up to four BX, and the AUTOMASK registers,
       CNT_AUTOMASKED and every LCT and event equal the model's.
   * - ``cfg_counters``
     - Every counter cleared, then a mixed run with noise, hot, stuck and chattering channels, glitches
       and too-wide strobes. Every counter and the AUTOMASK registers against the model, then cleared.
   * - ``cfg_spy``
     - Spy armed with the next-LCT trigger and with a BXN match. A track is sent, and the trigger slot,
       the status bits and the raw edges of the captured slots are compared with the model.
   * - ``cfg_spy_bxn_match``
     - BXN-match trigger 300, about 4 and 100 BX after the arm, with post lengths 15, 4 and 0, under
       tracks and noise. Trigger slot, next write slot, status bits, and the raw edges of every slot
       stored since the arm against the model.
   * - ``cfg_spy_never``
     - Never trigger at an orbit of 100 BX with LCTs in traffic. The spy stays armed and not done over
       more than four orbits. A BXN match that can only occur after the orbit is restored then ends the
       capture, and all 16 slots are compared with the model.
   * - ``cfg_spy_arm_lct_in_flight``
     - Next-LCT trigger with the LCT word on ``o_lct`` in the BX before the arm, in the arm BX and 1 to 20
       BX after it, with ``spy_post`` 0, 4 and 9, so that the capture ends with the arm BX, with BX
       ``v - 2`` or with BX ``t + spy_post``. An arm in the middle of a capture then starts it again, and
       SPY_STATUS, STATUS and every slot, each BX marked by hits on layer 0, are compared with the model.
   * - ``cfg_change_trigger``
     - SCRATCH written with the falling TCK seen at each phase 0 to 7, the copies checked in the cycle
       before and the cycle of the BX the specification gives. Then hot mask words, mask-all, both
       envelopes, TRIG_CTRL (thresholds, modes, drift delay, ghost distance), stretch and lockout
       changed at random TCK phases while tracks, noise and L1As flow. Every LCT outside the free
       window and every event against the model, including the candidates of the first BX of new
       settings, which ghost cancellation compares within their own BX. When the ghost distance after
       an undated change is 3, straight six-layer tracks 3 keys apart pre-trigger in the BX before the
       BX of effect and in it. Random settings can leave the trigger nearly idle, so rounds of 6000 BX
       of changes repeat, up to eight, until at least 200 LCT words have been compared.
   * - ``cfg_change_readout``
     - Latency, window, pre-bins and dump mode changed at random TCK phases while L1As arrive every 4 to
       24 BX and the link is ready a quarter of the time. At least three changes land while a window is
       being copied and three while events are queued. Every event against the model, every L1A
       accepted, and the link drains.
   * - ``readout_chamber_id_change``
     - Chamber ID changed about every 76 BX at random TCK phases with events queued. Some changes hold H1
       on the link across them, some let H1 first show 2 cycles before to 5 cycles after the change, and
       some hold the previous event's T1 so that H0 first shows next to the change. Every header is
       exact outside the span of the specification and may carry either ID inside it.
   * - ``cfg_change_filter``
     - The filter width (0, 1, 8 and values between) and whole PHASE_DELAY words written at random TCK
       phases while tracks, noise and L1As flow. Short and bounced pulses start and end on either side
       of the first sample of each BX of effect, tracks pre-trigger from the BX before it to two BX
       after, and an L1A reads out BX B - 4 to B + 5. Every LCT outside the free window and every event
       against the model, which applies a new width or delay from the first delayed sample of BX B.
       CNT_PRETRIG and CNT_LCT are cleared after the last change, then every counter and the AUTOMASK
       registers are compared with the model.
   * - ``readout_chamber_id_start``
     - Chamber ID changed about every 80 BX with events queued behind a link ready a tenth of the time.
       Three rounds in four hold the previous event's T0 and let it go so that its T1 first shows 3
       cycles before to 2 cycles after the change, then hold T1 for 8 to 120 cycles. The fourth holds a
       T1 so that the next H0 first shows in the cycle of the change or the one before. Every header is
       compared with the model, and every event whose span holds one written ID must carry it.
   * - ``fast_orbit_change``
     - The orbit is shortened while the BX counter is one below, at and above the new length minus one,
       with a track in every BX, and a new offset is set next to a BC reset. Every BXN against the
       model, which dates the orbit length of BX m to BX m + 1.
   * - ``fast_auto_resync_clear``
     - Orbit of 1000 BX, auto resync on. A mismatching BX0, then auto_resync cleared and set again, then
       a mismatching BX0 one orbit later, which must not realign, then a third, which realigns. Three
       BX0 errors, one realignment, BXNs of every LCT and event against the model.
   * - ``reset_mid_traffic``
     - ``i_rst_n`` in the middle of traffic and readout, then an L1A and a TAP access in cycle 0.
       Configuration back to its reset values, later traffic against the model.
   * - ``reset_one_edge``
     - ``i_rst_n`` low for exactly one rising edge in each phase 0 to 7 in turn, with L1As in flight, the
       upset flag set and, in odd phases, the TAP in Shift-DR. In cycle 0 ``o_lct`` is zero and ``o_busy``,
       ``o_tdo_en`` and ``o_daq_valid`` are low, and an L1A from cycle 0 is taken. IDCODE, SCRATCH,
       TRIG_CTRL, the upset flag and CNT_UPSET are back at their reset values, and the traffic after each
       reset matches the model. An assertion fails the run.

Readout tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``readout_latency_zero``
     - Noise of 3 % per channel and BX from BX 0, ``L + P = 0`` with window 4 and dump mode 1. L1As in
       the first lap of the ring (one pair on consecutive BX) and four 12 BX apart after BX 600, then
       four more and a few at random gaps at ``P = 1``. Every frame must hold the hits of its own BX,
       while the LCT words, stored after the read, may be missing.
   * - ``readout_lct_two_laps``
     - Automatic masking off, stretch 15, drift delay 14, ``L + P = 20`` with window 16 and dump mode 0,
       a six-layer track in nearly every BX for 600 BX. The drift delay is lowered to 0 in BX ``B``,
       raised to 14 by the next write (about 160 BX later) and lowered to 0 again in BX ``B + 512``.
       The L1A of BX ``B + 518`` must give a six-word event with a MAP of 0, in the model and in the
       block.
   * - ``readout_lct_two_laps_random``
     - Tracks in nearly every BX for 200 BX, then one drop of the drift delay from a random 3 to 14 to a
       lower value, so that the entries it skips last held LCT words a lap earlier. Windows of random
       ``N`` and ``P`` with ``L + P`` below ``d + 3`` read those entries a lap later, before their own
       words are stored, and must find no old word.

Readout target and busy
-----------------------

``make targets`` measures the readout target at the power-up defaults (8-bin windows) over 200,000 BX.
L1As come at random with a mean spacing of 20 BX, tracks in 2% of BX and noise, and the link is ready in
a random half of the cycles. ``readout_target`` uses a trigger source that honours ``o_busy`` at the bound
of the specification. The source reads ``o_busy`` in every cycle and withholds any L1A that would be dated
later than one BX after the BX in which it first saw ``o_busy`` high. ``readout_target_unthrottled``
ignores ``o_busy``. Both runs fail on an overflow event or a lost L1A, in the model or in the flags of the
received events, and when ``o_busy`` is high in 1% of BX or more. Every event is compared with the model.

While the source honours ``o_busy``, every L1A is checked against the bound at the pins. The L1A dated to
BX ``d`` fails when ``o_busy`` was high in every cycle from phase 7 of BX ``d - 2`` to the cycle before
its pulse began. The random source seldom wants an L1A in the BX after ``o_busy`` rises, so the bound
itself is reached mainly in ``readout_busy_reaction``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``readout_target``, ``readout_target_unthrottled``
     - The readout target as above. ``+READOUT_BX`` sets the length of the run.
   * - ``readout_busy_reaction``
     - The link is stalled with five events pending, and the source that honours ``o_busy`` wants an L1A
       at one random phase of every BX from ``l`` to ``l + 12``. L1As are accepted in BX ``l``, ``l + 1``
       and ``l + 2`` only, and ``o_busy`` is low up to phase 4 of BX ``l + 1`` and high from phase 5. The
       pending events reach eight and no more, and none overflows or is lost. Once the link is released,
       every event is compared with the model.

Cover points
------------

The cover points are written in ``lia_tb_cover.svh`` as cover properties and covergroups with plain
coverpoints and crosses. They watch the pins and the state of the scoreboard's models, and Verilator
counts them when the test list runs under ``make coverage``. A point that no run reaches fails that
target. The tests named beside each point are those written to reach it.

.. list-table::
   :header-rows: 1
   :widths: 30 36 34

   * - Cover point
     - Condition
     - Aimed at by
   * - ``cg_l1a_phase``
     - An L1A accepted at each sample 0 to 7 of the BX
     - ``fast_strobe_phases``
   * - ``cg_l1a_burst``
     - Runs of 2, 3, 4 and 5 BX with an L1A
     - ``fast_consecutive_l1a``
   * - ``l1a_consecutive_bx``
     - L1As in two consecutive BX
     - ``fast_consecutive_l1a``
   * - ``l1a_two_in_one_bx``
     - Two L1As accepted in one BX
     - ``fast_two_l1a_one_bx``
   * - ``cg_strobe``
     - Each strobe accepted, as a glitch and too wide
     - ``fast_pulse_shapes``
   * - ``resync_and_l1a_one_bx``, ``bc_reset_and_bx0_one_bx``
     - The two strobes dated to one BX
     - ``fast_bc_reset_resync``
   * - ``bx0_error``, ``auto_resync_realignment``
     - A BX0 error counted, a realignment by automatic resync
     - ``fast_bx0_error``, ``fast_slip``
   * - ``bxn_wrap``, ``l1a_number_wrap``
     - BXN returning to 0 at the orbit length, an L1A numbered 2^24 - 1
     - ``fast_orbit_offsets``
   * - ``l1a_in_bx_zero``, ``tck_edge_first_cycle``
     - An L1A accepted in BX 0, a rising TCK in the first cycle after a reset
     - ``fast_reset_strobes``, ``cfg_first_cycle``
   * - ``overflow_event``, ``lost_l1a``
     - An event with the overflow flag, an event with the lost flag
     - ``readout_derand_full``, ``readout_queue_full``
   * - ``busy_high``, ``link_stalled_valid``, ``link_stalled_busy``
     - ``o_busy`` high, ``o_daq_valid`` high with ``i_daq_ready`` low, both with ``o_busy`` high
     - ``readout_derand_full``, ``readout_random_ready``
   * - ``lct_first_key``, ``lct_last_key``
     - A valid LCT on key 0 and on key NWG - 1
     - ``trig_edges``
   * - ``cg_seam``
     - A valid LCT with a key within two wire groups of each slice seam
     - ``trig_edges``
   * - ``ghost_pair_same_bx``, ``ghost_pair_next_bx``
     - Two keys within the ghost distance pre-trigger in one BX, or in consecutive BX
     - ``trig_ghosts``
   * - ``drift_delay0_lct``, ``drift_delay15_lct``
     - A valid LCT while the drift delay is 0, and while it is 15
     - ``trig_drift0``, ``trig_drift15``
   * - ``cg_dump_mode``
     - A data event in each dump mode 0 to 3
     - ``readout_dump_modes``
   * - ``cg_inject_mode``
     - The injector fired in each of its three modes
     - ``trig_inject``
   * - ``cg_tap_arc``, ``cg_ir_code``
     - Every arc of the TAP state machine, every instruction and the unused codes committed
     - ``cfg_idcode_bypass``
   * - ``tms_reset_in_shift_dr``, ``bypass_chain_write``
     - Five TCK with TMS high leaving Shift-DR, a write committed with BYPASS devices in the chain
     - ``cfg_tms_reset_mid_write``, ``cfg_chain``
   * - ``upset_corrected``
     - A configuration copy corrected
     - ``cfg_tmr_force``
   * - ``spy_done``, ``cg_spy_trigger``
     - STATUS or SPY_STATUS read with the spy done, under the next-LCT and the BXN-match trigger
     - ``cfg_spy``

Every RW register written and read is not a cover point, because ``cfg_registers`` reads back each
address by name and fails on any mismatch.

Design-review cases
-------------------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Case
     - Test
   * - DR-1
     - ``trig_dr1``, and no duplicate LCT in the random runs (``smoke``, ``trig_efficiency``)
   * - DR-2
     - ``trig_efficiency``
   * - DR-3
     - ``readout_derand_full``
   * - DR-4
     - ``cfg_spy``
   * - DR-5
     - ``fast_strobe_phases``, ``readout_l1a_phase``
   * - DR-6
     - ``readout_mode_change``
   * - DR-7
     - ``cfg_tms_reset_mid_write``
   * - DR-8
     - ``readout_drift_lower``
   * - DR-9
     - ``fast_stray_bx0``, ``fast_slip``, ``fast_bx0_error``, ``readout_bx0_error``
   * - DR-10
     - ``readout_target``, ``readout_target_unthrottled``, ``readout_busy_reaction``
   * - DR-11
     - ``trig_robustness``
   * - DR-12
     - ``trig_lockout``

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case of the specification
     - Test
   * - L1A and resync dated to one BX
     - ``fast_bc_reset_resync``
   * - BC reset and BX0 dated to one BX
     - ``fast_bc_reset_resync``
   * - Register write and scrub in one cycle
     - ``cfg_tmr_write_scrub``
   * - Counter clear and increment in one cycle
     - ``cfg_counter_clear_increment``
   * - Last word of an event and an L1A in one cycle
     - ``tb_match release_at_notice``
   * - Configuration change with LCTs in flight
     - ``cfg_change_trigger``, ``cfg_change_filter``
   * - Configuration change with events pending
     - ``cfg_change_readout``, ``readout_mode_change``
   * - Chamber ID change while an event waits for the link
     - ``readout_chamber_id_change``, ``readout_chamber_id_start``
   * - Drift delay lowered with L1As in flight
     - ``readout_drift_lower``, ``readout_lct_two_laps``, ``readout_lct_two_laps_random``

The two triplication cases place the upset in the last cycle before the BX boundary at which the write
takes effect. The tests first shift the TAP so that TCK is first seen low after Update-DR in phase 1,
seven cycles before that boundary, and every TCK period then lasts exactly two BX. The placement is
checked against the copies of the written register.

Known limits
------------

The design takes the chamber ID late in the span that the specification allows, so no event of
``readout_chamber_id_change`` or ``readout_chamber_id_start`` has shown the old ID inside a span that
holds a change. ``cfg_change_filter`` keeps the stretch at 6 and the lockout at 1. The aimed tracks
across a change decide a candidate only under some random settings. The model counts the candidates
that the look-back would have cancelled in the first BX of new settings
(``cfg_change_trigger_look_back_skipped``) and those it did cancel there
(``clct_random_look_back_after_change``). Both are 0 on some seeds (seed 5, and seeds 11 to 13 at two
slices, of ``cfg_change_trigger``, and seed 1 of ``clct_random``), so neither is required.
``readout_overlap`` can fill the queue, and its event count takes off the L1As that are
then lost. The random L1A source of the tests keeps L1As two BX apart, so that only ``fast_two_l1a_one_bx`` meets two
L1As in one BX. The upsets of ``cfg_tmr_control``, the forces of the three tests above and the
same-cycle tests use hierarchical names of copies and their voter outputs and load enables, and ``cfg_change_trigger`` reads the SCRATCH copies, so they follow the instance names of the
design. The hit ring's contents
for bins before cycle 0 are not specified, and ``fast_reset_strobes`` expects them to read as zero.

Cathode testbench
-----------------

The cathode pattern finder is verified at its top level by ``tb_clct``, which instantiates ``lia_clct``
with ``NUM_CFEBS`` taken from ``LIA_NUM_CFEBS`` and checks it against the cathode reference model
(``lia_clct_ref``). Clock, reset, random pin levels in reset, the random register state set by the
simulator, the cycle watchdog, ``+TEST`` and ``+SEED`` and the result lines are those of ``tb_alct``. The
JTAG driver and the fast-control driver of the anode testbench are included unchanged.

.. list-table:: Bus-functional models of the cathode testbench
   :header-rows: 1
   :widths: 26 74

   * - Model
     - Function
   * - ``lia_clct_tb_chamber``
     - Tracks of the five bends of the power-up patterns through a chosen key. A dead layer, missing
       layers, a hit on a neighbouring half-strip and a hit one BX late are each set by a probability.
       Noise triads arrive at a given rate per line per BX, with geometric gaps over the lines of
       successive BX. Hot lines start a triad with a given chance whenever they are free.
   * - ``lia_clct_tb_frontend``
     - Encodes each layer hit into a triad on its line, every bit held for a whole BX, with a cable
       delay in BX and a transition sample per CFEB. Triads can follow back to back. A line busy with a
       triad drops a new hit until it is free, as a front end does. Lines can be stuck high or chatter
       with a period in samples.
   * - ``lia_clct_tb_scoreboard``
     - Steps the model with the pins of every cycle and applies every committed write in BX
       ``ceil((t + 5) / 8)``, where ``t`` is the pin sample at which TCK is first low after Update-DR.
       It checks the output of every cycle and keeps every nonzero CLCT word for the tests.

.. list-table:: Checks made in every cathode test
   :header-rows: 1
   :widths: 26 74

   * - Check
     - Rule
   * - CLCT comparison
     - ``o_clct`` of every BX equals the model's word, which also fixes the latency of every CLCT.
   * - Stability
     - ``o_clct`` changes only at phase 0.
   * - Word form
     - An absent CLCT is all zero, ``clct1`` is valid only with ``clct0``, ranks below it by
       ``{layers, pattern, key}``, and every field is in range.
   * - Phase and reset
     - ``o_bx_strobe`` is high exactly in phase 0 and in reset. From the first edge in reset ``o_clct``
       is zero and ``o_tdo_en`` low.
   * - TAP
     - ``o_tdo_en`` is high exactly in Shift-IR and Shift-DR of the driver's reference TAP.
   * - Masked lines
     - No CLCT counts more layers than unmasked start bits in reach of its key could give (below).

No CLCT may take a layer from a masked line or a disabled CFEB. In every test each CLCT's layer count
is held to the number of layers that have, within five half-strips of its key, a start bit sent by the
front-end model in the 15 BX before the validation BX that the model's mask left open at some BX near
it. Stuck and chattering lines count as open. The aligned BX of a sent start bit is known only to
within a BX delay change, so the window and the mask are taken with 8 BX of slack. The check is an
upper bound that a disabled CFEB or a hot-masked line fails, but a mask dated one BX off passes it. In
``clct_random``, where a disabled CFEB and the hot masks hold for the whole run, a second model instance
receives the same pins with those lines held low, and its CLCTs must equal those of the first model in
every BX. Masks that change in flight are checked directly by ``clct_cr2_enable``.

Writes that must take effect in a chosen BX park the data scan in Pause-DR and release it so that
TCK falls at a measured span before that BX. The test checks the BX that the scoreboard derives from
the write.

.. list-table:: Cathode tests
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Checks
   * - ``clct_smoke``
     - Tracks of every bend with noise at the defaults.
   * - ``clct_seams``
     - Straight tracks on half-strips 0 and NHS - 1 and on both sides of every CFEB seam, each giving one
       CLCT on its key with pattern 4, six layers and the BXN of its BX at ``d + 6``, then every bend at
       the same keys.
   * - ``clct_ghosts``
     - Pairs of tracks from 0 to ``G + 2`` half-strips apart, in one BX and in successive BX, at ghost
       distances 3 and 5.
   * - ``clct_triads``
     - Back-to-back triads on the lines of a key, hits dropped by a busy line, every line of a CFEB busy,
       and a stuck-high line beside tracks until the automatic mask takes it.
   * - ``clct_phase``
     - Random cable delay and transition sample per CFEB, taken with the sample phase on the transition,
       one sample before it and at random, with the BX delay set to align the CFEBs. Transition
       counters.
   * - ``clct_cr1_delay``
     - CR-1: sample phase and BX delay changed in a chosen BX while every line of the CFEB carries
       back-to-back triads.
   * - ``clct_cr1_reset``
     - CR-1: reset released with triads begun before cycle 0 on every line.
   * - ``clct_cr2_enable``
     - CR-2: a three-layer track next to a fourth-layer triad whose start bit was masked, with the hot
       mask cleared or the CFEB enabled in mid-triad. No CLCT may appear, and a later track on the same
       line must give one.
   * - ``clct_cr3_drift``
     - CR-3: drift delay raised from 2 to 7 and lowered from 7 to 1 in chosen BX with a pre-trigger in
       every BX. Every pre-trigger gives exactly one CLCT with its BXN, except those of BX ``v0 - d1`` to
       ``v0 - d2 - 1`` after the lowering, and CNT_SKIPPED reads ``d1 - d2``.
   * - ``clct_reset_mid``
     - ``i_rst_n`` alone in mid-traffic, with a BX0 and a TCK edge in cycle 0 and the registers back at
       their reset values.
   * - ``clct_reset_one_edge``
     - As ``reset_one_edge``, with a BX0 from cycle 0, ``o_clct`` zero and ``o_tdo_en`` low in cycle 0,
       and every CLCT after each reset against the model.
   * - ``clct_trst_mid``
     - ``i_trst_n`` and five TMS high in the middle of a write, each followed by an access at once. The
       trigger path and the registers keep running.
   * - ``clct_tmr_force``
     - Every RW register of the map (SCRATCH, INPUT_CTRL, AUTOMASK_CTRL, TRIG_CTRL, FAST_CTRL, ORBIT,
       each CFEB_CTRL, PATTERN and HOT_MASK word) written away from its reset value, then one copy of
       each inverted in one random bit for one cycle in traffic, in random order with the copy letter
       rotating. Each copy agrees again in the next cycle, CNT_UPSET equals the number of upsets after
       every ninth and at the end, every register reads what was written, the upset flag is set and
       clears by COMMAND, and every CLCT equals the model's.
   * - ``clct_tmr_control``
     - One copy of the phase counter, the BX counter and the fast control's ``u_bx_free``, ``u_dating``
       and resync candidate (every bit), and of 16 automatic mask bits, half of them set, inverted for
       one cycle in traffic with an automatic resync candidate held. Each copy agrees again in the next
       cycle, CNT_UPSET stays zero, the upset flag stays clear, and every CLCT and ``o_bx_strobe`` equal
       the model's.
   * - ``clct_upset_clear_timing``
     - As ``cfg_upset_clear_timing`` with COMMAND bit 0 and the clear placed in a chosen BX. STATUS and
       CNT_UPSET against the specification and the model.
   * - ``clct_tmr_vote_load``, ``clct_tmr_control_vote_load``
     - As ``cfg_tmr_vote_load`` and ``cfg_tmr_control_vote_load``, with the held data zero from a clear
       of CNT_UPSET. CNT_UPSET, STATUS, SCRATCH and TRIG_CTRL against the model, and every CLCT equals
       the model's.
   * - ``clct_tmr_write_request``
     - As ``cfg_tmr_write_request``, with CNT_PRETRIG cleared before each idle flip and read against the
       model after it.
   * - ``clct_fast_strobe_upsets``
     - BC resets that move the BX counter, each followed by BX0s at the right count one and two orbits
       later, under traffic with noise. One copy of a filter state is inverted in one bit while a BX0
       or BC reset is filtered and at random cycles (BX0, BC reset and L1A filters), one copy of an
       accepted strobe is set where there is none and cleared in the cycle of an acceptance, and one
       copy of the strobes seen is inverted. Each copy agrees again one edge later. Every CLCT, STATUS
       and every counter equal the model's, no BX0 error is counted, and all fast control copies agree
       at the end.
   * - ``clct_fast_bx0_flag_upset``
     - One copy of the BX0 error flag set while the flag is clear and cleared while it is set, under
       traffic. STATUS reads the voted flag, a BX0 at a wrong count sets it and counts one error, and
       resync clears it, all against the model.
   * - ``clct_upset_flag_copy``
     - As ``clct_fast_bx0_flag_upset`` for the configuration upset flag, around one real upset of a
       SCRATCH copy and a clear through COMMAND. CNT_UPSET counts the real upset alone.
   * - ``clct_tap_state_upset``
     - After a WRITE_INC of one or two PATTERN or HOT_MASK words the TAP rests in Run-Test/Idle, and
       one copy of its state is moved to Exit1-DR. The words read back as written and the register at
       the next address is unchanged. One copy of the TAP state, instruction, shift count, address or
       clock level is also inverted in one bit every 6 to 120 cycles during and between accesses, and
       every access agrees with the model.
   * - ``clct_tap_sync_upset``
     - As ``cfg_tap_sync_upset``, with bursts of two or three HOT_MASK words under traffic.
   * - ``clct_fast_record_upset``
     - In each phase of a BX, one copy of the BX record has its BX0 error flag or resync bit set, or one
       bit of the BXN (half of the time among the five that CLCTs carry) or of another field inverted,
       and one copy of the BX0 error pulse is set and one of the BX strobe inverted. With the flag set by
       a BX0 at a wrong count, the flag bit is cleared and the resync bit set in each phase, a second BX0
       error has its pulse cleared in one copy, and a resync with its bit cleared in one copy still
       clears the flag. Every CLCT, STATUS, CNT_BX0_ERROR and ``o_bx_strobe`` equal the model's.
   * - ``clct_automask_upset``
     - Window 64 and hot threshold 5 or 9, with tracks kept off the quiet lines. In six half-windows a
       quiet line's count is deposited at the threshold less one in the capture of its only start bit,
       a single bit away from zero, and another quiet line's low-seen bit is cleared in the capture of
       the last BX, in which that line is high. Some rounds make both deposits a few cycles earlier, and
       every round inverts one copy of the half-window register. No quiet line is masked. A hot and a
       stuck line are then in the AUTOMASK word read about six BX after the window from their onset,
       and AUTOMASK and CNT_AUTOMASKED equal the model's.
   * - ``clct_counter_clear_boundary``
     - As ``cfg_counter_clear_boundary`` with a straight six-layer track pre-triggered in aligned BX
       ``j`` and clears of CNT_PRETRIG and CNT_CLCT in BX ``j - 3`` to ``j + 11``. The pre-trigger is
       counted in BX ``j + 4`` and the CLCT in BX ``j + 8``.
   * - ``clct_registers``
     - Reset value of every register and of the addresses next to them against the register map typed
       into the test, ones and random values through every address with only RW bits kept,
       write-1-to-clear on AUTOMASK, write-to-clear on the counters, block access. At seven CFEBs it
       runs as four slices of the address list (``+PART``, ``+PARTS``), the last with the clears.
   * - ``clct_header``
     - Every address and field of ``sw/lia_clct_regs.h`` against the register map typed into the test.
   * - ``clct_counters``
     - Every counter against the model after glitches, too-wide pulses, a misplaced BX0, noise, a stuck
       and a hot line and a lowered drift delay, and CNT_CLCT against the CLCTs seen on ``o_clct``.
   * - ``clct_fast``
     - BC reset with an offset, a short orbit, misplaced BX0, resync clearing the flag, automatic resync.
   * - ``clct_fast_resync_bx0_candidate``
     - The rounds of ``fast_resync_bx0_candidate`` with a track in every BX. The ``bxn`` field of every
       CLCT, before and after the realignment, carries the BXN of the specification.
   * - ``clct_random``
     - Thresholds, minimum patterns, drift delay, ghost distance, pattern masks, persistence, and the
       sample phase and BX delay of enabled CFEBs changed under traffic, with a disabled CFEB, random
       hot masks and noise, and the second model with the masked lines held low. Then the ghost
       distance is raised to 7 four times at a chosen BX, with straight tracks 7 half-strips apart
       validated in the first validation BX of the new distance and in the one before it.
   * - ``clct_latency``
     - Every CLCT carries the BXN of its output BX less ``d + 6``, with occupancy rising from 10% to two
       tracks per BX and hot detection off.
   * - ``clct_efficiency``
     - Efficiency of the law in ``doc/clct_efficiency.rst``, with its 95% interval and track count.
   * - ``clct_noise_rate``
     - CLCT rate from noise alone at validation threshold 4, with its 95% upper limit.
   * - ``clct_robustness``
     - Stuck and chattering lines masked within the automask window of their onset, the mask word read
       at the end of the window, and no CLCT near them afterwards.

The short forms of the last four run in ``make test``. ``make targets`` runs the long forms (30,000
occupancy steps, 20,000 tracks, 300,000 BX of noise, 30 faulty lines) against the targets: every CLCT at
exactly ``d + 6`` after its aligned pre-trigger BX, at least 99% of tracks with four or more layers
found at the right BX with the key within one half-strip, at most one CLCT per 10,000 BX from noise, and
every faulty line masked within the window. The reduced build of two CFEBs runs a subset with
``+define+LIA_NUM_CFEBS=2``.

.. list-table:: Cathode targets measured by ``make targets`` (seed 1)
   :header-rows: 1
   :widths: 22 38 40

   * - Run
     - Target
     - Result
   * - ``clct_latency``
     - Every CLCT at ``d + 6`` after its pre-trigger BX
     - 28,038 CLCTs, all at 8 BX with ``d = 2``
   * - ``clct_efficiency``
     - At least 99%
     - 99.64% of 19,751 tracks, 95% interval 99.54% to 99.71%
   * - ``clct_noise_rate``
     - At most 1 CLCT per 10,000 BX
     - No CLCT in 300,000 BX, 95% upper limit 1.0e-5 per BX
   * - ``clct_robustness``
     - Masked within the window of 256 BX, no CLCT afterwards
     - 30 lines, the latest masked 98 BX after onset, no CLCT afterwards

Cathode cover points
~~~~~~~~~~~~~~~~~~~~

The cathode cover points are written in ``dv/clct/tb/lia_clct_tb_cover.svh`` as covergroups and cover
properties on the pins, the front-end model and the reference model. ``make coverage`` fails when one
of them is not hit.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Cover point
     - Condition
     - Aimed at by
   * - ``cg_clct_pattern``
     - a CLCT of every pattern number 0 to 4
     - ``clct_smoke``, ``clct_seams``
   * - ``cg_cfeb_phase``, ``cg_cfeb_delay``
     - CLCTs after every sample phase and every BX delay in use
     - ``clct_phase``, ``clct_cr1_delay``, ``clct_cover_timing``
   * - ``cg_cfeb_seam``, ``clct_first_key``, ``clct_last_key``
     - a CLCT whose pattern crosses each CFEB seam, and keys 0 and NHS - 1
     - ``clct_seams``
   * - ``mask_cleared_in_triad``, ``mask_set_in_triad``
     - a mask taken with a start bit while it is cleared, or set, before the triad ends
     - ``clct_cr2_enable``, ``clct_cover_mask_set``
   * - ``resync_after_reset``, ``resync_after_delay_change``, ``resync_after_phase_change``,
       ``resync_after_enable_change``
     - decoders held after each cause
     - ``clct_cr1_reset``, ``clct_cr1_delay``, ``clct_cr2_enable``
   * - ``drift_raised_in_flight``, ``drift_lowered_in_flight``
     - drift delay raised and lowered with pre-triggers in flight
     - ``clct_cr3_drift``
   * - ``ghost_pair_same_bx``, ``ghost_pair_next_bx``
     - candidates within the ghost distance in the same and in the next BX
     - ``clct_ghosts``

``clct_tmr_force``, ``clct_tmr_control`` and the three tests above force copies, voter outputs and load
enables by hierarchical name, so they follow the instance names of the design. The fast control's L1A
counter is not upset by a cathode test. The cathode has no L1A pin, so its L1A filter is upset only
while idle. ``clct_automask_upset`` times its deposits in the detection counts and low-seen bits by
the cycle in which the design first counts a start bit, which it measures once per run on a quiet line
(``clct_automask_capture_cycle``). Only the timing is taken from the design, and the expected masks
come from the model.

Correlator
----------

The correlator is verified at its top level by ``tb_corr``, which instantiates ``lia_corr`` with 112 wire
groups and 224 half-strips and checks it against the correlator reference model (``lia_corr_ref``). The
model is written from the correlator interface specification and takes the segment words, strobes and
committed writes of every cycle. Clock, reset, random pin levels in reset, the random register state set
by the simulator, the cycle watchdog (400,000 cycles unless ``+WATCHDOG`` is given), ``+TEST`` and
``+SEED`` and the result lines are those of ``tb_alct``. The JTAG driver and the fast-control driver are
included unchanged. The input unit and the match and merge units also have unit testbenches,
``tb_corr_input`` and ``tb_corr_match``, each with a reference of its own.

.. list-table:: Models of the correlator testbench
   :header-rows: 1
   :widths: 26 74

   * - Model
     - Function
   * - ``lia_corr_tb_source``
     - The ALCT and CLCT words of every sender BX, each input with a sender phase of its own at which its
       word changes, and any word transition moved to a chosen sample. It builds well-formed, malformed
       and absent segments.
   * - ``traffic``
     - Tracks as ALCT and CLCT pairs with up to two BX of jitter between them. Missing and noise
       segments, malformed segments, wrong BXN fields, absent slots with stray bits, moved transitions,
       resyncs, BX0s and BC resets are each set in percent.
   * - ``lia_corr_tb_scoreboard``
     - Steps the model with the pins of every cycle and applies every committed write in BX
       ``ceil((t + 5) / 8)``, where ``t`` is the pin sample at which TCK is first low after Update-DR.
       It checks the outputs of every cycle and keeps the LCT words of the last 256 BX for the tests.

.. list-table:: Checks made in every correlator test
   :header-rows: 1
   :widths: 26 74

   * - Check
     - Rule
   * - LCT comparison
     - ``o_lct`` of every BX equals the model's word. This fixes the latency ``2 h + 3``, the pairing,
       the quality, the merge order, the BXN and the ``sync_error`` bit of every LCT.
   * - Stability
     - ``o_lct`` changes only at phase 0, and ``o_bx_strobe`` is high exactly in phase 0.
   * - Word form
     - An absent LCT is all zero, ``lct1`` is valid only with ``lct0`` and has at most its quality, bits
       1:0 are zero, a valid LCT has a quality above 0, an ALCT-only LCT has no CLCT fields and a
       CLCT-only LCT no ALCT fields, quality 3 comes with ``accel`` and 4 to 15 without, and the keys and
       the pattern are in range.
   * - Reset
     - From the first edge in reset ``o_lct`` is zero, ``o_bx_strobe`` high and ``o_tdo_en`` low.
   * - TAP
     - ``o_tdo_en`` is high exactly in Shift-IR and Shift-DR of the driver's reference TAP.

STATUS and the counters are read and compared with the model at the end of the random tests and of
each of their rounds, and where a directed test asks for it, once no segment is in flight, because a
counter read under traffic may be a few BX behind. The directed
tests place segments by aligned BX and also compare every BX of a span, and the counters, with values
worked out by hand.

.. list-table:: Correlator tests
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Checks
   * - ``corr_smoke``
     - Clean tracks at the defaults, then every counter.
   * - ``corr_latency``
     - Tracks with keys that are unique while in flight, at 20%, 60% and 100% of two tracks per BX and
       at every ``h``. Every LCT is found by its keys in BX ``t + 2 h + 3`` of its aligned BX ``t``, and
       every CLCT due in a BX is there.
   * - ``corr_random_h0`` to ``corr_random_h7``
     - Four rounds at one ``h``, each after a reset, with random sample phases, BX delays, BXN checks and
       only-enables and 30% to 100% of two tracks per BX, with jitter, missing and noise segments,
       malformed segments, wrong BXNs, stray bits, moved transitions, resyncs and misplaced BX0s. Every
       counter after each round, and every delivered CLCT in an LCT or unmatched.
   * - ``corr_random_changes``
     - Random streams while the input and match settings, the orbit and a counter are written 16 times
       in random BX, some writes flushing and some not.
   * - ``corr_window_edges``
     - ALCTs at ``s = t - h`` and ``t + h`` and one BX beyond, for ``h`` of 1 and 3.
   * - ``corr_neighbour_bx``
     - One ALCT wanted by the CLCTs of two neighbouring aligned BX.
   * - ``corr_shared_alct``
     - Two CLCTs with one ALCT (``clct1`` shares it, with the better quality and with equal quality)
       and two ALCTs with one CLCT.
   * - ``corr_malformed_first``
     - A malformed first segment with a good second one on each input and on both, with the key,
       pattern and layer limits on either side, and the format error flag.
   * - ``corr_late_alct``
     - A one-BX-late ALCT taken from the next window BX, with the BXN of every LCT around it.
   * - ``corr_p_and_q``
     - ALCTs P and Q in one BX, with the CLCT of Q one BX late and one BX early.
   * - ``corr_window_leave``
     - An ALCT pair whose last CLCTs come in the BX in which it leaves the window.
   * - ``corr_half_width_0_7``
     - ``h`` of 0 and 7, at the window edges and in the order of the search.
   * - ``corr_max_delay``
     - BX delays of 15 and 0 with ``h = 7``, every delay slot full, the latency ``m + D + 2 h + 3``.
   * - ``corr_only_enables``
     - A lone ALCT and a lone CLCT under each setting of the two only-enables.
   * - ``corr_many_candidates``
     - The most LCTs that one aligned BX can form, in the tie order of the merge.
   * - ``corr_capture_transition``
     - Words changed at, before and after the sample, with stray bits only and on a disabled input, the
       transition counters, and the sync error flag set and cleared in one BX.
   * - ``corr_bxn_resync``
     - BC reset and automatic resync with segments in flight, a slip, orbit wraps between a segment's BX
       and its capture, an orbit shorter than the expected difference, and delays of 4.
   * - ``corr_fast_resync_bx0_candidate``
     - The rounds of ``fast_resync_bx0_candidate`` with a matched track in every BX under the BXN check
       of both inputs. Segments carrying the realigned BXN count no BXN error and, once a resync has
       cleared the flags, set no sync error.
   * - ``corr_changes_inputs``
     - Every change of an input setting (sample phase, BX delay, enable) under traffic on both inputs,
       with the LCTs around the change, the flushed and lost counts.
   * - ``corr_changes_match``
     - Every change of the half-width and of the only-enables under traffic, writes that flush nothing,
       and segments on both sides of a change.
   * - ``corr_flush_delay_rings``
     - A change of ``half_width`` while both delay rings hold segments (ALCT delay 1, CLCT delay 5),
       ``CNT_FLUSHED`` against the model, with at least the CLCTs of the CLCT ring counted.
   * - ``corr_robust``
     - Malformed segments, absent ones with stray bits, wrong BXNs and words caught in transition under
       random traffic for 600 BX, each error counted by hand, and both flags.
   * - ``corr_idcode_bypass``
     - IDCODE after a TAP reset, BYPASS under the unused instructions, and ID.
   * - ``corr_registers``
     - Reset values, all ones and random values through every address, unused addresses and read-only
       registers, against the register map typed into the test and the model.
   * - ``corr_header``
     - Every address and field of ``sw/lia_corr_regs.h`` against the register map typed into the test.
   * - ``corr_counters``
     - Every counter after events, a clear of each by a write of any value, singly and as a block, and a
       transition counter saturating at the top.
   * - ``corr_counter_clear``
     - Counter writes in effect from BX ``c``, with LCTs sent in BX ``c - 1``, ``c`` and ``c + 1``,
       transitions on either side of pin sample ``8 c`` and corrections in cycles ``8 c - 1`` and
       ``8 c``.
   * - ``corr_tmr_force``
     - One copy of every configuration register upset in every bit under traffic. Each is corrected in
       one cycle and counted once, and the settings and outputs do not change.
   * - ``corr_tmr_control``
     - One copy of the phase counter and the BX counter upset in every bit under traffic, corrected and
       not counted.
   * - ``corr_upset_clear``
     - A correction in the cycle in which the clear of the upset flag takes effect leaves it set, one a
       cycle earlier does not.
   * - ``corr_reset_mid``
     - ``i_rst_n`` in mid-traffic, with a segment word, a strobe glitch and a TCK edge in cycle 0.
   * - ``corr_reset_one_edge``
     - ``i_rst_n`` low for one edge in each phase, after traffic, an upset and a TAP left in Shift-DR.
   * - ``corr_trst_mid``
     - TAP reset by ``i_trst_n`` and by five TCK with TMS high in mid-traffic, each followed at once by
       an access.
   * - ``corr_fast_strobe_upsets``
     - One copy of the filter state of each strobe flipped at random cycles, also while a strobe is
       filtered, one copy of the accepted-strobe pulse raised where no strobe is and dropped in the cycle
       of an acceptance, and one copy of the strobes seen and of the glitch and too-wide pulses flipped.
       The traffic has BXN checks on both inputs, BX0s at the right count, BC resets, resyncs, glitches
       and too-wide pulses. Outputs, flags and counters follow the model, and no BX0 error occurs. The
       block has no L1A or test pulse pin, so those two filters are flipped with their inputs low.
   * - ``corr_fast_bx0_flag_upset``
     - One copy of the BX0 error flag raised while clear, around BX0s, resyncs and BC resets, and
       dropped while set. STATUS and the ``sync_error`` bit of every LCT follow the model, and a BX0 at a
       wrong count sets both flags and counts once.
   * - ``corr_fast_record_upsets``
     - One bit of the low word of one copy of the BX record flipped (the BX0 error flag and resync bits
       half of the time), one copy of the BX0 error pulse raised and one copy of the BX strobe flipped,
       48 times each at random cycles under traffic, first with the flags clear and then after a BX0 at
       a wrong count. The BX0 error flag bit with the flags clear, and the resync bit with them set, is
       also flipped once in each phase of a BX. STATUS, ``CNT_BX0_ERROR``, ``o_bx_strobe`` and every LCT
       follow the model, and the BX0 error counts once.
   * - ``corr_flag_upsets``
     - One copy of the sync and format error flags raised and of their requests set while the flags are
       clear, and dropped and cleared while they are set, under traffic. A capture error, a BXN mismatch
       and malformed segments set the flags and the clears of ``COMMAND`` clear them, as the model.
   * - ``corr_upset_flag_copy``
     - One copy of the configuration upset flag raised while clear and dropped while set, with STATUS
       and ``CNT_UPSET`` unchanged. A real configuration upset then sets the flag and counts once.
   * - ``corr_tap_state_upset``
     - After a WRITE_INC scan, one copy of the TAP state moved from Run-Test/Idle to Exit1-DR (and to
       Update-DR, Shift-DR, Update-IR, Capture-DR and Test-Logic-Reset), then every RW register and the
       next address read back and one more write made. One bit of one copy of the state, instruction,
       shift count, address and sampled TCK level is then flipped at random cycles during 40 random
       accesses. Every access and every LCT follows the model.
   * - ``corr_tap_sync_upset``
     - As ``cfg_tap_sync_upset`` under checked traffic, with bursts over ALCT_CTRL and CLCT_CTRL or
       FAST_CTRL and ORBIT and the unused word after them. Every RW register, counter and LCT follows
       the model.
   * - ``corr_random_full``
     - Random streams with two segments on each input in almost every BX, at ``h`` of 0 and 7 and at
       one ``h`` from 1 to 3 and one from 4 to 6, each round after a reset and with random sample
       phases, delays, BXN checks and only-enables. The free slots of every word are filled once its
       tracks are placed (``+FILL``, 97% per slot by default). Every counter after each round, every
       delivered CLCT in an LCT or unmatched, and the occupancy reached as ``FIGURE`` lines. The run
       fails below a full pair on both inputs in 80% of BX.

The six tests from ``corr_fast_strobe_upsets`` on check one cycle after every flip, and again at their
end, that the three copies of every triplicated state of the fast control, the flags and the TAP agree.
They force these copies by hierarchical name, so they follow the instance names of the design.

.. list-table:: Correlator unit testbenches
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Checks
   * - ``tb_corr_input random``
     - Both input units and the BXN history for 4,000 BX, with the BXN check on from reset and a
       difference up to 63. A setting of each input (sample phase, delay, enable, BXN check or
       difference) changes in 1.5% of BX, and a flush comes alone in 0.5%. Words glitch, and 10% of the
       segments are malformed and 10% carry a wrong BXN, with jumps of the BX counter. Every delivered
       pair, error count and flushed count of every BX against the testbench's reference, which needs
       capture, format and BXN errors to occur.
   * - ``tb_corr_input settings``
     - As ``random`` with settings changed in 8% of BX.
   * - ``tb_corr_input resets``
     - Five runs of 300 BX, each ended by a reset in a random phase.
   * - ``tb_corr_match random``
     - The match and merge units for 24 runs of 160 BX, the first eight at every ``h`` and the rest at
       random ``h``, with random only-enables, zero to two segments per BX on each side, and a flush
       between runs. Every LCT word and count of every BX against the testbench's reference of the
       rule, which needs a shared ALCT, a match at the window edge, a lost LCT and a flushed segment to
       occur.

The corner cases of the correlator plan are reached as follows.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Corner case
     - Test
   * - ALCT and CLCT at the window edges ``s = t - h`` and ``t + h``
     - ``corr_window_edges``, ``corr_half_width_0_7``, ``tb_corr_match random``
   * - An ALCT wanted by the CLCTs of two neighbouring BX
     - ``corr_neighbour_bx``
   * - Two CLCTs with one ALCT, two ALCTs with one CLCT
     - ``corr_shared_alct``
   * - A malformed first segment with a good second one
     - ``corr_malformed_first``, ``tb_corr_input random``
   * - A one-BX-late ALCT matched from a neighbouring window BX
     - ``corr_late_alct``, ``corr_p_and_q``
   * - A BC reset and an automatic resync with segments in flight
     - ``corr_bxn_resync``
   * - An ALCT pair leaving the window in the BX in which it is matched
     - ``corr_window_leave``
   * - ``h = 0`` and ``h = 7``
     - ``corr_half_width_0_7``, ``corr_max_delay``, ``corr_random_h0``, ``corr_random_h7``
   * - Both only-enables
     - ``corr_only_enables``, the random tests
   * - More than two candidate LCTs in one BX
     - Cannot be built (design review XR-6). ``corr_many_candidates`` forms the most that can be.
   * - A change of delay, phase, window or enable with segments in flight
     - ``corr_changes_inputs``, ``corr_changes_match``, ``corr_random_changes``, ``tb_corr_input
       settings``
   * - A capture in transition
     - ``corr_capture_transition``, ``corr_robust``
   * - An orbit wrap between a segment's BX and its capture
     - ``corr_bxn_resync``, ``corr_random_changes``

Correlator cover points
~~~~~~~~~~~~~~~~~~~~~~~

The correlator cover points are written in ``dv/corr/tb/lia_corr_tb_cover.svh`` as cover properties
and covergroups. They are taken in the first cycle of every BX from ``o_lct`` and from the reference
model, which keeps a note of what it did in the BX it has just stepped: the search of each CLCT, the
ALCTs leaving the window, the merge, a flush and the capture of each input. No point looks inside the
design. ``make coverage`` fails when one of them is not hit.

.. list-table::
   :header-rows: 1
   :widths: 32 40 28

   * - Cover point
     - Condition
     - Aimed at by
   * - ``window_edge_early``, ``window_edge_late``
     - A CLCT of aligned BX ``t`` takes an ALCT of ``s = t - h``, or of ``s = t + h``, with ``h`` above 0
     - ``corr_window_edges``, ``corr_half_width_0_7``
   * - ``cg_matched_half_width``
     - A CLCT takes an ALCT at every ``h`` from 0 to 7
     - ``corr_half_width_0_7``, ``corr_random_h0`` to ``corr_random_h7``
   * - ``alct_wanted_by_neighbours``
     - The search of a CLCT of ``t`` passes an ALCT that a CLCT of ``t - 1`` took
     - ``corr_neighbour_bx``
   * - ``two_clcts_one_alct``, ``two_alcts_one_clct``
     - ``clct1`` shares the ALCT of ``clct0``, and the only CLCT of ``t`` takes one of two ALCTs of ``t``
     - ``corr_shared_alct``
   * - ``cg_malformed_first``
     - A malformed slot 0 and a well-formed slot 1 in a stable word, on each input
     - ``corr_malformed_first``
   * - ``late_alct_next_bx``
     - A CLCT of ``t`` takes an ALCT of ``t + 1``
     - ``corr_late_alct``, ``corr_p_and_q``
   * - ``bc_reset_in_flight``, ``auto_resync_in_flight``
     - A BC reset, or a realignment by automatic resync, while delivered segments or formed LCTs wait
     - ``corr_bxn_resync``
   * - ``pair_leaves_when_matched``
     - With ``h`` above 0, a CLCT takes one of an ALCT pair in the BX in which the pair leaves the window
     - ``corr_window_leave``
   * - ``cg_only_enables``
     - An ALCT-only LCT, a CLCT-only LCT, and either with both only-enables set, on ``o_lct``
     - ``corr_only_enables``
   * - ``cg_merge_candidates``
     - One and two candidate LCTs in the merge of an aligned BX
     - ``corr_many_candidates``
   * - ``cg_change_in_flight``
     - A change of the sample phase, BX delay and enable of each input, of ``h`` and of each
       only-enable, that flushes a segment or loses an LCT
     - ``corr_changes_inputs``, ``corr_changes_match``
   * - ``cg_capture_transition``
     - A word caught in transition on each input
     - ``corr_capture_transition``, ``corr_robust``
   * - ``orbit_wrap_before_capture``
     - A segment of capture BX ``m`` checked for its BXN, with the BX counter wrapping at the orbit
       length after BX ``m - diff``
     - ``corr_bxn_resync``
   * - ``xr1_neighbour_alct_bxn``
     - A CLCT takes an ALCT of another aligned BX whose BXN field differs from its own
     - ``corr_late_alct``
   * - ``xr2_alct_phase_change_clcts_waiting``
     - A change of the ALCT sample phase that flushes waiting CLCTs
     - ``corr_changes_inputs``
   * - ``xr3_moved_alct_matched``
     - A CLCT takes an ALCT that compaction moved past a malformed ``alct0``
     - ``corr_malformed_first``
   * - ``xr4_p_and_q``
     - A CLCT of ``t`` takes slot 1 of ``t - 1`` after passing slot 0, which a CLCT of ``t - 1`` took
     - ``corr_p_and_q``
   * - ``xr5_bxn_check_across_reset``
     - A segment of capture BX ``m`` checked for its BXN, with a BC reset or an automatic resync after
       BX ``m - diff``
     - ``corr_bxn_resync``
   * - ``xr6_two_candidates``
     - Two candidate LCTs in the merge of one aligned BX
     - ``corr_many_candidates``

The plan's corner case of more than two candidate LCTs in one BX cannot be built (design review XR-6),
so its points watch the limit of two, and the assertion ``a_two_candidates`` fails a run with more.

Correlator targets
~~~~~~~~~~~~~~~~~~

``make targets`` runs long forms of ``corr_latency``, ``corr_random_h0`` to ``corr_random_h7``,
``corr_random_changes`` and ``corr_robust`` against the targets of the block, in under four minutes on
four jobs. Their length knobs leave the short forms of ``make test`` as they were: ``+STEP_BX`` (BX per
occupancy step of ``corr_latency``, 110 by default) with ``+HALF_WIDTH`` to run one ``h``, ``+ROUND_BX``
(BX of traffic per round of ``corr_random_h*``, 300 by default), ``+CHANGES`` (writes of
``corr_random_changes``, 16 by default) and ``+ROBUST_BX`` (BX of ``corr_robust``, 600 by default). With
``+WATCH_FORM`` the random and robustness runs also count the LCTs on ``o_lct`` whose form breaks the
rules of "Word form" apart from the scoreboard. The knob is off in ``make test``, because the process it
starts would change the stimulus of the listed seeds. Each run prints its figures as ``FIGURE`` lines.

.. list-table:: Correlator targets measured by ``make targets``
   :header-rows: 1
   :widths: 22 30 48

   * - Run
     - Target
     - Result
   * - ``corr_latency``, seeds 1 to 8, one ``h`` each
     - Every LCT exactly ``2 h + 3`` BX after its aligned BX, at every occupancy and every ``h``
     - 200,100 BX at each ``h``, tracks at 20%, 60% and 100% of two per BX. 217,523 to 242,881 LCTs
       at each ``h``, every one exactly ``2 h + 3`` BX after its aligned BX (3 BX at ``h = 0`` to 17 BX
       at ``h = 7``).
   * - ``corr_random_h0`` to ``corr_random_h7``, seeds 1 to 8
     - One ALCT word and one CLCT word every BX, with no dead time
     - Every one of 224,846 BX of each run compared with the model, which takes both words of every
       BX. The fullest rounds carried 1.56 ALCTs and 1.76 CLCTs per BX on average.
   * - ``corr_random_h0`` to ``corr_random_h7``, ``corr_random_changes``
     - Every LCT, lost LCT and unmatched count agrees with the model, one to two segments per BX, every
       ``h``
     - 2,040,418 LCTs in 1,798,768 BX with no mismatch, and the unmatched counts (689 to 24,246 ALCTs
       and 5,244 to 21,458 CLCTs per run) equal to the model's after every round. With 2,000 writes,
       ``corr_random_changes`` gave 719 flushes and 187,586 LCTs in 359,885 BX with no mismatch, and
       CNT_LCT_LOST (59) and CNT_FLUSHED (82) since the last clear equal to the model's.
   * - ``corr_robust``, ``corr_random_h0`` to ``corr_random_h7``
     - Capture errors, malformed segments and BXN mismatches counted and flagged, never a malformed LCT
     - In 400,000 BX of ``corr_robust``, 7,501 and 7,385 words caught in transition, 79,600 and 79,983
       malformed segments and 12,047 and 11,928 wrong BXNs on the ALCT and CLCT inputs, each counted
       exactly, both flags set, and no malformed LCT among 255,238. In the random runs every capture,
       format and BXN count equals the model's (1,630 to 8,130 per input and kind), and no LCT of
       2,040,418 is malformed.

Not tested
~~~~~~~~~~

The BXN check's start for capture BX ``m < diff`` cannot be reached through the ports, because the
check is off and ``diff`` is 0 after reset, and a register write takes longer than the largest ``diff``
of 63 BX. ``tb_corr_input`` reaches it with the check on from reset.

No loss in the merge can occur under the matching rule (design review XR-6), so ``CNT_LCT_LOST`` is seen
to count only the LCTs lost to a change of setting.

Of the counters only one transition counter is driven to saturation (``corr_counters``, by a preset of
its flops). The saturation of the others is not tested.

The chamber target, with the anode and cathode blocks feeding the correlator, is measured in the chamber
testbench ("Chamber testbench").

Chamber testbench
-----------------

``tb_chamber`` connects the anode block (seven slices), the cathode block (seven CFEBs) and the correlator
as they sit on one chip. The anode's ``o_lct`` drives the correlator's ``i_alct`` and the cathode's
``o_clct`` its ``i_clct``. The three blocks share the clock, the reset and the BX0, BC reset and resync
strobes, and the anode's L1A and test pulse are held low. They are placed in the wrapper
``lia_tb_chamber_blocks``, so that the simulator starts all three from a random register state. Each
block has its own TAP, driven by its own instance of the JTAG driver. Clock, reset, random pin levels in
reset, the cycle watchdog (2,000,000 cycles unless ``+WATCHDOG`` is given), ``+TEST``, ``+SEED`` and the
result lines are those of ``tb_alct``.

One track gives both planes their hits. It has a key wire group and a key half-strip and crosses the
six layers of both planes in the same BX. The anode chamber and discriminator models place its wire
hits and the cathode chamber and front-end models its triads, each with its own law, and a missing or
dead layer in one plane is drawn independently of the other.

The correlator is set up as its specification gives for two blocks on one chip. Both senders change
their word at phase 0, so both inputs are taken at sample phase 4. The anode sends 7 BX after the
pre-trigger BX and the cathode 8 BX after it (power-up drift delays 3 and 2), so the ALCT delay is 1, the
CLCT delay 0 and the BXN check is on with a difference of 7 and 8. The half-width is 1, and the LCT of a
track crossing in BX ``n`` leaves in BX ``n + 13``.

.. list-table:: Checks of the chamber testbench
   :header-rows: 1
   :widths: 24 76

   * - Check
     - Rule
   * - Anode
     - The anode scoreboard (``lia_tb_scoreboard``) compares every ``o_lct`` word with the anode model,
       including the BXN of the pre-trigger BX.
   * - Cathode
     - The cathode scoreboard compares ``o_clct`` with the cathode model in every BX.
   * - Correlator
     - The correlator scoreboard compares ``o_lct`` with the correlator model in every BX. The model's
       segment inputs are the ALCT and CLCT words that the anode and cathode models predict for each
       BX, not the words the blocks send, so every LCT is predicted from the hits alone.
   * - Tracks
     - A track whose ALCT (within one wire group, BX ``n + 7``) and CLCT (within one half-strip, BX
       ``n + 8``) were both sent must give a matched LCT with that CLCT's key in BX ``n + 13``, carrying
       ``bxn(n)[4:0]`` as the anode model's BX counter has it.
   * - Registers
     - At the end of ``chamber_smoke`` the correlator's STATUS and every counter are read over JTAG
       and compared with the model, so the blocks' words must change at sample phase 0 only. The model
       must show no capture error, BXN mismatch or flag. The anode's CNT_LCT and the cathode's CNT_CLCT must equal
       their models, and no block may count a BX0 error.

.. list-table:: Chamber tests
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and pass condition
   * - ``chamber_smoke``
     - The identities of the three blocks are read, an orbit of 700 BX with ``bxn_offset`` 9 is written
       to all three, and one BC reset and a BX0 at every orbit follow. Ten directed tracks with every
       layer and no noise run at the chamber ends and across slice and CFEB seams, each of which must
       give its LCT. Then 400 random tracks follow under the chamber law of "Expected chamber
       efficiency", one in ten an accelerator track. The run must compare at least 300 matched LCTs,
       and the efficiency of all its tracks must not lie more than three standard deviations below the
       expected 99.35%.
   * - ``chamber_efficiency``
     - The chamber target, as given in "Expected chamber efficiency". ``+TRACKS`` sets the number of
       tracks (500 by default, 8,000 in ``make targets``), and ``+TARGET`` holds the point figure to
       98% instead of the expectation.

``make test-chamber`` runs the chamber tests of the test list. ``make coverage`` does not build
``tb_chamber``, because the three blocks' lines and branches are measured by their own testbenches.

Not tested in the chamber testbench: resets, TAP resets and changes of setting under traffic, the anode
readout (no L1A is sent), a JTAG chain through the three TAPs, and the reduced builds.
