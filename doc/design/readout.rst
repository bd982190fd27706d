Readout formatter
=================

The formatter (``lia_readout``) takes the head event from the matcher, builds its words and sends them on
the link. The frame builder (``lia_readout_frames``) and the output stage with the CRC
(``lia_readout_link``, ``lia_crc32``) are submodules. One event is in the formatter at a time, because the
next descriptor is only visible after ``o_event_done``.

Event sequencer
---------------

==============  ==========================================================================
State           Action
==============  ==========================================================================
``S_IDLE``      Waits for ``i_desc_valid``, captures the descriptor and starts the scan.
``S_HEADER0``   Sends H0. ``S_HEADER1`` and ``S_HEADER2`` send H1 and H2.
``S_MAP``       Waits for the end of the scan and sends the LCT map.
``S_LCT``       Sends the LCT word of every bin with ``lct_present``, in bin order.
``S_FRAME``     Passes frame words until the frame builder is idle.
``S_TRAILER0``  Sends the word count, the number of words already sent plus two.
``S_TRAILER1``  Sends a placeholder that the output stage replaces with the CRC.
``S_DONE``      Waits until the CRC word is accepted.
==============  ==========================================================================

An overflow event goes from ``S_HEADER2`` to ``S_TRAILER0``, and dump mode 0 skips ``S_FRAME``.
``o_event_done`` and ``o_event_sent`` are ``o_daq_valid & o_daq_last & i_daq_ready``, which is high only
in ``S_DONE``. The state register is four bits wide, and the six unused codes lead back to ``S_IDLE``.

Bin scan
--------

The scan drives ``o_sum_bin`` from a counter that starts at ``first_bin`` and advances once per cycle for
``N`` cycles (``window`` clamped to 1 to 32). Each summary is stored one cycle later in a flop per window
bin, so the scan ends ``N + 2`` cycles after the start while the three header words go out. The flops of
bins outside the window are cleared at the start, so they never set a map bit or a frame.

LCT words and local selection
-----------------------------

The LCT reader takes the lowest bin left in the map with a 32-bit priority encoder and issues one request.
The answer is held in a one-word buffer until the sequencer sends it, and the next request may leave in
that cycle. Each word sent also updates the local slice mask. A valid key ``k`` selects slice ``k[6:4]``,
its lower neighbour when ``k[3:0] <= 1`` and its upper neighbour when ``k[3:0] >= 14``. An LCT word costs
the read latency plus one cycle, because the port allows one request at a time.

Frames
------

The frame builder loads the set of bins whose selected slice mask is not zero. In the full dump modes this
happens when the map is sent, so hit reads overlap the LCT words. In local mode it happens after the last
LCT word, when the local mask is complete. The builder reads one bin at a time into a landing buffer
(``NCH`` bits) and moves it into a send buffer as soon as the previous frame ends, so the next read runs
while a frame is sent. The send buffer emits the frame header, then three words per selected slice. The
lowest slice left is isolated as a one-hot vector that drives an AND-OR word select. A frame of seven
slices (22 words) hides a read latency of up to 16 cycles, and shorter frames can leave gaps on the link.

Output stage and CRC
--------------------

Words pass a stage register, then an output register with a one-word skid buffer. The sequencer sees a
ready that depends only on flops (stage empty or skid empty), so ``i_daq_ready`` reaches only the output
register, the skid and ``o_event_done``. With the link ready, one word leaves every cycle. ``o_daq_valid``
is gated with ``i_rst_n``, so it is low in the first cycle of a reset as well.

The CRC register is updated from the stage register when a word moves on, so the update sees only flops.
It folds a whole word per cycle. The state (or the seed ``0xFFFFFFFF`` for H0) is XORed with the word and
multiplied by the constant 32 x 32 matrix of 32 reflected shifts of polynomial ``0xEDB88320``, which is
computed by a constant function at elaboration. A row of the matrix has 12 to 17 terms, so the update is
one XOR and a 17-input XOR tree, six XOR levels. The T1 placeholder reaches the stage one cycle after T0,
when the register already includes T0, and the stage sends the inverted register in its place. The CRC
only advances on a word that moves, so a stalled link never changes T1.

Assertions
----------

Assertions check that the link holds data and ``last`` while stalled, that ``last`` marks exactly the word
after T0, that the words of every event match its word count, that each read port has one request
outstanding and answers within 8 (LCT) and 16 (hits) cycles, and that ``o_event_done`` comes only from
``S_DONE``.
