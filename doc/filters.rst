Skew-correction filters
=======================

The skew corrector inverts the Taylor series of ``x[n] = s(n + r_n)`` in three
fixed-point steps, following the differentiator-multiplier cascade of Tertinek
and Vogel ("Reconstruction of nonuniformly sampled bandlimited signals using a
differentiator-multiplier cascade", IEEE TCAS-I, 2008) as used in "Fully
Digital On-Chip Wideband Background Calibration for Channel Mismatches in
Time-Interleaved Time-Based ADCs" (IEEE Solid-State Circuits Letters, 2022,
Section III):

* ``s1 = x - r D1(x)``
* ``s2 = x - r D(s1) - (r^2/2) E2(x)``
* ``s3 = x - r D(s2) - (r^2/2) E2(s1) - (r^3/6) E3(x)``

The residue is of fourth order in ``r``. Most of the error budget falls on
the last stage's D, which enters at first order, so D has the full 61 taps.
D1 enters at second order and E2 and E3 at second and third order, so they
are short. The filter definitions, the fixed-point formats and the scaling of
E2 by 1/4 and E3 by 1/32 are those of the interface specification (section
"Skew correction").

Design
------

We design every filter by least squares against its ideal response over
0 to 0.9 of Nyquist, on a 4096-point frequency grid with uniform weight. The
band above 0.9 of Nyquist is left free. The targets are ``w`` for D1 and D,
``-w^2/4`` for E2 and ``-w^3/32`` for E3, with ``w`` in radians per sample.
Uniform weight is used because a response error ``e(w)`` turns into an image
spur of about ``|r| e(w)`` relative to the tone, whatever the tone frequency.

The coefficients are rounded to integers with 16 fraction bits. The centre
tap of E2 is then recomputed from the rounded outer taps so that E2 has
exactly zero gain at DC. Otherwise a residual offset would leave a small
skew-dependent offset after correction.

``scripts/design_filters.py`` writes ``rtl/tic_filter_pkg.sv``. With
``--check`` it regenerates the package in memory and fails when the
committed file differs. With ``--sweep`` it runs the length sweep below.

.. list-table:: Chosen filters
   :header-rows: 1

   * - Filter
     - Half length
     - Taps
     - Largest error to 0.9 Nyquist
     - Peak gain to Nyquist
   * - D1
     - 11
     - 23
     - 1.1e-1
     - 2.78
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

Every peak gain is below 4, so the 20-bit filter outputs (2 fraction bits)
cannot saturate for a full-scale sine at any frequency up to Nyquist.

Length sizing
-------------

D1, E2 and E3 were sized against the spur sweep rather than against their
response error, because the cascade's own fourth-order residue sets the
floor. Each filter is swept alone from half length 4 to 16 with the other two
at 16, using the float model below in 16-way mode. The chosen half length is
the shortest from which every longer one costs at most 0.5 dB on each
+-0.1 Ts figure and at most 1 dB on the +-0.15 Ts corner, compared with all
three at 16. The figures do not fall monotonically with length, because a
short filter's error can partly cancel the cascade residue.

.. list-table:: Worst spur in dBc against half length (float model, 16-way)
   :header-rows: 1

   * - Filter, half length
     - Alternating 0.1 Ts
     - Split 0.1 Ts
     - Random 0.1 Ts
     - Alternating 0.15 Ts
     - Split 0.15 Ts
     - Random 0.15 Ts
   * - all at 16
     - -71.5
     - -55.5
     - -70.5
     - -52.6
     - -45.9
     - -55.9
   * - D1 at 8
     - -73.8
     - -56.1
     - -70.8
     - -50.1
     - -46.9
     - -56.1
   * - D1 at 10
     - -71.2
     - -55.9
     - -71.1
     - -51.3
     - -46.6
     - -56.0
   * - D1 at 11
     - -71.2
     - -55.7
     - -71.1
     - -51.7
     - -46.5
     - -56.0
   * - E2 at 6
     - -72.4
     - -55.9
     - -70.7
     - -51.2
     - -46.0
     - -55.7
   * - E2 at 7
     - -72.7
     - -55.8
     - -70.6
     - -51.9
     - -46.0
     - -55.9
   * - E3 at 12
     - -70.5
     - -55.3
     - -70.4
     - -53.8
     - -45.8
     - -55.8
   * - E3 at 14
     - -71.3
     - -55.4
     - -70.5
     - -53.0
     - -45.8
     - -55.9
   * - chosen (11, 7, 14)
     - -71.6
     - -56.0
     - -71.2
     - -51.3
     - -46.6
     - -55.9

The 0.1 Ts columns cover tones up to 0.85 of Nyquist and the 0.15 Ts
columns a tone at 0.9 of Nyquist. The split column hardly moves with any
length, which shows that its level is set by the cascade and not by the
short filters.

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

The skew patterns are given in store units (fractions of the 16-way period):

* alternating, ``+a, -a, +a, ...``
* split, ``+a`` on the first half of the channels and ``-a`` on the second
* random, four draws uniform in ``[-1, 1]`` scaled so that the largest
  magnitude is ``a``

The tones are at 0.05, 0.15, 0.30, 0.45, 0.60, 0.70, 0.80 and 0.85 of
Nyquist for ``a = 0.1`` in both modes, and at 0.9 of Nyquist for
``a = 0.15`` in 16-way mode. In 8-way mode the patterns apply to the eight
channels in use, and the corrector sees ``r = (rs + 1) >>> 1`` in 8-way
periods, so a store value of 0.1 Ts is 0.05 of an 8-way period.

The model fails when any +-0.1 Ts figure up to 0.85 of Nyquist, float or
bit-accurate, is not below -60 dBc. It runs in about 6 s.

Results
-------

Measured with ``make spur``. The figures are the worst over the tones of the
band and, for random, over the four draws. "None" is the converter output
without correction.

.. list-table:: Worst interleaving spur in dBc
   :header-rows: 1

   * - Mode
     - Pattern
     - Skew (Ts)
     - Band (Nyquist)
     - None
     - Float
     - Bit-accurate
   * - 16-way
     - alternating
     - 0.10
     - 0 to 0.5
     - -16.9
     - -82.3
     - -82.0
   * - 16-way
     - alternating
     - 0.10
     - 0.5 to 0.85
     - -11.3
     - -71.6
     - -71.5
   * - 16-way
     - split
     - 0.10
     - 0 to 0.5
     - -20.8
     - -60.3
     - -60.3
   * - 16-way
     - split
     - 0.10
     - 0.5 to 0.85
     - -15.1
     - -56.0
     - -56.0
   * - 16-way
     - random
     - 0.10
     - 0 to 0.5
     - -26.4
     - -74.4
     - -74.3
   * - 16-way
     - random
     - 0.10
     - 0.5 to 0.85
     - -20.8
     - -71.2
     - -71.2
   * - 8-way
     - alternating
     - 0.10
     - 0 to 0.5
     - -23.0
     - -92.3
     - -92.3
   * - 8-way
     - alternating
     - 0.10
     - 0.5 to 0.85
     - -17.4
     - -93.5
     - -93.6
   * - 8-way
     - split
     - 0.10
     - 0 to 0.5
     - -26.7
     - -83.6
     - -83.6
   * - 8-way
     - split
     - 0.10
     - 0.5 to 0.85
     - -21.1
     - -78.3
     - -78.3
   * - 8-way
     - random
     - 0.10
     - 0 to 0.5
     - -27.5
     - -91.2
     - -91.3
   * - 8-way
     - random
     - 0.10
     - 0.5 to 0.85
     - -21.9
     - -88.0
     - -88.0
   * - 16-way
     - alternating
     - 0.15
     - 0.9
     - -6.9
     - -51.3
     - -51.4
   * - 16-way
     - split
     - 0.15
     - 0.9
     - -10.8
     - -46.6
     - -46.6
   * - 16-way
     - random
     - 0.15
     - 0.9
     - -16.6
     - -55.9
     - -55.9

The bit-accurate figures stay within 0.3 dB of the float figures, so the
fixed-point formats cost nothing visible at this level.

In 16-way mode the alternating and random patterns meet the -60 dBc
requirement at +-0.1 Ts up to 0.85 of Nyquist with about 11 dB of margin.
The split pattern does not. Its worst spur is -56.0 dBc (at 0.8 of
Nyquist), and at 0.45 of Nyquist it is only 0.3 dB below the limit, so
``make spur`` fails. This residue belongs to the three-step cascade and not
to the filter lengths (see the split column of the sizing table). In the
float model it grows as the fourth power of the skew, by about 24 dB from
0.05 to 0.1 Ts and again from 0.1 to 0.2 Ts.

At the +-0.15 Ts corner at 0.9 of Nyquist the worst spur is -51.3 dBc for
alternating skew, -55.9 dBc for the random draws and -46.6 dBc for the split
pattern. None of them reaches -60 dBc.
