Skew-correction filters
=======================

The skew corrector inverts the Taylor series of ``x[n] = s(n + r_n)`` with a
differentiator-multiplier cascade ("Reconstruction of nonuniformly sampled
bandlimited signals using a differentiator-multiplier cascade", IEEE TCAS-I,
2008), as used in "Fully Digital On-Chip Wideband Background Calibration for
Channel Mismatches in Time-Interleaved Time-Based ADCs" (IEEE Solid-State
Circuits Letters, 2022, Section III). We use four steps, and every filter of
a step reads the previous step's output:

* ``s1 = x - r D1(x)``
* ``s2 = x - r D2(s1) - (r^2/2) E2(s1)``
* ``s3 = x - r D3(s2) - (r^2/2) E2(s2)``
* ``y = x - r D(s3) - (r^2/2) E2(s3) - (r^3/6) E3(s3)``

D1, D2, D3 and D approximate the first derivative, E2 the second and E3 the
third. An error in the differentiator of step k reaches the output at order
``r^(5-k)``, because each later step multiplies it by about ``-r D`` once
more. D therefore has the full 61 taps, and D3, D2 and D1 get shorter in that
order. The fixed-point formats, the rounding and the scaling of E2 by 1/4 and
E3 by 1/32 are those of the interface specification (section "Skew
correction"). The bank supplies ``q = 2 r^2`` and ``c = 16 r^3 / 3`` to match
that scaling (section "Building a bank").

Why four steps
--------------

The previous cascade had three steps (``s1 = x - r D1(x)``,
``s2 = x - r D(s1) - (r^2/2) E2(x)``,
``y = x - r D(s2) - (r^2/2) E2(s1) - (r^3/6) E3(x)``, D1 with 23 taps). Both
forms leave a residue of fourth order in ``r``, but its size depends on the
skew pattern, because ``r`` changes from sample to sample and does not
commute with the filters. With the three-step form the split pattern (0 to 7
at +0.1 Ts, 8 to 15 at -0.1 Ts) leaves -56.0 dBc, and the period-4 and
period-8 patterns are slightly worse. None of the filter lengths moves this
figure, so the requirement of -60 dBc at +-0.1 Ts up to 0.85 of Nyquist
cannot be met by that form.

We compared cascades in float and bit-accurate models over 12 skew pattern
groups (including 32 random draws for the chosen form) in 16-way mode. The
figures are the worst over tones up to 0.85 of Nyquist at +-0.1 Ts, and the
corner is +-0.15 Ts at 0.9 of Nyquist. "Products" counts the skew multiplies
per sample.

.. list-table:: Cascade comparison, worst spur in dBc (16-way)
   :header-rows: 1

   * - Cascade
     - Products
     - Split
     - Period 4
     - Period 8
     - Worst pattern
     - Corner
   * - Three steps (D1 half 11, D, D)
     - 6
     - -56.0
     - -54.5
     - -54.8
     - -54.5
     - -40.2
   * - Four steps, D in steps 2 to 4
     - 9
     - -68.4
     - -67.8
     - -67.7
     - -67.7
     - -49.6
   * - Four steps, D1 to D3 half 8, 12, 16
     - 8
     - -67.5
     - -68.4
     - -69.6
     - -67.5
     - -53.6
   * - As above, E3 also in step 3
     - 9
     - -74.2
     - -77.6
     - -77.5
     - -74.2
     - -53.1

We chose the third form. It meets the requirement with 7 dB of margin using
two more products than the three-step form and 66 taps of look-ahead, 5 fewer
than before. Adding E3 to step 3 buys another 7 dB at +-0.1 Ts for one more
product and does nothing for the corner.

Design
------

Every filter is designed by least squares against its ideal response over 0
to 0.9 of Nyquist, on a 4096-point frequency grid with uniform weight. The
band above 0.9 of Nyquist is left free. The targets are ``w`` for D1, D2, D3
and D, ``-w^2/4`` for E2 and ``-w^3/32`` for E3, with ``w`` in radians per
sample. Uniform weight is used because a response error ``e(w)`` turns into
an image spur of about ``|r| e(w)`` relative to the tone, whatever the tone
frequency.

The coefficients are rounded to integers with 16 fraction bits. The centre
tap of E2 is then recomputed from the rounded outer taps so that E2 has
exactly zero gain at DC. Otherwise a residual offset would leave a small
skew-dependent offset after correction.

``scripts/design_filters.py`` writes ``rtl/tic_filter_pkg.sv`` and fails
when any peak gain up to Nyquist is 4 or more. With ``--check`` it
regenerates the package in memory and fails when the committed file differs.
With ``--sweep`` it runs the E2 and E3 length sweep below.

.. list-table:: Filters
   :header-rows: 1

   * - Filter
     - Half length
     - Taps
     - Largest error to 0.9 Nyquist
     - Peak gain to Nyquist
   * - D1
     - 8
     - 17
     - 2.9e-1
     - 2.77
   * - D2
     - 12
     - 25
     - 8.3e-2
     - 2.78
   * - D3
     - 16
     - 33
     - 2.3e-2
     - 2.81
   * - D
     - 30
     - 61
     - 2.9e-4
     - 2.87
   * - E2
     - 7
     - 15
     - 1.2e-2
     - 2.19
   * - E3
     - 14
     - 29
     - 1.4e-2
     - 0.70

The largest peak gain is 2.87 (D), below the limit of 4 set by the 20-bit
filter output with 2 fraction bits, so no filter output saturates for a
full-scale sine at any frequency up to Nyquist.

Length sizing
-------------

The half lengths 8, 12 and 16 of D1 to D3 come from the cascade comparison.
Shorter filters (6, 10, 14) gave the same +-0.1 Ts figure within 0.2 dB but
lost 3 dB at the corner, both designed over 0.85 of Nyquist. Designing over
0.9 rather than 0.85 of Nyquist moved the worst +-0.1 Ts figure from -68.2
to -67.5 dBc and the corner from -46.3 to -53.6 dBc, so 0.9 is used for
every filter.

E2 and E3 keep the half lengths 7 and 14 of the three-step design. The sweep
(``--sweep``) varies each from 4 to 16 with the other at 16, using the float
model in 16-way mode. Its rule takes the shortest length from which every
longer one costs at most 0.5 dB on each +-0.1 Ts pattern figure and 1 dB on
each corner figure, against both at 16.

.. list-table:: Worst spur in dBc against E2 and E3 half length (float, 16-way)
   :header-rows: 1

   * - Half lengths
     - Worst at 0.1 Ts
     - Alternating corner
     - Worst corner
   * - both 16
     - -67.3
     - -62.5
     - -53.4
   * - E2 at 4
     - -67.2
     - -54.0
     - -53.8
   * - E2 at 7
     - -67.3
     - -60.2
     - -53.6
   * - E2 at 10
     - -67.3
     - -61.7
     - -53.5
   * - E3 at 8
     - -67.3
     - -63.1
     - -53.2
   * - E3 at 12
     - -67.3
     - -67.3
     - -53.4
   * - E3 at 14
     - -67.3
     - -63.9
     - -53.4
   * - E2 at 10, E3 at 12
     - -67.3
     - -66.0
     - -53.5

The rule picks E2 at 10 and E3 at 12, and the only figure behind that choice
is the alternating corner. The worst +-0.1 Ts figure is -67.2 or -67.3 dBc
at every length in the table, and the worst corner figure (split pattern)
stays between -53.2 and -53.8 dBc, so we keep 7 and 14. E2 is used in three
steps, so each extra tap costs three times.

Spur model
----------

``scripts/cascade_model.py`` reads the integer coefficients from the
package and runs the cascade twice on the same converter output:

* in floating point, with exact ``r``, ``q = 2 r^2`` and ``c = 16 r^3 / 3``
* bit-accurately, with the bank arithmetic and every rounding and saturation
  of the interface specification (sections "Building a bank" and "Skew
  correction")

The converter is a 12-bit quantizer with ``x = (code - 2048) * 16`` and
gain and offset stages bypassed. The tone is a sine at 0.89 of full scale
(about -1 dBFS) with a random phase, and Gaussian thermal noise of 0.5 LSB
rms (12-bit LSB) is added before quantization. Every tone falls on an odd
FFT bin, at least 16 bins away from its own images, so the record of
16384 samples holds a whole number of periods. The filters then run
circularly and the record behaves as one period of a steady state.

The spectrum uses a four-term Blackman-Harris window. A coherent tone then
occupies exactly seven bins, so the tone and every spur are measured as the
power in seven bins. The interleaving spurs are the offset spurs at
``k fs/M`` and the image spurs at ``k fs/M +- fin`` for ``k = 1 .. M-1``,
folded into the first Nyquist zone, where ``M`` is 16 or 8 channels. Each
figure is the largest of them in dBc. The noise floor of this measurement is
near -95 dBc.

The skew patterns are given in store units (fractions of the 16-way period),
with amplitude ``a``:

* alternating, ``+a, -a, +a, ...``
* split, ``+a`` on the first half of the channels and ``-a`` on the second
* period 4, ``+a, +a, -a, -a, ...``
* period 8, ``+a`` on four channels and ``-a`` on the next four (16-way only,
  because in 8-way mode it is the split pattern)
* random, eight draws uniform in ``[-1, 1]`` scaled so that the largest
  magnitude is ``a``

For ``a = 0.1`` the tones are at 0.05, 0.15, 0.30, 0.45, 0.60, 0.65, 0.70,
0.75, 0.775, 0.80, 0.825 and 0.85 of Nyquist. For ``a = 0.15`` a single tone
is placed at 0.9 of Nyquist. Both modes are run. In 8-way mode the patterns
apply to the eight channels in use, and the corrector sees
``r = (rs + 1) >>> 1`` in 8-way periods, so a store value of 0.1 Ts is 0.05
of an 8-way period.

The model fails when any +-0.1 Ts figure up to 0.85 of Nyquist, float or
bit-accurate, is not below -60 dBc. The corner figures are printed only. It
runs in about 13 s.

Results
-------

``make spur`` runs ``scripts/cascade_model.py``. The figures are the worst
over the tones of each band and, for random, over the eight draws. "None" is
the converter output without correction, worst over both bands.

.. list-table:: Worst interleaving spur in dBc at +-0.1 Ts
   :header-rows: 1

   * - Mode
     - Pattern
     - None
     - Float, 0 to 0.5
     - Fixed, 0 to 0.5
     - Float, 0.5 to 0.85
     - Fixed, 0.5 to 0.85
   * - 16-way
     - alternating
     - -11.3
     - -83.1
     - -82.9
     - -75.9
     - -75.6
   * - 16-way
     - split
     - -15.1
     - -83.7
     - -83.5
     - -67.3
     - -67.3
   * - 16-way
     - period 4
     - -14.3
     - -82.3
     - -82.4
     - -68.2
     - -68.2
   * - 16-way
     - period 8
     - -15.0
     - -81.3
     - -81.3
     - -69.5
     - -69.5
   * - 16-way
     - random
     - -20.8
     - -90.7
     - -90.5
     - -79.7
     - -79.7
   * - 8-way
     - alternating
     - -17.4
     - -93.8
     - -93.8
     - -93.2
     - -93.1
   * - 8-way
     - split
     - -21.1
     - -93.6
     - -93.5
     - -88.1
     - -88.2
   * - 8-way
     - period 4
     - -20.4
     - -94.9
     - -94.8
     - -88.4
     - -88.4
   * - 8-way
     - random
     - -22.7
     - -92.3
     - -92.1
     - -91.1
     - -91.0

The worst figure is -67.3 dBc (16-way split, above 0.5 of Nyquist), 7.3 dB
below the -60 dBc requirement, and ``make spur`` passes. The bit-accurate
figures stay within 0.3 dB of the float figures, so the fixed-point formats
cost nothing visible at this level.

.. list-table:: Worst interleaving spur in dBc at +-0.15 Ts, 0.9 of Nyquist
   :header-rows: 1

   * - Mode
     - Pattern
     - None
     - Float
     - Fixed
   * - 16-way
     - alternating
     - -6.9
     - -61.2
     - -61.3
   * - 16-way
     - split
     - -10.8
     - -53.5
     - -53.5
   * - 16-way
     - period 4
     - -9.9
     - -63.1
     - -63.1
   * - 16-way
     - period 8
     - -10.6
     - -55.1
     - -55.2
   * - 16-way
     - random
     - -16.6
     - -66.3
     - -66.4
   * - 8-way
     - alternating
     - -13.3
     - -84.5
     - -84.6
   * - 8-way
     - split
     - -17.0
     - -78.8
     - -78.8
   * - 8-way
     - period 4
     - -16.3
     - -83.6
     - -83.7
   * - 8-way
     - random
     - -20.3
     - -85.9
     - -85.5

At the +-0.15 Ts corner the 16-way split pattern reaches -53.5 dBc and the
period-8 pattern -55.2 dBc, so the corner does not meet -60 dBc for these
patterns. Alternating, period-4 and random skew stay below -60 dBc, and
8-way mode stays below -78 dBc. The requirement's target covers +-0.1 Ts,
so the corner is reported and not checked.

Bandwidth-equalizer filters
===========================

Each sub-ADC's front end is a first-order lowpass with the time constant
``tau_m = tau0 (1 + b_m)``. Relative to the nominal channel, channel m has the
error ``1 - b_m F(w)`` to first order, with

``F(w) = j w tau0 / (1 + j w tau0)``

The nominal corner is 1.3 times the 16-way Nyquist frequency (4.99 GHz), which
is 0.65 of the sample rate in 16-way mode and 1.3 of the 3.84 GS/s rate in
8-way mode, so ``tau0`` is 0.2449 samples in 16-way mode and 0.1224 samples in
8-way mode. Each mode has its own F. The equalizer adds ``beta' F(x)`` to the
gain and offset sum, with ``beta' = G beta``, on the gocorr input.

F acts on the interleaved stream, whose samples carry each channel's skew, so
the branch leaves the residue ``beta (r F(D(x)) - F(r D1(x)))`` to first order
in ``r``. The last step of the cascade adds two cross terms that cancel it:

* ``beta r FD(s1)``, with FD a fixed filter approximating F after an ideal
  differentiator, ``j w F(w)``
* ``-beta FL(r D1(x))``, with FL approximating F, on the product line of the
  pre-stage

FD reads the pre-stage output ``s1`` rather than ``x``. On ``x`` the cross
term picks up the skew once more and leaves its own error of order
``b r^2``. For the alternating +-1 % pattern with period-4 skews, FD on ``x``
leaves -63.2 dBc and FD on ``s1`` -65.3 dBc (table below). ``s1`` is held by
the cascade's window anyway, so this costs nothing.

``scripts/bweq_model.py --open-loop`` measures what each part removes, with
the package filters, gain and offset neutral, exact skew in float and
``beta`` either 0 or equal to the mismatch, over the tones and draws of the
loop model (see "Bandwidth-mismatch loop" in ``doc/calibration_model.rst``) at
the nominal corner. Each figure is the worst over the eight tones.

.. list-table:: Open-loop worst spur in dBc, nominal corner
   :header-rows: 1

   * - Mode
     - Bandwidth and skew patterns
     - Beta 0
     - Beta = b, no cross terms
     - Cross terms, FD on x
     - Cross terms, FD on s1
   * - 16-way
     - single, alternating
     - -66.8
     - -75.3
     - -74.8
     - -74.9
   * - 16-way
     - gradient, split
     - -53.0
     - -68.5
     - -67.7
     - -69.3
   * - 16-way
     - alternating, alternating
     - -44.9
     - -66.2
     - -65.1
     - -65.0
   * - 16-way
     - alternating, period 4
     - -45.2
     - -56.0
     - -63.2
     - -65.3
   * - 16-way
     - split, split
     - -48.4
     - -61.5
     - -67.0
     - -67.1
   * - 16-way
     - random, random
     - -55.1
     - -70.9
     - -81.8
     - -80.7
   * - 8-way
     - alternating, period 4
     - -50.2
     - -65.9
     - -79.7
     - -81.7
   * - 8-way
     - split, split
     - -53.7
     - -73.7
     - -80.7
     - -82.7

The other 8-way draws are below -77 dBc with the cross terms. When the
alternating patterns of bandwidth and skew coincide, the first-order residue
is small (-66.2 dBc without the cross terms), and the cross terms then cost
about 1 dB through their own second-order terms. At a common corner 20 % off
nominal, ``beta = b`` is no longer the best setting, and the worst open-loop
figure in 16-way mode is -61.7 dBc at -20 % and -57.3 dBc at +20 %. The loop
does better, because it finds its own ``beta`` and the gain loop takes up the
remaining magnitude error at the tone (see the loop results).

Design
------

The three filters have the general form

``F(u)[n] = f[0] u[n] + sum_{k=1..H} fe[k] (u[n+k] + u[n-k]) + sum_{k=1..H} fo[k] (u[n+k] - u[n-k])``

The even taps fit the real part of the target and the odd taps its imaginary
part. A response error ``e(w)`` leaves an image spur of about ``b |e(w)|`` at
a tone of frequency w, so each part is fitted for the smallest largest error
over 0 to 0.85 of Nyquist, the highest tone of the requirement, by least
squares with Lawson's reweighting (100 passes). Above 0.85 of Nyquist the
response is free. A least-squares fit over 0 to 0.9 of Nyquist, as for the
cascade's filters, would leave a largest error up to 0.85 of Nyquist of
2.0e-2 for F at 15 taps in 16-way mode, against 6.8e-3 for the minimax fit
(``--sweep`` prints both).

The taps are rounded to integers with 16 fraction bits, as the cascade's. The
centre tap is then recomputed from the rounded outer even taps, so that the
taps of every filter sum to exactly zero. F therefore has no gain at DC and
an offset never enters the correction. The signed-digit counts in the table
below are those of the non-adjacent form, which the cascade's shift-and-add
trees use.

``scripts/design_bweq.py`` writes ``rtl/tic_bweq_pkg.sv`` and fails when the
taps of a filter do not sum to zero or a peak gain up to Nyquist is 4 or more.
With ``--check`` it regenerates the package in memory and fails when the
committed file differs (``make test``, check ``bweq_package``). With
``--sweep`` it runs the length sweep below. ``make filters`` regenerates both
filter packages. The package is not yet in the RTL file list.

.. list-table:: Bandwidth-equalizer filters
   :header-rows: 1

   * - Mode
     - Filter
     - Taps
     - Largest error to 0.85 Nyquist
     - Largest error to 0.9 Nyquist
     - Peak gain to Nyquist
     - Signed digits
   * - 16-way
     - F
     - 15
     - 6.8e-3
     - 8.6e-2
     - 0.543
     - 65
   * - 16-way
     - FD
     - 7
     - 1.5e-1
     - 4.3e-1
     - 1.387
     - 35
   * - 16-way
     - FL
     - 17
     - 4.0e-3
     - 7.3e-2
     - 0.544
     - 69
   * - 8-way
     - F
     - 15
     - 4.7e-3
     - 5.9e-2
     - 0.307
     - 60
   * - 8-way
     - FD
     - 7
     - 5.3e-2
     - 1.5e-1
     - 0.888
     - 37
   * - 8-way
     - FL
     - 17
     - 2.8e-3
     - 5.1e-2
     - 0.308
     - 63

F reaches 7 samples on the gocorr input. FD reads ``s1`` within 3 samples of
the output sample and FL reads the product line within 8 samples, which
reaches ``x`` within 16 samples. Both stay inside the cascade's reach of 66
samples, so the cross terms add no look-ahead.

Length sizing
-------------

The lengths come from an open-loop float model (``open_loop_figures`` in
``scripts/bweq_model.py``): gain and offset neutral, exact skew in float,
``beta`` equal to the true mismatch, nominal corner, the six draws of the loop
model (below) and its eight tones from 0.05 to 0.85 of Nyquist, in both
modes, 96 cases. Each filter is swept with the other two at their longest
(F at 7, FD and FL at 12). A length fits when no case is more than 0.5 dB
above its figure with all three at their longest, unless the case stays below
-75 dBc. The chosen length is the shortest from which every longer one fits.

We judge the filters together rather than each against its exact response.
F acts on the skew images of the stream at any frequency up to Nyquist, where
FL removes them again, so above the fitted band their errors cancel when the
two match, and not when one of them is compared with an exact response.

.. list-table:: Length sweep, worst spur of the 96 cases in dBc (exact filters -66.0, all at their longest -65.0)
   :header-rows: 1

   * - Filter and half length
     - Worst
     - Largest loss of a case above -75 dBc (dB)
     - Fits
   * - F, 5
     - -63.2
     - 18.1
     - no
   * - F, 6
     - -64.4
     - 1.1
     - no
   * - F, 7
     - -65.0
     - 0.0
     - yes
   * - FD, 1
     - -65.0
     - 16.5
     - no
   * - FD, 2
     - -65.0
     - 8.8
     - no
   * - FD, 3
     - -65.0
     - 0.4
     - yes
   * - FL, 3
     - -65.1
     - 2.4
     - no
   * - FL, 5
     - -65.1
     - 1.1
     - no
   * - FL, 7
     - -65.1
     - 0.6
     - no
   * - FL, 8
     - -65.0
     - 0.4
     - yes

F needs its full 15 taps. FD fits from 7 taps, and FL from 17. FL taken
equal to F (the same 15 taps, no constants of its own) loses 0.6 dB on one
case, just over the budget. With the chosen lengths the worst case is
-65.0 dBc (16-way, alternating +-1 % with alternating skews, 0.85 of Nyquist),
1 dB above exact filters. Exact filters leave -66.0 dBc there because the
cross terms are of first order and leave terms of order ``b r^2``.
