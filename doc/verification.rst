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

The scoreboard (``lia_tb_scoreboard``) steps the reference model with the pin values of every cycle. A
register write is applied to the model at the first BX boundary at least four cycles after the falling
TCK edge of its Update-DR. The specification fixes only "the next BX boundary", so the model can be one
BX off, and the tests that change the configuration do so while the affected function is quiet or a
strobe realigns it. LCTs in the window that the specification leaves free after a change of the trigger
configuration (pre-trigger within 20 BX before it) are not compared, and the summary line of every run
gives their number.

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
   * - One event per L1A
     - Event ``i`` carries the number and the BXN of the ``i``-th L1A notice of the fast-control model.
   * - Masked channels
     - No frame holds a hit on a channel that ``HOT_MASK`` or ``mask_all`` masked in the bin's BX.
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
it. The same testbench builds with Verilator (``--binary --timing --assert``), which measures line and
branch coverage.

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
     - Two L1As accepted in one BX (bounce with a low gap of the minimum width). One event, counter
       advanced per accepted L1A.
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
       values written to every RW register and read back, writes to read-only and unused addresses
       ignored, block access with WRITE_INC and READ_INC.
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
   * - ``cfg_counters``
     - Every counter cleared, then a mixed run with noise, hot, stuck and chattering channels, glitches
       and too-wide strobes. Every counter and the AUTOMASK registers against the model, then cleared.
   * - ``cfg_spy``
     - Spy armed with the next-LCT trigger and with a BXN match. A track is sent, and the trigger slot,
       the status bits and the raw edges of the captured slots are compared with the model.
   * - ``reset_mid_traffic``
     - ``i_rst_n`` in the middle of traffic and readout, then an L1A and a TAP access in cycle 0.
       Configuration back to its reset values, later traffic against the model.

Cover points
------------

The following points must each be reached at least once by the test list. They are reached by the
directed tests named beside them. Covergroups that count them are not yet written, so they are not
measured.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Reached by
   * - L1A accepted at each sample 0 to 7 of the BX
     - ``fast_strobe_phases``
   * - Each strobe: glitch, accepted, bounced, too wide
     - ``fast_pulse_shapes``
   * - L1As on consecutive BX, up to five
     - ``fast_consecutive_l1a``
   * - Resync and L1A in one BX, BC reset and BX0 in one BX
     - ``fast_bc_reset_resync``
   * - BX0 match, mismatch, stray, realignment
     - ``fast_bx0_error``, ``fast_stray_bx0``, ``fast_slip``
   * - BXN wrap, L1A counter wrap
     - ``fast_orbit_offsets``
   * - Every TAP state and arc, every instruction code class
     - ``cfg_idcode_bypass``
   * - Every RW register written and read
     - ``cfg_registers``
   * - Upset corrected in a configuration register
     - ``cfg_tmr_force``
   * - Spy trigger modes next LCT and BXN match
     - ``cfg_spy``
   * - Strobe, TCK edge and L1A in cycle 0 after reset
     - ``fast_reset_strobes``, ``cfg_first_cycle``, ``reset_mid_traffic``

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
     - ``readout_target``, ``readout_target_unthrottled``
   * - DR-11
     - ``trig_robustness``
   * - DR-12
     - ``trig_lockout``

Known limits
------------

The apply time of a register write is known to the model within one BX only, as described above. Two
L1As accepted in one BX are a case that the specification does not settle (one notice, but the counter
rule names every accepted L1A), and ``fast_two_l1a_one_bx`` fails until it does. The random L1A source
of the tests keeps L1As two BX apart so that other tests do not meet that case. The hit ring's contents
for bins before cycle 0 are not specified, and ``fast_reset_strobes`` expects them to read as zero.
