Expected chamber efficiency
===========================

The chamber target is measured in the chamber testbench, in which the anode block (seven slices) and the
cathode block (seven CFEBs) feed the correlator as on one chip. Both senders run at their power-up
defaults, so the anode sends an ALCT 7 BX after its pre-trigger BX (drift delay 3) and the cathode a
CLCT 8 BX after its pre-trigger BX (drift delay 2). The correlator takes both inputs at sample phase 4,
delays the ALCTs by 1 BX and the CLCTs by 0 BX so that the two segments of one track share an aligned
BX, checks the BXN with a difference of 7 on the ALCT input and 8 on the CLCT input, and matches with
the power-up half-width ``h = 1``. The LCT of a track crossing in BX ``n`` is therefore on ``o_lct`` in
BX ``n + 13``. This section works out from the two blocks' measured efficiencies what the chamber run
should give, so that its result can be judged against a number fixed before any run.

Chamber law
-----------

A track crosses both planes in the same BX, with a key wire group and a key half-strip drawn
independently and uniformly over the chamber. In the anode plane it follows the law of the anode
efficiency run ("Expected trigger efficiency") and in the cathode plane that of the cathode efficiency
run ("Expected cathode efficiency"). Each plane has one dead layer, rotating over its six layers from
track to track so that every pair of anode and cathode dead layers occurs equally often, and every live
layer of each plane is missing with probability 2%, independently of the other plane. Noise is 0.1% per wire-group channel and per comparator line per
BX. Tracks are 12 BX apart.

A track counts when it has four or more layers in both planes. It is found when ``o_lct`` carries, in BX
``n + 13``, a matched LCT whose wire-group key is within one of the track's and whose half-strip key is
within two of the track's.

Expectation
-----------

The aligned BX of an LCT is that of its CLCT, so a CLCT that leaves one BX late loses the track. The
cathode figure is therefore taken as measured (99.64%, with a key within one half-strip, which is
slightly stricter than the chamber's two).

The ALCT can come from any aligned BX within ``h`` of the CLCT's. Most anode losses are tracks with fewer
than two layers in the crossing BX, whose pre-trigger comes one BX late, and the window recovers these. A
Monte Carlo calculation of the anode law (``dv/targets/chamber_efficiency_expectation.py``, standard
Python, seed 1 and 60,000 tracks) finds an ALCT within one wire group in the crossing BX for 99.13% of
the tracks with four or more layers, and in the crossing BX or the next for 99.76%. The measured anode
figure of 99.07% plus this difference of 0.63% gives 99.71%.

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Effect
     - Expected
   * - Product of the measured anode and cathode figures, no window
     - 98.71%
   * - Anode with the window, times cathode
     - 99.35%
   * - Target
     - 98%

The expected chamber efficiency is 99.35%. The calculation leaves out a noise ALCT or CLCT that is
taken before the track's own segment, a second ALCT of the track with a wrong key in slot 0, and the
gain from the wider half-strip reach, each expected to be well below 0.1%.

Measurement
-----------

``make targets`` runs ``chamber_efficiency`` with 8,000 tracks. The run prints the efficiency with its
95% Wilson interval and the number of tracks that counted, and fails when the point figure is below the
98% target, as the anode efficiency run does. It also checks every output of the three blocks against
their reference models in every BX. ``chamber_smoke`` in the regular test list checks that the
efficiency of its 410 tracks does not lie more than three standard deviations below the 99.35% expected
here.

.. list-table:: Measured by ``make targets`` (``chamber_efficiency``, seed 1, 8,000 tracks)
   :header-rows: 1
   :widths: 40 20 40

   * - Layers hit, anode and cathode
     - Counted
     - Found
   * - 4 and 4
     - 73
     - 97.26%
   * - 4 and 5
     - 717
     - 99.30%
   * - 5 and 4
     - 719
     - 97.77%
   * - 5 and 5
     - 6,355
     - 99.73%
   * - Four or more in both planes
     - 7,864
     - 99.49%, 95% interval 99.31% to 99.63%

The result agrees with the expectation of 99.35% within about one standard deviation (0.08%) and meets
the 98% target, also with the lower bound of its interval. Of the tracks that counted, 99.25% had an
ALCT within one wire group at the right BX and 99.66% a CLCT within one half-strip at the right BX,
close to the two blocks' own figures. Every one of the 7,780 tracks of the run whose ALCT and CLCT both
left at the right BX gave a matched LCT with its CLCT in BX ``n + 13``, and every compared BX of the
three outputs (about 97,100 each) agreed with the models.
