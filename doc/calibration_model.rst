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
rms in 8-way mode.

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
