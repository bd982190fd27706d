Configuration and monitoring
============================

``lia_cfg`` holds the register map behind the JTAG TAP. The TAP issues one register access at a time, so
the unit spends its pipeline registers on timing rather than throughput. The addresses and fields are in
``lia_reg_pkg``, and ``sw/lia_alct_regs.h`` carries the same names and values.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``lia_cfg_access``
     - ``lia_tap`` (pin synchronizers, TCK edge detection in ``i_clk``, the 16-state controller,
       instruction and data shift registers, the address register and the bus requests) and
       ``lia_cfg_hold`` (holding register for writes)
   * - ``lia_cfg_regs``, ``lia_cfg_fast_regs``, ``lia_cfg_write``
     - Triplicated configuration, with FAST_CTRL and ORBIT in ``lia_cfg_fast_regs`` and the load
       enables of each copy and the upset detection (``lia_cfg_upset``, sticky upset flag) in
       ``lia_cfg_write``
   * - ``lia_cfg_counters``, ``lia_cfg_strobe_counters``, ``lia_cfg_clear``
     - Saturating counters, with the glitch and too-wide counters in ``lia_cfg_strobe_counters`` and the
       counter clears and the delayed clear of CNT_UPSET in ``lia_cfg_clear``
   * - ``lia_cfg_read``, ``lia_cfg_read_stages``
     - Word assembly and the two-stage read multiplexer
   * - ``lia_spy``
     - Raw-hit spy and its 64 by ``NUM_SLICES*24`` RAM

Every unit in the table but ``lia_cfg_regs``, ``lia_cfg_counters``, ``lia_cfg_read`` and ``lia_spy`` is
common to the three blocks, and the FAST_CTRL and ORBIT fields are laid out in ``lia_cfg_fast_pkg``.

TAP
---

``lia_tap`` takes its IDCODE as a parameter, here ``LIA_IDCODE`` of ``lia_reg_pkg``. TCK, TMS, TDI and
TRST_N pass three ``lia_sync`` instances (``g_sync_copy[k].u_sync``), kept apart with ``keep_hierarchy``
as in ``lia_fast``, so all four are seen with the same delay in each. A rising TCK edge
is a cycle in which the synchronized TCK is high and was low the cycle before. The controller state, the
shift registers and the shift count change on rising edges. Update-IR, Update-DR and TDO act on falling
edges. A saturating count of the bits shifted since Capture decides whether an update commits, and a
Capture-IR or Capture-DR clears it.

The controller state, the instruction, the instruction shift register, the shift count and the address
are ``lia_tmr_reg`` instances (``u_state``, ``u_ir``, ``u_ir_shift``, ``u_shift_count`` and
``u_address``), and so is the delayed TCK of the edge detector (``u_tck``). Copy k of each steps on the
pins of synchronizer k. It finds its own TCK edges from its own TCK sample and its own vote of ``u_tck``,
and computes its next values and its own copy of the write request from its own votes, its own pins and
the data shift register. Copy k of the instruction loads from copy k's vote of ``u_ir_shift``. The copies
together follow the majority of the three samples, as the strobe filters of ``lia_fast`` do. A flipped
copy, a differing sample or a transient on one copy's logic is therefore outvoted and rewritten in the
next cycle. It can raise or drop that copy's write request for one cycle, which the pending flag of
``lia_cfg_hold`` outvotes. The single logic (data shift register, TDO, read request and the write address
and data) takes the output votes and the majority of the three synchronized pins. The mismatch outputs
are left open, because these registers are not configuration.

The data shift register, the read request and read data, TDO and the write address and data stay single.
Capture-DR reloads the shift register, and the others are used within one access. The 16 address bits of
the data shift register are left single too. They are live only during one ADDRESS scan, software checks
the address by reading it back, and a triplicated copy would need a second shift path and TDO source.
What one upset of each single register does is listed in ``doc/interface.rst``, section "Configuration
access".

A READ or READ_INC request leaves the TAP on the rising edge that enters Capture-DR, and the word is loaded
into the shift register on the next rising edge, at least 16 cycles later. The slowest read (a spy word
requested just after the read phases) is held in the TAP 14 cycles after the first edge. An assertion checks
that the word has arrived before the capture edge. Capture-DR of ADDRESS loads the current address and
Capture-DR of WRITE loads zero.

Writes and commands
-------------------

A committed Update-DR of WRITE sends one write request, which waits in ``lia_cfg_hold``. It is applied in
phase 7, so that a triplicated register shows the new value from the start of phase 0. The request of the
TAP and the pending flag of the hold are triplicated, because a single upset of either would replay the
last write, which for a counter clear, a COMMAND or an AUTOMASK word repeats its effect. Each copy of the
request comes from its own copy of the TAP state and sets its own copy of the pending flag, and each copy of the flag gives its own apply strobe
(``o_apply_copies``), which loads the matching copy of the addressed register. The address and data of a
waiting write are single copies, and the voted apply strobe (``o_apply``) serves the counters and
commands. In that cycle each copy of the addressed ``lia_tmr_reg`` loads, a counter write clears the
counter, and a write to COMMAND or AUTOMASK is registered into a one-cycle pulse that is high in phase 0 (``o_cmd``, the upset flag
clear and ``o_automask_clear``).

Triplication and counters
-------------------------

A ``lia_tmr_reg`` holds three copies, each a ``lia_tmr_copy`` kept as its own module so that synthesis
cannot merge them. Every copy votes the three copies itself and loads either its own next value or its
own vote, on its own load enable. A transient on one voter, one load enable or one next value therefore
reaches one copy, which the other two correct at the next edge. A separate output vote feeds the logic that
reads the register and the mismatch flag. Of a configuration register, only the write address and write
data reach all three copies.

================  =========  ====================================================
Port              Width      Use
================  =========  ====================================================
``i_load``        3          load enable of copy a, b and c (element 0, 1 and 2)
``i_d``           3 x WIDTH  next value of each copy
``o_q``           WIDTH      output vote, read by the rest of the design
``o_vote``        3 x WIDTH  each copy's own vote
``o_mismatch``    1          a copy differs from the output vote
================  =========  ====================================================

A register whose next value depends on its own value (the counters of ``lia_fast``, the event queue state,
the window state of ``lia_match_copy``, the automatic mask bits) computes one next value and one load
enable per copy from that copy's ``o_vote``. A configuration register takes the write data on all three
copies. A register has four voters (one in each copy and the output vote) and no flops besides its three
copies.

Each RW register word is one ``lia_tmr_reg`` that stores only the defined fields, so the unused bits read
zero without flops. The hot mask and injector pattern are one instance per 32-bit word and the phase delays
one per 24-bit word. An instance that is not loaded in a cycle and reports a mismatch has been corrected in
that cycle. These flags are registered, ORed and registered again, so the upset flag sets three cycles after
the correction and CNT_UPSET counts it one cycle later. The flag clear is delayed by the two cycles from
the correction to the flag, so a correction before the cycle of the clear is cleared and one in that cycle
keeps the flag set. The flag is a ``lia_tmr_reg`` (``u_flag``) that loads in every cycle, with each copy's
next value taken from its own vote, because every anode event header carries it. The correction and
upset pulses and the delayed clear stay single. An upset of a correction or upset pulse adds one count
and sets the flag, which then reports the upset that did happen. An upset of the delayed clear clears the
flag once, and CNT_UPSET still holds the count.

The counter event inputs are registered at the boundary of ``lia_cfg_counters``. Every counter adds its
increment in a 33-bit sum and holds all ones on a carry, and a clear wins over the increment. The anode
block counts glitches and too-wide pulses of all five strobes, so it sets every bit of the ``COUNTED``
parameter of ``lia_cfg_strobe_counters``.

Reads
-----

``lia_cfg_read`` decodes the address and assembles two candidate words, the control register and one word
of the array areas (phase delays, hot mask, injector pattern, automatic mask, counters). The first stage of
``lia_cfg_read_stages`` registers both and the second picks one, so a read answers two cycles after its
request. Control registers are assembled from the voted ``cfg_t`` and FAST_CTRL and ORBIT from the voted
fast control settings, so a read returns the value in effect. The spy is the late source of the stages
(parameter ``LATE``). A SPY_DATA read is sent to ``lia_spy`` one cycle after the request, the second stage
gives no answer for it, and the spy word is registered into the read data when it arrives.

Spy
---

The spy decides in phase 5 of BX m+1 whether BX m is stored, from ``i_bx_rec`` (which then describes BX m)
and its trigger state. The four rows are written in the following four cycles, each row holding 24 bits of
every slice in the order of the hit ring. The arm pulse comes in phase 0 of BX k and the first BX stored is
k. A NEXT_LCT trigger is taken from ``i_lct`` in phase 0, which includes the word on ``o_lct`` in BX k.
If k - t is above ``spy_post`` (counted modulo 1024), BX k is still stored and the spy becomes done after
its last row. At a later decision a BX m with m - t above ``spy_post`` is not stored and the spy becomes
done at once. Otherwise the spy becomes done when the last row of BX t + ``spy_post`` has been written. A 32-bit word
spans two rows, so a word read needs two RAM reads. The RAM port is registered. Reads reach the RAM only in
phases 3 to 6 and writes in phases 7, 0, 1 and 2, so the two never meet on the single port.
