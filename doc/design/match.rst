Hit ring and L1A matcher
========================

The matcher (``lia_match``) keeps the last 512 BX of hits and LCT words, copies the bins that accepted
L1As want into the derandomizer, and hands complete events to the formatter. It contains the ring
(``lia_ring``), the copy engine (``lia_match_copy``), the bin buffer with its summary flops and read ports
(``lia_derand_bins``) and the descriptor queue (``lia_derand_queue``). Every RAM access has a fixed phase.

Phase schedule
--------------

The copy of bin ``b`` is decided in phase 4 of BX ``r = b + L + P + 1`` and ends in phase 2 of BX
``r + 1``. Every RAM is a ``lia_ram_sp`` with read data one cycle after the read.

=====  ===============  ===============  ====================  ====================
Phase  Hit ring         LCT history      Bin buffer hits       Bin buffer LCT words
=====  ===============  ===============  ====================  ====================
0      copy read row 3                   copy write row 1      formatter read
1      write row 0      write            copy write row 2      formatter read
2      write row 1                       copy write row 3      formatter read
3      write row 2      clear            formatter read row 0  formatter read
4      write row 3                       formatter read row 1  formatter read
5      copy read row 0  copy read        formatter read row 2  formatter read
6      copy read row 1                   formatter read row 3  formatter read
7      copy read row 2                   copy write row 0      copy write
=====  ===============  ===============  ====================  ====================

The hits of BX ``b`` go to rows ``4*(b mod 512) + row`` in BX ``b + 2``. The output LCT word goes to
entry ``n mod 512`` of the history with bit 9 of ``n = i_lct_bx_free`` as its lap bit. The history entry of
BX ``m`` is cleared in BX ``m + 2`` of every lap, before its word can be written, so an entry skipped by a
lower drift delay reads as zero.

Copy engine
-----------

The engine holds ``L``, ``N`` (``window`` clamped to 1 to 32), ``P`` (``pre_bins`` clamped to ``N - 1``)
and the dump mode. It reloads them from the configuration in phase 3 of every BX in which no window is
open. In phase 4 it classifies the L1A of the record on ``i_bx_rec``. An L1A accepted with data opens a
window of ``N`` bins, starting with the bin read in this BX. Because every open window has the same ``N``,
the new window ends last, and the state is a single count of bins still to copy, set to ``N - 1``. A bin
is copied in this BX if the L1A was accepted with data or the count is not zero. Bins before BX 0, known
from a saturating count of BX since reset, are copied as zero without a ring read. An LCT entry whose lap
bit differs from bit 9 of the bin's BX index also reads as zero.

Ring depth and latency limits
-----------------------------

Bin ``b`` is read in phases 5 to 7 of BX ``b + L + P + 1`` and phase 0 of the next BX. Its ring slot is
next written with the hits of BX ``b + 512`` in phase 1 of BX ``b + 514``. With ``L + P = 511`` the last
read is in phase 0 of BX ``b + 513``, one BX before that write. The LCT word of bin ``b`` is written in
phase 1 of BX ``b + d + 4`` and read in phase 5 of BX ``b + L + P + 1``, which comes later exactly when
``d + 3 <= L + P``.

The hits of bin ``b`` are written in BX ``b + 2``, which is after the read when ``L + P = 0``. Such a bin
is taken from the hit vector instead, which holds the hits of BX ``b`` from phase 5 of BX ``b + 1`` to
phase 4 of BX ``b + 2`` and so covers the captures of rows 0 to 3 in phases 6, 7, 0 and 1. The rows reach
the bin buffer in the same cycles as ring rows would. The engine marks the bin with the ``L`` and ``P`` it
is copied with, and neither ring is read for it, so its LCT word is zero.

Derandomizer
------------

The bin buffer holds 256 bins of four hit rows and one LCT word, and a ``bin_summary_t`` flop per bin
written in phase 2 with the last row. The write and fill pointers are a slot and a lap bit. The write
pointer advances at the copy decision and the fill pointer when the bin is complete.

Descriptors sit in a 32-entry flop queue with head and tail pointers and a pending count. A second queue
of eight entries holds the end pointer (first bin plus ``N``) of every pending event with data. The head
descriptor is ready when it is an overflow event or the fill pointer has reached its end, which the lap
bit decides exactly because fewer than 256 bins are ever filled past that end. A release pops the head,
and for an event with data also the second queue. A notice that finds 32 events pending is lost, one that
finds eight data events pending makes an overflow event, and the counts used are those before any
release in the same cycle. The engine settings, bins-left count, bin and queue pointers and pending
counts are held in ``lia_tmr_reg``, and their corrections are not counted as upsets.

Formatter interface timing
--------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Timing
   * - ``o_desc_valid``, ``o_desc``
     - Registered. At the head of the queue, the event of an L1A of BX ``l`` turns valid in phase 4 of
       BX ``l + N + 1`` (data) or phase 6 of BX ``l + 1`` (overflow), and stays stable until released.
   * - ``i_event_done``
     - Accepted only while ``o_desc_valid``. ``o_desc_valid`` is low in ``t + 1``, and the next head can
       be valid from ``t + 2``. ``o_pending`` drops in ``t + 1``.
   * - ``i_sum_bin``, ``o_sum``
     - ``o_sum`` in ``t + 1`` holds the summary of ``i_sum_bin`` in ``t``.
   * - ``i_lct_rd_req``, ``o_lct_rd_valid``
     - The RAM is read in the first cycle after ``t`` that is not phase 7. ``o_lct_rd_valid`` is high for
       one cycle, in ``t + 3``, or in ``t + 4`` for a request in phase 6.
   * - ``i_hit_rd_req``, ``o_hit_rd_valid``
     - The rows are read in phases 3 to 6 of the first such run after ``t``. ``o_hit_rd_valid`` is high
       for one cycle in the following phase 0, between ``t + 6`` (request in phase 2) and ``t + 13``
       (request in phase 3).
   * - ``o_busy``
     - Registered with the pending count, so it rises in phase 5 of the BX of the notice that makes the
       sixth pending event and falls in ``t + 1`` after the release that leaves five.

Cycle ``t`` is the cycle in which the formatter drives a request or ``i_event_done``. One request per
read port may be outstanding, and a new one may come in the cycle of the valid pulse. The read data hold
until the read of the next request begins.
