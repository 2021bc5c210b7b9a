Float model of the loop
=======================

``scripts/calibration_model.py`` runs the whole calibration loop together
with a converter model, from reset, in floating point. It uses the default
registers: depth 2^14, step shifts of 1 for gain and offset and 0 for skew
(mu = 1/2, 1/2 and 1), a convergence threshold of 64, no leakage and a guard
of 256 clocks, so a batch period is 16,640 clocks in either mode. We used it
to check the convergence budget before the RTL loop was connected, and the
top-level convergence tests hold the RTL to it. ``make calmodel`` runs it in
about a minute and a half. It prints the spur of every case after 0 to 7
updates with the defaults, in 16-way mode and in 8-way mode, and a summary
per mu schedule, and writes every figure to ``build/calmodel/results.csv``. It
fails, naming the case, when any case with the default registers is at or
above -60 dBc in the FFT window that ends at sample 131,072 per channel. It
also fails when the skew estimate error of a channel exceeds 5e-4 Ts rms.

Converter
---------

* 16 channels with gains within +-3 % and offsets within +-1 % of the
  full-scale amplitude, drawn uniform and scaled so that the largest
  magnitude is at the limit.
* Skews of +-0.1 Ts in the patterns of ``make spur``: alternating, split,
  period 4 and two random draws. Each draw has its own gains and offsets.
  In 8-way mode the patterns, gains and offsets are drawn over the eight
  even channels, and skew stays in 16-way sample periods.
* A sine at 0.89 of full scale on an odd bin of the 16,384-point window, at
  0.05, 0.15, 0.30, 0.45, 0.60, 0.75 and 0.85 of Nyquist, thermal noise of
  0.5 LSB rms, 12-bit codes and ``x = (code - 2048) * 16``.
* A free-running ring oscillator whose phase is captured at each sub-ADC
  start edge, floored to 16 bits and wrapped.

.. list-table:: Oscillator model
   :header-rows: 1

   * - Parameter
     - Value
   * - Resolution
     - 300 LSB per 16-way sample period (0.43 ps at 7.68 GS/s)
   * - Frequency error of the part
     - uniform within +-2 %
   * - Accumulated jitter
     - 1.5 LSB rms per sample period (0.65 ps), a random walk of the phase
   * - Capture jitter
     - 1.0 LSB rms, white, on every phase word
   * - Drift
     - random walk of the frequency, 1e-4 rms per batch period

Loop
----

Batch b accumulates clocks ``16640 b + 256`` to ``16640 (b + 1) - 1`` and is
corrected with the bank built after b updates. The update is formed in the
next guard and is in use from that guard on. Where exactly the swap lands in
the guard makes no difference to the model, because guard samples are neither
accumulated nor measured.

* Gain and offset statistics are taken on the gain and offset corrected
  samples, before the skew cascade: the ``(1 - z^-1) / 2`` highpass power of
  each channel's own sequence, whose first sample uses the guard's last
  sample, and the sample sum.
* The skew target follows tic_skew_est (``doc/units.rst``) in integer
  arithmetic. Differences from the predecessor are taken modulo 2^16, and
  with a reference R held a clock with a difference outside
  ``R +- floor(R/2)`` slips. The reference is the mean interval of the last
  batch with no slipped clock, two batches in a row with a slip clear it, and
  without one every difference passes (``NOMINAL`` is off at reset). A batch
  with a slip gives no skew update. Otherwise the mean-removed position error
  is divided by ``2 S``.
* The store is kept in its own LSBs and updated as in "Update arithmetic"
  (``doc/calibration.rst``), including the divider rounding, ``rnd``, the
  slew limits and the bound clamps at their reset values.
* The correction applies gain and offset in floating point and then
  ``cascade_float`` of ``scripts/cascade_model.py`` with the package
  coefficients. ``make spur`` shows the bit-accurate cascade within 0.3 dB of
  the float one.

Qualification, leakage and disturbances are not modelled.

8-way mode
~~~~~~~~~~

The model takes the even columns of the converter and of the phase words, so
the odd channels play no part. Each active channel still gives one sample per
clock, and the batch timing is the one of 16-way mode. The update follows
"Update arithmetic" (``doc/calibration.rst``) with C = 8.

* The predecessor of channel 0 is channel 14 of the previous clock, and the
  slip window is centred on 2R. The reference is the mean interval halved,
  so it stays per 16-way period.
* The position error is divided by S instead of ``2 S``, which gives the
  target in 16-way periods, and the floor of the mean of the stored skews of
  the even channels is added to it.
* Gain and offset references are the means over the eight channels.
* The bank skew is ``(rs + 1) >>> 1``, in 8-way periods, and the cascade runs
  on the 3.84 GS/s stream.

Parameter files
~~~~~~~~~~~~~~~

``--params FILE`` runs one case from a file of ``key values`` lines instead
of the sweep, and ``--report FILE`` writes its figures as ``key value``
lines. The top-level convergence tests write the file with the converter
model's own draw: 16 gain errors, offsets and skews, the noise, the tone's
amplitude, frequency (cycles per 16-way sample period) and phase, and the
oscillator's rate, walk, capture jitter and drift. The optional key
``channels`` selects 8-way mode with 8. The noise and the oscillator are
drawn from the model's own seed, so the case matches the RTL run in its
statistics, not sample for sample. The report gives the SNDR and the worst
spur of the window ending at sample 131,072 per channel, the batches with
slips and rejected skew parts, and the skew estimate error.

Spur window
-----------

We read "16K points" as 16,384 points of the interleaved output, the window
of ``make spur`` (four-term Blackman-Harris, seven bins per tone and spur),
which is 1,024 samples per channel. Ending by sample 131,072 per channel, it
covers samples 130,048 to 131,071 of each channel. These lie in the eighth
batch period, which starts at 116,480, so the window is corrected by the bank
after seven updates. This is the count of seven updates in the design review.
A window of 16K samples per channel would start at 114,688, before the
seventh update, and leave only six.

In 8-way mode the 16,384 points of the 3.84 GS/s stream are 2,048 samples
per channel, samples 129,024 to 131,071. A batch period is 16,640 clocks in
this mode too and each channel gives one sample per clock, so the window
again lies in the eighth batch period and follows seven updates.

Besides that window, the model measures the last 16,384 output samples of
every batch period, which gives the spur after n updates for n = 0 to 11.
"Needed" is the smallest n from which every later period is below -60 dBc.
"Track" is the update after which the CONV rule (reset value 64) would move
the state from acquire to track.

Skew estimate error
-------------------

Over the 420 batches of a run in 16-way mode (35 cases of 12 batches), the
skew target of one default batch differs from the true skews less their mean
by 5.2e-5 Ts rms, and by 5.6e-5 Ts rms on the worst channel. In 8-way mode
the figures are 5.2e-5 and 5.5e-5 Ts rms. The budget is 5e-4 Ts rms per
channel. No clock slipped.

``scripts/calibration_model.py --jitter-sweep`` repeats the estimate over 24
batches of the alternating pattern with other accumulated jitters. The
windowed estimate here is formed from the accepted clocks even when some
slipped, which tic_skew_est would reject, to show the bias. Alternating
+-0.1 Ts skews give differences of 1.2 Ts against a window edge at 1.5 Ts,
which leaves 90 LSB, so no clock slipped up to 12 LSB of accumulated jitter
and the estimate stays within budget there (3.1e-4 Ts rms). With the earlier
window of a quarter interval the edge was at 1.25 Ts, clocks started to slip
from 3 LSB, and their rejection biased the estimate to 4.3e-3 Ts rms at
12 LSB. The oscillator model keeps 1.5 LSB.

.. list-table:: Skew estimate error against accumulated jitter (capture jitter 1 LSB)
   :header-rows: 1

   * - Accumulated jitter (LSB rms)
     - Without slip window (Ts rms)
     - With slip window (Ts rms)
     - Worst channel, with window (Ts rms)
     - Slipped clocks
   * - 0.5
     - 3.0e-5
     - 3.0e-5
     - 4.1e-5
     - 0
   * - 1.5
     - 5.2e-5
     - 5.2e-5
     - 6.2e-5
     - 0
   * - 3.0
     - 9.3e-5
     - 9.3e-5
     - 1.2e-4
     - 0
   * - 6.0
     - 1.9e-4
     - 1.9e-4
     - 2.2e-4
     - 0
   * - 12.0
     - 3.1e-4
     - 3.1e-4
     - 3.7e-4
     - 0

Slip window
~~~~~~~~~~~

``--window-study`` compares the window of a quarter interval with that of
half an interval, which tic_skew_est uses. It runs the split corner of
``skew_limit`` (+-0.15 Ts, 0.9 of Nyquist) over six draws in each mode, the
default sweep with the reset values, and a jump of the oscillator phase by a
fraction of the interval at a random clock and channel of the second batch,
60 trials per size over the five default skew draws, after a first batch that
forms the reference.

.. list-table:: Split corner, six draws of 12 batches
   :header-rows: 1

   * - Mode, window
     - Batches with slips
     - Worst spur at 131,072 (dBc)
     - Skew estimate error, worst channel (Ts rms)
   * - 16-way, quarter
     - 48 of 72
     - -53.3
     - 6.3e-5
   * - 16-way, half
     - 0 of 72
     - -53.3
     - 6.1e-5
   * - 8-way, quarter
     - 0 of 72
     - -75.5
     - 5.2e-5
   * - 8-way, half
     - 0 of 72
     - -75.5
     - 5.2e-5

The default sweep gives the same figures with both windows: no slipped
clock, -67.5 dBc and 5.6e-5 Ts rms in 16-way mode, -77.8 dBc and 5.3e-5 Ts
rms in 8-way mode. The study draws the 8-way cases from the seed itself,
while ``make calmodel`` draws them after the 16-way cases, so its 8-way
figures in "Results" and "Skew estimate error" differ.

.. list-table:: Phase jumps detected out of 60, and the worst target error of an undetected one (Ts)
   :header-rows: 1

   * - Jump (intervals)
     - Quarter, 2^12
     - Half, 2^12
     - Quarter, 2^14
     - Half, 2^14
   * - 0.1
     - 8, 4.0e-4
     - 0, 3.3e-4
     - 10, 1.7e-4
     - 0, 2.1e-4
   * - 0.3
     - 48, 3.0e-4
     - 4, 3.7e-4
     - 51, 1.7e-4
     - 11, 1.8e-4
   * - 0.5
     - 60
     - 28, 3.1e-4
     - 60
     - 32, 1.4e-4
   * - 0.7
     - 60
     - 54, 3.1e-4
     - 60
     - 52, 1.3e-4
   * - 0.8 and more
     - 60
     - 60
     - 60
     - 60

A jump that passes the window moves one interval sum by less than an
interval, so the estimate of that batch stays within the 5e-4 Ts budget. The
undetected errors above are of the size of the jitter error of one batch at
that depth.

Results
-------

With the reset values every case is below -60 dBc after four updates, and the
worst case in the window ending at sample 131,072 per channel is -67.5 dBc,
where the cascade's own residue limits it. In 8-way mode every case is below
-60 dBc after four updates as well, and the worst at sample 131,072 is
-78.2 dBc, because the same skews are half as large in 8-way periods. Per
case figures are in ``build/calmodel/results.csv`` after a run.

The skew loop sets the pace. Its target is a direct measurement of the skew
rather than a residual error, so a step of mu = 1 sets the store to one
batch's estimate, within the 5e-5 Ts error above. With mu = 1/2 for skew, as
first planned, the residual only halves at every update. That schedule leaves
10 of the 35 cases at or above -60 dBc at sample 131,072, the worst at
-53.1 dBc (alternating, 0.85 of Nyquist), so the reset value of ``MU.skew`` is
0.

.. list-table:: Worst interleaving spur in dBc over all 35 cases, by mu schedule
   :header-rows: 1

   * - Schedule (step shifts gain, offset, skew)
     - After 6 updates
     - At 131,072 (7 updates)
     - Needed
     - Track
   * - Reset values, 1, 1, 0
     - -67.4
     - -67.5
     - 4
     - 8
   * - 1, 1, 1
     - -47.1
     - -53.1
     - 9
     - 9
   * - 1, 1, 0 for the first update, then 1, 1, 1
     - -67.6
     - -67.7
     - 4
     - 8
   * - 0, 1, 0 for the first update, then 1, 1, 1
     - -68.5
     - -68.2
     - 3
     - 8
   * - Reset values, 8-way mode
     - -73.1
     - -78.2
     - 4
     - 8

With a threshold of 64 the state reaches track after update 8, when every
case is already below -60 dBc. The earlier threshold of 256 skew LSB
(2e-3 Ts) would have allowed track while a case was still at -53 dBc.

Bandwidth-mismatch loop
=======================

``scripts/bweq_model.py`` adds first-order front ends, the bandwidth
equalizer and its estimator to the loop above. It takes the converter draws,
the oscillator, the skew estimator and the gain, offset and skew update from
``scripts/calibration_model.py``, runs the cascade of
``scripts/cascade_model.py``, and reads the filters from
``rtl/tic_filter_pkg.sv`` and ``rtl/tic_bweq_pkg.sv`` (see
"Bandwidth-equalizer filters" in ``doc/filters.rst``). Everything is in
floating point except the ``beta`` store and its update, which use the
formats below.

Converter
---------

Channel m has the front end ``1 / (1 + j w tau0 (1 + c) (1 + b_m))``, with
``tau0`` from the nominal corner (0.65 of the 16-way rate), a common deviation
c of the corner and the channel's mismatch ``b_m`` (positive is slower). The
tone is scaled by the common front end so that it stays at 0.89 of full
scale. Gains, offsets and skews are those of the loop model at their limits
(+-3 %, +-1 % of full scale, +-0.1 Ts).

The bandwidth patterns run over the active channels, with +-1 % at the
largest:

* single, +1 % on channel 7 (channel 6, the fourth active one, in 8-way mode)
* gradient, a ramp from -1 % on the first active channel to +1 % on the last
* alternating and split, as the skew patterns
* random, uniform and scaled so that the largest magnitude is 1 %

Each is paired with a skew pattern: single with alternating, gradient with
split, alternating with alternating and with period 4, split with split, and
random with the first random skew draw, six draws in all. The common corner
takes -20 %, 0 and +20 %.

A batch is one circular record of the N = 2^14 accumulated clocks. A tone on
an odd bin of the 16,384-point window makes a whole number of periods in the
record, so every filter runs circularly and the record stands for a steady
state. Each batch gets new thermal noise, and each window of a spur
measurement is a record of its own with the bank in force. Batch periods still
count 16,640 clocks, so seven updates come before the window that ends at
sample 131,072 per channel.

Band-limited noise is flat from 0.02 to 0.85 of the mode's Nyquist frequency
at 0.2 of full scale rms before the front end. We build it in the frequency
domain on the 16-way grid of the record, apply each channel's front end and
sampling instant as one factor per bin, fold the bins onto the channel's rate
and return with one inverse FFT of N points per channel. Each batch has its
own record, which is exact for the batch statistics because nothing is
accumulated across a guard. A batch of 16 channels then takes about 0.2 s
with the cascade, and a run of 2^23 samples per channel (504 batch periods)
about 2 minutes on one core.

Correction and estimator
------------------------

* gocorr forms ``G x + O + G beta F(x)`` per channel, with F of the mode.
* The cascade runs on that output, and its last step adds
  ``beta r FD(s1) - beta FL(r D1(x))``.
* The estimator taps the output. For each active channel it sums, over the
  batch, the product with the previous sample of the stream (channel 0 takes
  the last active channel of the previous clock), the power ``P_m`` and the
  slope product, the previous sample times the last step's ``D(s3)`` at the
  channel's sample.
* ``C'_m = C_m / ((P_m + P_(m-1)) / 2)`` is an interval. The positions are
  the cumulative sums of the intervals less the straight line through their
  end, with the mean over the active channels removed.
* The slope is ``tau0`` times the sum of the slope products over the sum of
  the powers. The position over the slope is the target ``T_m``, which is
  ``beta_m - b_m`` less its mean, in 17 fraction bits. A target of magnitude
  1 or more, or a zero slope, is a divider overflow and rejects the batch's
  bandwidth part.
* The update is ``beta_m = beta_m - rnd(T_m, s)`` with the step shift s of the
  schedule, then leakage ``beta_m = beta_m - rnd(beta_m - n, 12)``, then the
  clamp to +-2 % (2,621 LSB of 2^-17). The neutral value n is 0 in 16-way mode
  and the floor of the mean of the stored ``beta`` of the active channels in
  8-way mode, so leakage never moves the even channels' mean there.
* The step shift is 0 for the first two updates, 1 for the next four, then 2
  twice, 3 four times, 4 eight times, 5 16 times, 6 32 times and 7 from the
  69th update on. Each shift is held about as many updates as its step
  divides, which averages the noise of the targets like a running mean.
* ``beta`` moves only when the skew stage is automatic and an accepted skew
  update was in use for the whole batch, so the first ``beta`` update comes
  from batch 1, and seven bank updates by sample 131,072 include six of
  ``beta``.
* Gain and offset use the defaults of the loop model (mu 1/2, 1/2 and 1 for
  skew), but their statistics are taken at the skewcorr output (see "Gain
  tap" below).

Qualification, slew limits and disturbances are not modelled.

Gain tap
~~~~~~~~

With the gain and offset statistics at the gocorr output, where they are
today, the gain loop sees the skew images that F makes of the skewed stream,
which only the cross terms in skewcorr remove. The gain loop then settles on a
small error that cancels them in the channel power, the bandwidth loop settles
on a ``beta`` away from the mismatch to match, and in 16-way mode the
alternating +-1 % pattern with period-4 skews stays above -60 dBc after seven
updates (worst -58.3 dBc, table below). With both statistics taken at the
skewcorr output the same case reaches -70.1 dBc. The qualification statistics
keep their tap. The RTL therefore needs the gain and offset accumulators at
the output tap, beside the bandwidth sums, with the update path restated from
there.

Runs
----

``make bwmodel`` runs, with two worker processes:

* the detector check below, in both modes
* the tone sweep from reset: six draws by three corners by eight tones (0.05,
  0.15, 0.30, 0.45, 0.50, 0.60, 0.75 and 0.85 of Nyquist) in both modes, 288
  cases, then the same at the nominal corner with the bandwidth stage in
  bypass, 96 cases. The tone at half Nyquist sits on 0.502 of Nyquist, the
  nearest odd bin whose images stay 16 bins clear of it.
* four batches with the skew stage not automatic, in which ``beta`` must
  stay 0
* the noise runs, one per draw and mode with the corner taking -20 %, 0 and
  +20 % in turn, 12 runs of 504 batch periods

It fails when a tone case is at or above -60 dBc after seven updates, a loop
gain per unit mu is outside 0.5 to 1.5, ``beta`` moves without an automatic
skew stage, or a noise run is at or above -60 dBc on tones after the loop is
frozen. Per-case figures are in ``build/bwmodel``. ``make test`` runs the
short form (``--short``, check ``bw_loop_model``): the detector check at
three tones and for noise, and the tone sweep of three draws by three tones
at the +20 % corner in both modes, in about 50 s.
``scripts/bweq_model.py --gain-tap gocorr`` runs the tone sweep with the
gain tap of today's design, and ``--noise-only --final-shift N`` the noise
runs with a schedule that ends at shift N.
``scripts/bweq_model.py --open-loop`` prints the spur per draw with ``beta``
at the mismatch, with and without the cross terms.

Results
-------

The detector check corrects one batch (16 summed batches for noise) twice
with gain, offset and skew exactly inverted: with ``beta`` at the mismatch and
with ``beta`` moved by half the draw's own pattern. The change of the target
against the move is the loop gain per unit mu, and the target at the
mismatch is the detector's bias. Every gain is positive, so the sign holds
below, at and above half Nyquist. With the slope from ``D(s3)`` the gain
falls toward 0.85 of Nyquist roughly as ``1 / (1 + w^2 tau0^2)``, because F's
phase flattens above its corner while D measures a pure delay. At 0.05 of
Nyquist the slope is small and one batch's thermal noise moves the gain by
up to 0.2.

.. list-table:: Loop gain per unit mu, nominal corner (``make bwmodel``)
   :header-rows: 1

   * - Mode
     - Patterns
     - Tones 0.05 to 0.85 of Nyquist
     - At 0.85 of Nyquist
     - Noise
   * - 16-way
     - single, alternating
     - 0.56 to 1.02
     - 0.56
     - 0.81
   * - 16-way
     - gradient, split
     - 0.72 to 1.15
     - 0.72
     - 0.69
   * - 8-way
     - single, alternating
     - 0.83 to 1.18
     - 0.83
     - 0.95
   * - 8-way
     - gradient, split
     - 0.93 to 1.21
     - 0.93
     - 0.86

The bias at the mismatch is at most 0.15 % rms on tones, and 0.46 to 0.70 %
rms on noise over 16 batches, which is the estimate noise of that sum.

Tones from reset
~~~~~~~~~~~~~~~~

Every one of the 288 cases is below -60 dBc from the fifth bank update on
(the fourth update of ``beta``). The figures below are in the window ending
at sample 131,072 per channel, after seven updates.

.. list-table:: Worst spur in dBc after seven updates, by band (``make bwmodel``)
   :header-rows: 1

   * - Mode
     - Below half Nyquist
     - At half Nyquist
     - Above half Nyquist, to 0.85
     - Worst case
   * - 16-way
     - -73.7
     - -73.8
     - -67.9
     - split +-1 % with split skews, 0.85 of Nyquist, nominal corner
   * - 8-way
     - -76.4
     - -75.9
     - -74.9
     - alternating +-1 % with period-4 skews, 0.75 of Nyquist, +20 % corner

.. list-table:: Worst spur in dBc after seven updates, by draw, over tones (and corners)
   :header-rows: 1

   * - Bandwidth and skew patterns
     - 16-way
     - 16-way, bypass
     - 16-way, gain tap at gocorr
     - 8-way
     - 8-way, bypass
   * - single, alternating
     - -70.4
     - -66.9
     - -65.7
     - -75.6
     - -66.9
   * - gradient, split
     - -69.3
     - -56.3
     - -65.4
     - -76.5
     - -59.5
   * - alternating, alternating
     - -70.8
     - -46.4
     - -68.1
     - -75.1
     - -50.6
   * - alternating, period 4
     - -70.1
     - -45.8
     - -58.3
     - -74.9
     - -50.4
   * - split, split
     - -67.9
     - -50.5
     - -67.4
     - -76.7
     - -54.1
   * - random, random
     - -72.3
     - -58.3
     - -69.0
     - -75.9
     - -58.5

The corner moves the 16-way worst case only from -68.8 dBc (-20 %) and
-67.9 dBc (nominal) to -69.3 dBc (+20 %), and the 8-way one between -74.9 and
-75.8 dBc. With the bandwidth stage in bypass (nominal corner only) the worst
is -45.8 dBc in 16-way mode and -50.4 dBc in 8-way mode. With the gain tap at
gocorr (``--gain-tap gocorr``) six 16-way cases of the alternating pattern
with period-4 skews miss the target, the worst at -58.3 dBc, and the 8-way
worst is -65.3 dBc.

Noise
~~~~~

Each noise run starts from reset and runs 504 batch periods (8,386,560
samples per channel). Every 32 batches, and at the end, the spur of six
tones (0.15 to 0.85 of Nyquist) is measured with the ``beta`` in force and
gain, offset and skew exactly inverted, which shows the equalizer alone.
At the end ``beta`` is frozen and each tone runs seven updates of gain,
offset and skew from the noise run's store before the window is measured,
which is the target's figure. The estimate noise is the rms spread of the
targets of the last 126 batches, per channel and batch. The settling time is
the first check from which every later check of the equalizer alone is below
-60 dBc.

.. list-table:: Noise runs, 504 batch periods from reset (``make bwmodel``)
   :header-rows: 1

   * - Mode
     - Patterns, corner
     - Estimate noise per batch (% rms)
     - Beta error at the end (% rms)
     - Equalizer alone at the end (dBc)
     - Frozen, tones (dBc)
     - Settled (samples per channel)
   * - 16-way
     - single, alternating, -20 %
     - 2.92
     - 0.20
     - -64.2
     - -65.6
     - 3,194,880
   * - 16-way
     - gradient, split, 0
     - 2.98
     - 0.24
     - -62.5
     - -65.0
     - 1,064,960
   * - 16-way
     - alternating, alternating, +20 %
     - 3.09
     - 0.30
     - -61.5
     - -63.5
     - 8,386,560
   * - 16-way
     - alternating, period 4, -20 %
     - 2.97
     - 0.23
     - -60.8
     - -61.2
     - 2,129,920
   * - 16-way
     - split, split, 0
     - 3.07
     - 0.18
     - -65.3
     - -68.1
     - 4,792,320
   * - 16-way
     - random, random, +20 %
     - 3.09
     - 0.17
     - -67.8
     - -70.9
     - 1,597,440
   * - 8-way
     - single, alternating, -20 %
     - 4.20
     - 0.26
     - -65.4
     - -66.3
     - 3,194,880
   * - 8-way
     - gradient, split, 0
     - 3.94
     - 0.39
     - -63.8
     - -64.9
     - 3,194,880
   * - 8-way
     - alternating, alternating, +20 %
     - 3.98
     - 0.42
     - -65.8
     - -65.0
     - 1,064,960
   * - 8-way
     - alternating, period 4, -20 %
     - 4.14
     - 0.28
     - -65.5
     - -66.7
     - 1,597,440
   * - 8-way
     - split, split, 0
     - 4.30
     - 0.34
     - -65.4
     - -66.8
     - 532,480
   * - 8-way
     - random, random, +20 %
     - 4.37
     - 0.40
     - -64.7
     - -64.7
     - 1,597,440

Every run meets -60 dBc on tones after the loop is frozen, the worst at
-61.2 dBc (16-way, alternating with period-4 skews, -20 % corner). The
estimate noise of one default batch is 2.9 to 3.1 % rms in 16-way mode and
3.9 to 4.4 % rms in 8-way mode, three to four times the +-1 % to be removed.
The final step of 2^-7 leaves ``beta`` 0.17 to 0.42 % rms from the mismatch,
and the equalizer alone ends 0.8 to 7.8 dB under -60 dBc in 16-way mode and
moves with the jitter of ``beta``. In the alternating case with the +20 %
corner it crossed -60 dBc at checks as late as batch 480 (-59.2 dBc), so that
run counts as settled only at its end, although its frozen figure is
-63.5 dBc. The other runs settle between 0.5 and 4.8 million samples per
channel. The smallest margin on noise is 1.2 dB, so the noise target is met
with little to spare in 16-way mode.

With a final step of 2^-8, reached after 64 more updates at 2^-7
(``scripts/bweq_model.py --noise-only --final-shift 8``), ``beta`` ends 0.12
to 0.37 % rms from the mismatch and the worst frozen figure is -61.8 dBc, in
the same run. The worst case is therefore not set by the jitter of ``beta``
alone, and the reset schedule keeps 2^-7 for its faster tracking.
