Expected trigger efficiency
===========================

The efficiency target is measured with the chamber model of the testbench at the power-up defaults
(filter width 2, stretch 6 BX, drift delay 3, pre-trigger threshold 2, validation threshold 4, ghost
distance 2, either envelope, prefer collision). This section works out from the chamber model's
arrival-time law what that measurement should give, so that the result can be judged against a number
fixed before any run. The law is not changed from results.

Arrival-time law
----------------

Each live layer of a track is hit at the earliest of its ionization clusters. The number of clusters is
1 plus a Poisson number with mean 3, and each cluster drifts for a time uniform over 0 to 60 ns. The hit
is accepted ``floor(t / 3.125 ns) + j`` samples after the first sample of the crossing BX, where the
jitter ``j`` is 0 or 1 with equal probability. The crossing is placed so that a zero-drift hit is
accepted in the first sample of the crossing BX, so a layer is accepted in that BX when its sample
offset is at most 7, that is when ``t < 25 ns`` for ``j = 0`` and ``t < 21.875 ns`` for ``j = 1``.

For ``n`` clusters the earliest drift is below ``x`` with probability ``1 - (1 - x / 60 ns)^n``.
Averaged over ``n = 1 + Poisson(3)`` this is ``1 - (1 - q) exp(-3 q)`` with ``q = x / 60 ns``, which
gives the probability that one layer is accepted in the crossing BX:

``p = 1 - 0.5 ((1 - 0.4167) exp(-1.25) + (1 - 0.3646) exp(-1.094)) = 0.8100``

Every layer is accepted within 21 samples, so by BX ``n + 2`` at the latest, and the stretch of 6 BX
keeps it present at the validation BX ``n + 3``. A track is therefore found at the right BX when at
least two of its layers are accepted in the crossing BX (the pre-trigger is dated by the second layer)
and at least four layers lie inside an envelope. With ``N`` live layers the timing part alone is

``eff(N) = 1 - (1 - p)^N - N p (1 - p)^(N - 1)``

Expected values
---------------

The first column follows from the formula. The second comes from a Monte Carlo calculation of the same law
together with the geometry of the chamber model (collision tracks with slopes of 0 to 0.66 wire group per
layer, the wire group rising with the layer as in the collision envelope, uniform keys over the 112 wire
groups, a missing-layer probability of 2%, the dead layer rotating over the six layers from track to track),
the power-up envelopes, the pre-trigger and validation rules and ghost cancellation over the neighbouring
keys. A track counts as found when a survivor lies within one wire group of its key. The calculation is
``dv/targets/efficiency_expectation.py`` (standard Python, run with its defaults of seed 1 and 60,000 tracks
per column), so its statistical error is about 0.05% on the total. The noise column adds channel noise of
0.1% per BX, stretched like hits, around the track.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Live layers
     - Arrival time only
     - Chamber model, no noise
     - Chamber model, 0.1% noise
   * - 4
     - 97.65%
     - 97.6%
     - 97.1%
   * - 5
     - 99.45%
     - 99.4%
     - 99.3%
   * - 6
     - 99.88%
     - not reached with a dead layer
     - not reached with a dead layer
   * - 4 or more, one dead layer
     - 99.28%
     - 99.2%
     - 99.1%

With one dead layer the expected efficiency for tracks with four or more live layers is therefore about
99.1%, above the 99% target by a margin comparable to the statistical error of a run of a few thousand
tracks. Four-layer tracks alone fall below the target because both missing layers leave fewer chances
for two early hits. Effects left out of the calculation are tracks overlapping in time, a noise edge
within the lockout before a track edge on the same channel, and the automatic mask.

Measured efficiency
-------------------

The efficiency run listed for ``make targets`` (test ``trig_efficiency``, seed 1, 20,000 tracks one
every 12 BX, 0.1% noise per channel per BX, the dead layer rotating over the six layers) counts a track as
found when an LCT within one wire group of its key is on ``o_lct`` in BX ``n + 7``, where ``n`` is the
crossing BX. Every ``o_lct`` word of the run is also compared with the reference model. The error is
the binomial standard deviation.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Live layers
     - Tracks
     - Measured
     - Expected
     - Target
   * - 4
     - 1,926
     - 97.25%
     - 97.1%
     -
   * - 5
     - 17,913
     - 99.26%
     - 99.3%
     -
   * - 4 or more, one dead layer
     - 19,839
     - 99.07% (0.07%)
     - 99.1%
     - 99%

The measurement agrees with the expectation within its statistical error and meets the target, by
about one standard deviation. The
short form of the test in the regular test list runs 1,000 tracks, whose statistical error of about
0.3% cannot decide the 99% target, so it checks only that the result lies within three standard
deviations of the expected 99.1%.

