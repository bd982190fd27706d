Expected cathode efficiency
===========================

The cathode efficiency target is measured with the chamber and front-end models of the cathode testbench
at the power-up defaults (persistence 6 BX, pre-trigger threshold 3, validation threshold 4, drift delay
2, ghost distance 3, minimum patterns 0, the power-up patterns). This section works out from the chamber
model's law what that measurement should give, so that the result can be judged against a number fixed
before any run. The law is not changed from results.

Chamber law
-----------

A track has a key half-strip ``k``, chosen uniformly over the chamber, and one of the five bends of the
power-up patterns, chosen uniformly. Its hit on layer ``L`` lies on half-strip ``k + c(L)``, where
``c(L)`` is the centre offset of the bend on that layer. One layer is dead, rotating over the six layers
from track to track, and every live layer is missing with probability 2%. A layer that is hit lies on the
track's half-strip with probability 90% and on one of its two neighbours otherwise, each with 5%. It
starts its triad in the track's BX with probability 95% and in the next BX otherwise. Noise triads arrive
at 0.1% per line per BX, on a random half-strip of the line's distrip. Tracks are 10 BX apart, so that
the persistence of one track has ended before the next starts.

A track counts when at least four of its layers are hit, and it is found when ``o_clct`` carries a CLCT
with a key within one half-strip of ``k`` in BX ``n + d + 6``, where ``n`` is the track's BX and ``d`` the
drift delay.

Arrival time
------------

Because the persistence of 6 BX is longer than the drift delay of 2 BX, every hit, late or not, is still
present at the validation BX ``n + 2``. The key therefore validates with all its layers, and the track is
dated to the right BX when at least three of its ``N`` hit layers start in the track's BX, so that the
pre-trigger comes in BX ``n`` and not in ``n + 1``:

``eff(N) = 1 - sum over i = 0 to 2 of C(N, i) 0.95^i 0.05^(N - i)``

This gives 98.60% for ``N = 4`` and 99.88% for ``N = 5``. With five live layers, each hit with 98%, a
track that counts has five layers with probability 90.74% and four with 9.26%, so the arrival time alone
gives 99.77%.

Position
--------

A neighbour hit on a layer other than the key layer still lies inside the pattern, whose masks take the
centre and both neighbours. A neighbour hit on the key layer moves that layer's bit to the next key, and
there the other layers are inside the pattern unless their own hit moved the other way. A four-layer
track whose key-layer hit is a neighbour is therefore lost unless all three other hits fit the next key.

The expectation combines both effects by enumerating every state of the five live layers (missing, or
hit in or after the track's BX on one of three half-strips) for each choice of dead layer. A track is
found when one of the keys ``k - 1``, ``k`` and ``k + 1`` has at least three layers of the track's BX
inside its pattern and at least four layers in all. The calculation is
``dv/targets/clct_efficiency_expectation.py``, which needs only standard Python.

.. list-table::
   :header-rows: 1
   :widths: 50 25

   * - Effect
     - Expected efficiency
   * - Arrival time only
     - 99.77%
   * - Arrival time and position
     - 99.67%
   * - Target
     - 99%

The enumeration leaves out three effects, each expected to be far below 0.1%: noise triads, which can
add a layer to a neighbouring key or let a key qualify in the BX before the track; other bends at keys
two or more half-strips away, which collect at most three layers of a track; and a dead key layer, for
which keys ``k - 1`` to ``k + 1`` tie and ghost cancellation keeps the highest, which is still within one
half-strip.

Measurement
-----------

``make targets`` runs ``clct_efficiency`` with 20,000 tracks and checks the efficiency against the
target. The short form in the test list runs 1,000 tracks and checks that the efficiency is within three
standard deviations of the 99.67% expected here. Each run prints the efficiency with its 95% Wilson
interval and the number of tracks that counted.

.. list-table:: Measured by ``make targets`` (``clct_efficiency``, seed 1, 20,000 tracks)
   :header-rows: 1
   :widths: 40 20 40

   * - Tracks
     - Counted
     - Found
   * - Four layers hit
     - 1,927
     - 97.41%
   * - Five layers hit
     - 17,824
     - 99.88%
   * - Four or more layers
     - 19,751
     - 99.64%, 95% interval 99.54% to 99.71%

The result agrees with the expectation of 99.67% and meets the target of 99%.
