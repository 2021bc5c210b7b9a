Bracket-TIADC interface specification
=====================================

Bracket-TIADC takes 16 sub-ADC codes and 16 oscillator phase words every
480 MHz clock, corrects gain, offset and sampling skew, and sends one
256-bit AXI4-Stream beat of 16 corrected samples. This note gives what is
seen at the ports and registers, with every number and rounding point that a
bit-accurate model needs. The unit structure is in ``doc/units.rst``.

Ports
-----

There is one clock. APB runs on ``clk_i``, so the only asynchronous input
besides the resets is ``ext_interf_i``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Use
   * - ``clk_i``
     - in
     - 1
     - 480 MHz core clock, also the APB clock
   * - ``rst_ni``
     - in
     - 1
     - core reset, active low
   * - ``presetn_i``
     - in
     - 1
     - register file reset, active low
   * - ``test_mode_i``
     - in
     - 1
     - forces the estimator clock gate open, synchronous to ``clk_i``, may
       change in any clock
   * - ``adc_valid_i``
     - in
     - 1
     - converter data valid
   * - ``adc_code_i``
     - in
     - 16 x 12
     - sub-ADC codes, offset binary, channel m in bits 12m+11:12m
   * - ``adc_ovr_i``
     - in
     - 16
     - overrange flag per channel
   * - ``osc_phase_i``
     - in
     - 16 x 16
     - oscillator phase at each sub-ADC start edge, channel m in bits 16m+15:16m
   * - ``ext_interf_i``
     - in
     - 1
     - external interference flag, asynchronous
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - beat valid
   * - ``m_axis_tdata_o``
     - out
     - 256
     - 16 corrected samples, sample 0 oldest, in bits 15:0
   * - ``m_axis_tuser_o``
     - out
     - 24
     - qualified flag per sample (15:0), coefficient epoch (23:16)
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``pwdata_i``, ``prdata_o``
     - in, out
     - 32
     - APB4 data
   * - ``pstrb_i``
     - in
     - 4
     - byte write strobes
   * - ``pprot_i``
     - in
     - 3
     - accepted and ignored
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1
     - APB4 response
   * - ``irq_o``
     - out
     - 1
     - interrupt, active high, level

The stream has no TREADY. ``m_axis_tdata_o`` and ``m_axis_tuser_o`` carry
no meaning while ``m_axis_tvalid_o`` is low.

Sample stream
-------------

Channel m of the converter samples at 16-way sample index ``16 t + m`` in
input clock t. In 16-way mode every input clock forms one beat, and lane j of
the beat holds channel j. In 8-way mode only the even channels run, at sample
index ``8 t + j`` for channel ``2 j``. Two input clocks form one beat: the
first clock of the pair fills lanes 0 to 7 and the second fills lanes 8 to 15,
so lane j and lane j + 8 come from channel ``2 (j mod 8)``. The odd channels'
codes, flags and phases are ignored in 8-way mode. The pairing restarts with
the first clock after a reset or a mode change.

Conversion
~~~~~~~~~~

Every code is converted to a 16-bit two's complement sample
``x = (code - 2048) * 16``. When ``adc_valid_i`` is low the clock still
forms its samples, with value zero and the invalid flag set. A sample is
marked clipped when its overrange flag is set or its code is 0 or 4095, and
only when ``adc_valid_i`` is high. ``ext_interf_i`` passes a two-flop
synchronizer. A level high at clock edge t marks every sample captured at edge
t + 2 as interfered. A level that changes near edge t is taken at edge t or
t + 1, so a flag must stay high for at least two clocks to be seen. The
synchronizer is reset with the core, so after a core reset the samples of
input clocks r + 3 and r + 4 (r as in "Resets") are never marked as
interfered. Beats that carry no data (drain) are called bubbles. A
bubble's samples are zero, and beat slots before the first one after a core
reset count as bubbles. A sample of a clock with ``adc_valid_i`` low is not a
bubble. It enters gain and offset correction as zero, like any sample.

Gain and offset
~~~~~~~~~~~~~~~

Each lane uses the gain ``G`` (18-bit signed, 16 fraction bits) and offset
``O`` (20-bit signed, 4 fraction bits of an output LSB) of the bank stamped
on its beat:

``g = sat16((x * G + O * 2^12 + 2^15) >>> 16)``

where ``>>>`` is an arithmetic shift and ``sat16`` saturates to the signed
16-bit range. ``G = 65536`` and ``O = 0`` pass ``x`` through exactly.

Skew correction
~~~~~~~~~~~~~~~

Channel m samples at ``(n + r_m) Ts``, so a positive skew is late.
Samples are numbered in stream order, ``n = 16 b + j`` for lane j of beat b,
where beats (including bubbles) are counted in beat slots. Sample n uses
``r``, ``q`` and ``c`` (18-bit signed, 17 fraction bits of Ts) from lane j of
the bank stamped on beat b. With ``u`` the input of a filter, the
differentiators ``D1``, ``D2``, ``D3`` and ``D`` have the form

``Dk(u)[n] = sum_{k=1..H} d[k] (u[n+k] - u[n-k])``

with half lengths 8, 12, 16 and 30, and the derivative branches are

* ``E2(u)[n] = e2[0] u[n] + sum_{k=1..H2} e2[k] (u[n+k] + u[n-k])``
* ``E3(u)[n] = sum_{k=1..H3} e3[k] (u[n+k] - u[n-k])``

with the integer coefficients and half lengths of ``rtl/tic_filter_pkg.sv``
(``COEF_FRAC = 16`` fraction bits, E2 scaled by 1/4 and E3 by 1/32, every
half length at most 16 except D's 30). A filter's sum is kept exact, then
rounded to the filter output format of 20 bits with 2 fraction bits:

``F = sat20((sum + 2^(s-1)) >>> s)`` with ``s = 14`` on ``x`` and ``s = 16``
on ``s1``, ``s2`` or ``s3``.

The cascade has four fixed-point steps. Every filter of a step reads the
previous step's output, and the last step alone carries the 61-tap D:

* ``a1 = x * 2^19 - r * D1(x)``, ``s1 = sat19((a1 + 2^16) >>> 17)``
* ``a2 = x * 2^19 - r * D2(s1) - q * E2(s1)``, ``s2 = sat19((a2 + 2^16) >>> 17)``
* ``a3 = x * 2^19 - r * D3(s2) - q * E2(s2)``, ``s3 = sat19((a3 + 2^16) >>> 17)``
* ``a4 = x * 2^19 - r * D(s3) - q * E2(s3) - c * E3(s3)``,
  ``y = sat16((a4 + 2^18) >>> 19)``

The sums ``a`` are exact, with 19 product fraction bits. ``x`` here is the
gain and offset output ``g``, ``s1`` to ``s3`` have 2 fraction bits, and the
filter names stand for their rounded outputs ``F``. In a bubble ``x`` and
``s1`` to ``s3`` are zero. Every saturation of ``y`` in a valid beat is
counted by ``CNT_SAT``. With ``r = q = c = 0`` the output equals ``g``
exactly.

Qualification flag
~~~~~~~~~~~~~~~~~~

Bit j of ``m_axis_tuser_o[15:0]`` is set when the beat's coefficients are fit
for use and no beat within six beat slots before or after it, itself
included, is a bubble or carries a clip, invalid or interference flag or an
impulse on any sample. A sample is an impulse when ``QUAL_IMPULSE.THRESH`` is
not 0 and the sample differs from its predecessor in its channel by more than
twice ``THRESH`` (see "Sample flags" in ``doc/calibration.rst``).
Coefficients are fit when the calibration state is track, or when
calibration is disabled, all three stages are in override and no commit is
pending. A beat takes the fitness of clock c + 3 of its input clock c (in
8-way mode the second clock of its pair), the clock in which it takes its
bank. The flag is the same for the 16 samples of a beat.

Latency
~~~~~~~

The latency is 53 clocks in both modes and after either reset. The inputs
present in clock cycle c (sampled at the rising edge that ends it) leave as
the output beat present in cycle c + 53. In 8-way mode c is the cycle of the
second clock of the pair, and ``m_axis_tvalid_o`` is high every other clock.
A unit's latency in ``tic_pkg`` counts the same way, so it equals its number
of registers in series, and the top-level latency is the sum over ingest,
gocorr and skewcorr.

Coefficients
------------

The core keeps a store of gain, offset and skew for each of the 16 physical
channels, and two lane banks, A and B. One bank is active. Skew in the store
is a fraction of the 16-way sample period.

Building a bank
~~~~~~~~~~~~~~~

A bank is built from the store for the applied mode and bounds. For lane l
with channel ``m = l`` (16-way) or ``m = 2 (l mod 8)`` (8-way):

* ``G = clamp(gain[m], GAIN_MIN, GAIN_MAX)``, or 65536 when the gain stage is
  bypassed
* ``O = clamp(offset[m], OFFSET_MIN, OFFSET_MAX)``, or 0 when bypassed
* ``rs = clamp(skew[m], SKEW_MIN, SKEW_MAX)``, or 0 when bypassed
* ``r = rs`` in 16-way mode and ``r = (rs + 1) >>> 1`` in 8-way mode
* ``q = sat18((r * r + 2^15) >>> 16)``, which is ``2 r^2``
* ``c = sat18((r * q * 87381 + 2^31) >>> 32)``, which is ``16 r^3 / 3``

``q`` and ``c`` carry the factors 4 and 32 by which the stored E2 and E3
coefficients are scaled down, so the cascade applies ``r^2 / 2`` and
``r^3 / 6`` to the true derivatives while the filter outputs stay within
their 20-bit format for full-scale signals up to Nyquist.

A swap makes the built bank active from the next beat and adds one to the 8-bit
epoch, which wraps. With t the swap clock, the first clock in which ``STATUS``
shows the new epoch, output beats from clock t + 50 on carry the new epoch and
those before it the old one. The epoch of the bank that corrected a beat is in
``m_axis_tuser_o[23:16]``. Every sample of a beat is corrected by one bank.
After a core reset both banks are neutral, bank A is active and the epoch is 0.

Store updates
~~~~~~~~~~~~~

Every value enters the store through the bound clamp. Automatic updates (from
the calibration loop) also pass the slew limit, which keeps the change of each
value within ``SLEW_*`` of the present value. On every commit the store values
of stages in override are loaded from ``OVR_*``, and every store value is
clamped to the new bounds, so the store always equals what the banks use. Any
change of the applied bounds re-clamps the store in the clock after it, so
``LIVE_*`` never reads a value outside the applied bounds from that clock on.
This holds for a commit that changes the mode as well, whose override load
waits for the mode switch in the drain (see "Mode drain" below). The store can
be read at ``LIVE_*``.

Commits
~~~~~~~

The register file holds the requested settings. The core applies mode,
calibration enable, stage controls, bounds, slew limits and the rollback enable
only at a commit, which a write of 1 to ``COMMIT.APPLY`` requests.
``STATUS.COMMIT_PENDING`` is set from the clock after the write until the swap
of that commit. A ``STATUS`` read whose setup clock is the swap clock already
shows the new epoch and active bank with ``COMMIT_PENDING`` still set, and
reads from the next setup clock on show it clear. At the commit point the core
takes the requested settings and the ``OVR_*`` values as they are in that
clock, loads the store, builds the shadow bank and swaps. When calibration is
enabled the commit point is the first beat of the next batch's guard, so the
swap lands before its first accumulated beat. When calibration is disabled, or
while qualification holds the framer off so that no guard comes, the commit
point follows the write as given below, and the swap comes within 128 clocks of
the write or of the swap or drain end that the commit waits for. A rollback
that an abort requests counts from the abort, and a request written before
the hold counts from the abort that raised the hold. The bound applies to
each commit of a chain on its own, so a chain of commits can last longer than
128 clocks. Every commit ends in exactly one swap, raises
``IRQ_STATUS.COMMIT_DONE`` and counts in ``CNT_SWAP``.

Without a guard, the commit point of a ``COMMIT.APPLY`` or ``COMMIT.ROLLBACK``
write with access clock W is the first clock from W + 1 on in which all of the
following are true:

* calibration is disabled, or the hold is high,
* no earlier commit is building or waiting for its swap,
* no update is running or waiting for its swap, counting from the clock in
  which its batch's last beat leaves the framer,
* no mode drain runs (a drain with commit point C ends with clock C + 128).

The commit point is therefore clock W + 1, or else the clock after the swap
or the drain that it waits for. The store load takes the ``OVR_*`` values of
the commit point's clock, so an ``OVR_*`` write whose access clock is before
the commit point is taken, and a write in that clock or later waits for the
next commit. A commit that changes the mode loads at its switch instead (see
"Mode drain").

The values that a commit point P clamps count in ``CNT_CLAMP`` together, as
events of clock P + 3. These are the values of the store load, of a rollback
taken at P and of the re-clamp by the bounds applied at P (a commit that
changes the mode loads later, see "Mode drain"). A ``CNT_CLAMP`` read whose
setup clock is P + 4 or later shows them, and ``IRQ_STATUS.CLAMP`` reads 1
from P + 4. A core reset whose first clock is P + 4 or earlier (``rst_ni``
falling in clock P + 1 or earlier) drops all of them, because
``STATUS.CORE_RESET`` then reads 1 in clock P + 3 and core events are not
counted. A core reset that starts in P + 5 or later leaves all of them
counted. The store is neutral after either reset, and the commit pending
after it counts the clamps of its own load.

The rollback that an abort requests under ``ROLLBACK_AUTO`` waits for a
commit point like a host rollback. When it waits behind a mode drain and a
``COMMIT.APPLY`` written during the drain is pending, both take the same
commit point P, the first clock after the drain that the rules above allow.
With a drain whose commit point is C, P is clock C + 129 when calibration is
off or the hold is high then, and otherwise the first beat of the next guard.
The two share one build and one swap:

* The ``APPLY`` applies the requested settings of clock P, so a write whose
  access clock is P - 1 or earlier is taken.
* The store is loaded once, with the settings that the ``APPLY`` applies.
  The stages in automatic mode take their last-good values, the stages in
  override take the ``OVR_*`` values of clock P, and the stages in freeze or
  bypass keep their store values. Every value then passes the bound clamp
  with the new bounds, and a clamped value counts in ``CNT_CLAMP``.
* The swap counts once in ``CNT_SWAP`` and once in ``CNT_ROLLBACK``, and it
  raises ``IRQ_STATUS.ROLLBACK`` and ``IRQ_STATUS.COMMIT_DONE``.
* ``STATUS.COMMIT_PENDING`` stays set from the clock after the ``APPLY``
  write, through the drain, until this swap, as for any commit.

When that ``APPLY`` changes the mode again, the rollback and the load wait
together for its mode switch (see "Mode drain").

A rollback that an abort requests while an update is running or waiting for
its swap waits for that swap, in clock t (see "Commits while held" in
``doc/calibration.rst``). A ``COMMIT`` write with both ``APPLY`` and
``ROLLBACK`` while it waits, with an access clock of t or earlier, gives two
swaps, the update's in clock t and the commit's in a later clock t':

* The update's swap raises no ``COMMIT_DONE``. When the update has a rejected
  part, the automatic rollback that replaces it also serves an abort that came
  while the update was running. The swap then counts in ``CNT_ROLLBACK`` and
  ``CNT_REJECT`` as events of clock t + 1, and ``IRQ_STATUS.ROLLBACK`` reads 1
  from t + 2.
* The ``APPLY``, the host rollback and the abort's rollback, unless the
  update's rollback has served it, take one commit point, clock t + 1. When
  the hold has fallen by then, it is the first beat of the next guard. They
  share one build and the swap t', which counts once in ``CNT_SWAP`` and once
  in ``CNT_ROLLBACK``. ``IRQ_STATUS.COMMIT_DONE`` and ``IRQ_STATUS.ROLLBACK``
  are set by the event of clock t' + 1 and read 1 from t' + 2.
* ``STATUS.COMMIT_PENDING`` is set from the clock after the write until t',
  through the update's swap.
* Last-good is the batch copy of the update's batch when the update has no
  rejected part, and is unchanged otherwise. The stages that the ``APPLY``
  puts in automatic mode take last-good, the stages in override take the
  ``OVR_*`` values of the commit point, and the stages in freeze or bypass
  keep their values after the update's swap. Every value then passes the
  bound clamp with the new bounds.
* From t' the active bank is built from that store with the settings that the
  ``APPLY`` applies. The other bank holds the bank of the update's swap.

Commits are taken one at a time, so a commit waits for the swap of the one
before it. A guard can start while a commit taken with calibration off or
while held is still building, for example when an enabling commit is followed
by a second ``APPLY`` or when a hold falls during a build. A commit pending at
that guard start keeps the guard. Its commit point is the clock after the
earlier commit's swap, and its own swap still lands before the batch's first
accumulated beat. A commit written while held whose hold falls before its
commit point is taken in the same way at the guard that follows the hold. Its
swap still keeps the bound of a commit while held, without the clocks from
the end of the hold to the first beat of that guard.

While calibrating, the update of the batch that has just ended is still
running at the commit point. The core then loads the store at the commit
point and holds the build back until the update's candidates are in the
store, so one build and one swap serve both (see "Updates" below). A commit
that changes the mode or disables calibration drops that update instead.

Mode drain
~~~~~~~~~~

A mode change in a commit drains the pipeline. The input of the commit point's
clock C is still taken in the old mode, and the 128 input clocks from C + 1 to
C + 128 produce only bubbles. The new mode is applied in clock C + 53, when the
last beat of the old mode leaves the output. The store load of the commit
happens in that clock too, so it takes the ``OVR_*`` values as they are in
clock C + 53 instead of C, and a write whose access clock is C + 52 or earlier
is taken. If the core ignores the register file in clock C + 53 because of its
reset (see "Resets"), the load takes the ``OVR_*`` values of the last clock
before the core started to ignore it. The values that this load, and a
rollback that waits with it, clamp count in ``CNT_CLAMP`` in clock C + 56,
and those that the new bounds re-clamp at C count in clock C + 3. The bank for
the new mode is then built and swapped while only bubbles are in flight, and
input beats resume in the new mode at C + 129.

In 8-way mode a pair whose second clock falls in the drain becomes a bubble,
so when C is the first clock of a pair its samples are dropped and the last
beat of the old mode is that of the pair ending in C - 1. The output is
therefore as follows.

.. list-table:: Output around a mode drain with commit point C
   :header-rows: 1

   * - Switch
     - Last beat of the old mode
     - ``m_axis_tvalid_o`` low
     - First beat of the new mode
   * - 16-way to 8-way
     - C + 53
     - C + 54 to C + 182
     - C + 183 (pair C + 129, C + 130)
   * - 8-way to 16-way, C the second clock of a pair
     - C + 53
     - C + 54 to C + 181
     - C + 182
   * - 8-way to 16-way, C the first clock of a pair
     - C + 52
     - C + 53 to C + 181
     - C + 182

``IRQ_STATUS.MODE_DONE`` is set by the event of clock C + 129, the first input
clock of the new mode, so it reads 1 from C + 130 and ``irq_o`` rises in
C + 131 when enabled.
A core reset drops that event when ``rst_ni`` falls in C + 127 or earlier
(see "Resets"), and the release that follows sets no ``MODE_DONE`` of its
own, because it takes the requested mode without a drain.

Batches
-------

While calibration is enabled, the core frames batches on the beat stream. A
batch starts with a guard of 256 clocks (256 beats in 16-way mode, 128 in
8-way mode) and then accumulates ``N = 2^DEPTH`` samples per channel (N beats
in 16-way mode, N / 2 in 8-way mode). The next batch starts right after. The
batch settings (``BATCH``, ``MU``, ``CONV`` and the ``QUAL_*`` thresholds)
are latched with the first beat of the guard and hold for that batch and its
update. With c the input clock of that beat, they are the register values of
clock c + 2, so a write whose access clock is c + 1 or earlier is taken. The
first batch starts with the first beat after calibration is enabled, after a
core reset, or after a mode change. After a commit point P that enables
calibration, this is the first beat that leaves the framer (in clock c + 3 of
its input clock c) in clock P + 2 or later. When the commit also changes the
mode, that beat is one of the old mode, and the drain abandons the guard that
it starts at the drain's first bubble. Its impulse test takes the copy of clock
c + 9, as that of a guard's first beat does (see "Qualification settings"),
and the first batch starts after the drain. A batch period is ``256 + N``
clocks in both modes, 16,640 clocks at the default depth of 2^14. While
calibration is off or qualification holds the framer, no batch runs and
qualification follows the ``QUAL_*`` registers as given in "Qualification
settings" below.

The skew estimator accumulates the phase vectors of exactly the N clocks of
the batch. In 8-way mode these are both clocks of every accumulated pair,
starting with the first clock of the pair that forms the first accumulated
beat.

Qualification settings
~~~~~~~~~~~~~~~~~~~~~~

Qualification judges the beat of input clock c (in 8-way mode the second
clock of its pair) in the clocks below, each test with one value of its
``QUAL_*`` fields.

.. list-table::
   :header-rows: 1

   * - Test
     - Fields
     - Clock
     - One value serves
   * - impulse
     - ``QUAL_IMPULSE.THRESH``
     - c + 10
     - all 16 samples of the beat, both clocks of an 8-way pair included
   * - clip and impulse counts
     - ``QUAL_CLIP.LIMIT``, ``QUAL_IMPULSE.LIMIT``
     - c + 12
     - the batch count and the sub-block count of the beat
   * - tone and power
     - ``QUAL_TONE``, ``QUAL_FLOOR``
     - c + 11 of the sub-block's last beat
     - the whole sub-block, every channel
   * - spread
     - ``QUAL_SPREAD``
     - c + 12 of the batch's last beat
     - the three batch-end rejects of the batch

The impulses of the beat count in ``CNT_IMPULSE`` as events of clock c + 12.
A count hits its limit with the beat that brings it from below the limit to
the limit or above. A limit lowered during a hold below the count that a
sub-block already has therefore does not mark that sub-block.

The core keeps a copy of the ``QUAL_*`` registers. In every clock t in which
calibration is off, a mode drain runs, the hold is high, or the framer starts
a guard (clock c + 3 of the guard's first beat), the copy takes the register
values of clock t - 1, unless the register file is in reset. Otherwise it
keeps its value. A test in clock x takes
its value as follows:

* with the calibration state off in clock x, or the hold high in clock
  x - 1, the copy of clock x - 1,
* for the guard's first beat, the copy of clock c + 9 for the impulse test
  and of clock c + 11 for the other tests,
* otherwise the value that the same test used in clock x - 1.

The tone, power and spread tests take the same value as the count tests. This
gives the following cases for a write with access clock W.

.. list-table::
   :header-rows: 1

   * - Case
     - Value used by a test in clock x
   * - calibration off
     - the register value of clock x - 3, so the write is used from clock
       W + 4 on. The first beat whose impulse test uses it is that of input
       clock W - 6, which leaves in clock W + 47. After a commit point P that
       disables calibration this holds from clock P + 3 on. With calibration
       off only the impulse test has an effect, on ``CNT_IMPULSE`` and the
       qualified bits.
   * - hold
     - the register value of clock x - 3, from the third clock of the hold
       to the first clock after it, so the write is used from clock W + 4 on
       while the hold stays high
   * - batch
     - the register value of clock c + 2 of the guard's first beat, for
       every test of the guard's and the batch's beats and the batch's spread
       test, unless a hold, a drain or calibration off lets the copy follow
       the registers before that beat is tested. The beats before the guard
       keep their values, so the last sub-block of a period is tested with its
       own batch's values.
   * - after a hold
     - the value of the first clock after the hold, until the next guard's
       first beat reaches the test
   * - after the commit point P that enables calibration
     - the value of clock P, until the first guard's first beat reaches the
       test
   * - mode drain
     - as in the other cases. The drain's bubbles carry no test, and the
       first guard after the drain takes its values as every guard does.

Outside a hold and with calibration on, every beat of a sub-block therefore
meets the same limits, and the design asserts this.

Updates
~~~~~~~

Every batch that reaches its last accumulated beat while calibration stays
enabled and the mode unchanged gives one update, computed during the next
batch's guard. The update uses the settings latched with its own batch, not
the next batch's. It writes the candidates of the parameters it updates into
the store and ends in one build and one swap, even when no parameter changed.
The update arithmetic and the merge with a host commit are in
``doc/calibration.rst``. The swap comes at most 178 clocks after the batch's
last beat leaves the framer, and always before the next batch's first
accumulated beat.

A rollback, a mode change or a disable at a guard start's commit point drops
the update of the batch that has just ended. A commit point taken while
qualification holds the framer waits for that update's swap and drops
nothing, so the update and the commit then have a swap each (see "Commits
while held" in ``doc/calibration.rst``). A dropped update still runs its divisions
on the statistics and settings of its own batch, in the same clocks as a
used update, so an overflow among them sets ``IRQ_STATUS.DIV_OVF``. It writes
nothing into the store and has no swap or outcome of its own, so the
calibration state and ``CNT_REJECT`` change only as the commit itself changes
them. A core reset discards the divisions in flight, and their overflow is
not reported.

Calibration state
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - ``STATUS[1:0]``
     - Entered on
     - Left on
   * - off
     - 0
     - calibration disabled
     - calibration enabled, to acquire
   * - acquire
     - 1
     - enable, core reset, mode change, or the end of a hold entered from acquire
     - the second converged update in a row, to track, or an abort or a
       rejected batch, to hold
   * - track
     - 2
     - two converged updates in a row, or the end of a hold entered from track
     - an abort or a rejected batch, to hold
   * - hold
     - 3
     - an abort, or an update with a rejected part
     - the next update without a rejected part of a batch that ended after
       hold was entered, back to the state before hold

Disabling calibration gives off from any state. Enabling it, a core reset and
a mode change clear the run of converged updates, and so does the entry to
hold. An update's outcome takes effect in the clock after its swap, an abort
in the clock after it leaves tic_qual, and a commit's change of state in the
clock after its commit point. The convergence and rejection rules are in
``doc/calibration.rst``.

Resets
------

Each reset pin is synchronized in both directions by three flops. Its domain
enters reset three clocks after the pin falls and leaves it three clocks after
the pin rises, so a reset pulse must last at least four clocks with the clock
running. One clock before a domain's internal reset asserts, the other domain
starts to ignore it, and keeps ignoring it until the reset ends. A store load
of the core in that time takes the ``OVR_*`` values of the last clock before
the core started to ignore the register file, or their reset values if the
core itself has been reset since. At power-up
the outputs are undefined until both domains have entered reset, so both pins
must be held low for at least four clocks before the first use.

For the core, with f the clock in which ``rst_ni`` falls (the first clock at
whose end it is low) and r the clock in which it rises, the register file sees
the following:

* A transfer whose setup clock is f + 1 or earlier is served normally, with
  the core's values of its setup clock, and core events of clock f + 1 are
  counted.
* From clock f + 2 ``STATUS.CORE_RESET`` reads 1 and the other ``STATUS``
  bits read 0. A transfer to ``LIVE_*``, ``CAP_STATUS`` or ``CAP_DATA`` whose
  setup clock is f + 2 or later gets PSLVERR, and core events of clock f + 2
  and later are not counted.
* The core itself is in reset from clock f + 3 to clock r + 2. In clock
  r + 3 ``CORE_RESET`` reads 0 again and core events count.
* ``STATUS`` reads the state off in clock r + 3 and, when the applied
  settings enable calibration, acquire from clock r + 4.

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - ``rst_ni`` low
     - The core (pipeline, store, banks, epoch, state machine, framer) resets.
       ``m_axis_tvalid_o`` is low. APB reads of ``LIVE_*`` get PSLVERR. Core
       events are not counted. The register file keeps its values.
   * - ``rst_ni`` released
     - The core takes the requested settings as applied and has a commit
       pending, which follows the commit rules above. Valid beats resume at
       once in the requested mode, with neutral banks and epoch 0 until that
       commit swaps.
   * - ``presetn_i`` low
     - The register file, counters and interrupt state reset. ``pready_o``
       is low, so no transfer completes. The core keeps running with its
       applied settings.
   * - ``presetn_i`` released
     - The register file requests a commit of its reset values, exactly as a
       host write of ``COMMIT.APPLY``. The first APB transfer may start in the
       first clock after release.
   * - ``rst_ni`` released while ``presetn_i`` is low
     - The core behaves as after a core reset alone and runs on the register
       file's reset values. They are its applied settings and batch
       settings, and its pending commit takes them, ``OVR_*`` included, at
       the usual commit point. The commit of the reset values that the
       register file requests on its release follows as a second commit.

Capture
-------

Three buffers let the host look at the stream and at the coefficient history
while the core runs. Each is a RAM of 256 words of 256 bits:

* the raw buffer holds beats before correction, as converted from the inputs,
* the corrected buffer holds the same beats as they leave on
  ``m_axis_tdata_o``,
* the history buffer holds one record of the active bank per swap, as a ring
  of 64 records.

Beat words have the layout of ``m_axis_tdata_o``, sample j in bits
``16 j + 15 : 16 j``. Capture never changes the output stream.

Triggers
~~~~~~~~

A capture is started by a trigger whose enable in ``CAP_CTRL`` is set. Each
trigger acts in one clock, its trigger clock t:

.. list-table::
   :header-rows: 1

   * - Trigger
     - Enable
     - Trigger clock
   * - host
     - ``HOST``
     - the access clock of a write of 1 to ``COMMIT.CAPTURE`` (the clock
       with ``pready_o`` high)
   * - batch abort
     - ``ABORT``
     - the clock before the abort sets ``IRQ_STATUS.ABORT``
   * - slip
     - ``SLIP``
     - the clock before the slip sets ``IRQ_STATUS.SLIP``

With ``IRQ_STATUS`` clear and only that bit enabled, ``irq_o`` rises in clock
t + 2. A slip reaches the capture unit four clocks after the beat of its
accumulation clock has left ingest, so in 16-way mode raw word 0 is the fourth
beat after the slipped one.

An enabled trigger in a clock with ``BUSY`` clear starts a capture. Raw word 0
is the beat of the first beat slot at or after clock t, and word a is the beat
a slots later. Beat slots are every clock in 16-way mode and every other clock
in 8-way mode, as they leave on the output. Input clocks in which the core is
in reset give no beat slot, so after a core reset whose pin rises in clock r
the first beat slot holds the beat of input clock r + 3, the first clock out of
reset, and a trigger before it stores that beat as raw word 0. With ``w_a`` the
clock in which raw word a is taken, corrected word a is taken in clock
``w_a + 50`` and holds ``m_axis_tdata_o`` of that clock, which is the raw word's beat
after correction. So word a of both buffers is one beat before and after
correction:

* in 16-way mode ``w_a = w_0 + a`` with ``w_0`` equal to t outside the
  reset case above, and corrected word a is the output of clock
  ``w_0 + 50 + a``,
* in 8-way mode ``w_a = w_0 + 2 a`` with ``w_0`` equal to t or t + 1, and
  corrected word a is the output beat slot of clock ``w_0 + 50 + 2 a``.

Bubbles are stored as they are, as zero. A capture that spans a mode change
stores the beat slots as they come. In a drain with commit point C, the input
clocks up to C + 53 give beat slots at the old mode's rate, and those from
C + 54, the first clock that ingest takes in the new mode, at the new mode's
rate. On a switch to 8-way mode, C + 54 is the first clock of a pair, and the
pairing restarts at C + 129, so the pair left open in C + 128 gives no slot.
A drain therefore gives 90 bubble slots from 16-way to 8-way mode, and from
8-way to 16-way mode 102 when C is the first clock of a pair and 101 when it
is the second.

``CAP_STATUS.BUSY`` is set from clock t + 1 until the clock e in which the
last corrected word (255) is taken. In clock e + 1 ``BUSY`` is clear and
``DONE`` set, and ``IRQ_STATUS.CAPTURE_DONE`` is set from clock e + 2. A start
clears ``DONE`` and ``MISSED`` and sets ``SOURCE`` to every enabled trigger of
clock t.

An enabled trigger in a clock with ``BUSY`` set, which includes clock e, is
ignored and sets ``MISSED`` from the next clock. The capture in progress goes
on unchanged. There is no arming step, so the next trigger after a capture
overwrites both buffers. To keep a capture, the host clears the trigger
enables before it reads the buffers.

While the register file is in reset, from the clock in which the core starts
to ignore it (see "Resets"), no trigger is taken and no record is started.

Coefficient history
~~~~~~~~~~~~~~~~~~~

A swap in clock t with ``CAP_CTRL.HISTORY`` set in that clock writes a record
of the bank that has just become active, with its epoch, into record
``HIST_NEXT``. Word k of the record is taken in clock t + k, and
``HIST_NEXT`` steps in clock t + 4. It wraps from 63 to 0, and ``HIST_FULL``
is set at the first wrap. Both are cleared only by a core reset. The newest
record is therefore ``HIST_NEXT - 1`` modulo 64, and while ``HIST_FULL`` is
clear only the records below ``HIST_NEXT`` hold data. Swaps are at least 50
clocks apart, so records never overlap.

Record r takes words ``4 r`` to ``4 r + 3``. Word ``4 r + k`` holds lanes
``4 k`` to ``4 k + 3`` in 64-bit fields, lane ``4 k + i`` in bits
``64 i + 63 : 64 i``. ``q`` and ``c`` are not stored because they follow from
``r`` (see "Building a bank").

.. list-table::
   :header-rows: 1

   * - Bits of a lane field
     - Contents
   * - 17:0
     - gain ``G``
   * - 37:18
     - offset ``O``
   * - 55:38
     - skew ``r``
   * - 63:56
     - epoch of the bank, as in ``m_axis_tuser_o[23:16]``

Reading the buffers
~~~~~~~~~~~~~~~~~~~

The host selects a buffer, a word and a 32-bit slice in ``CAP_ADDR`` and reads
the slice at ``CAP_DATA``. Slice s is bits ``32 s + 31 : 32 s`` of the word.
``CAP_ADDR.RAM = 3`` selects no buffer and reads 0.

``CAP_DATA`` is the one register with wait states. A read whose setup phase
is in clock p takes its buffer in the first clock s, from p + 2 on, in which
that buffer takes no word. The transfer completes in clock s + 4, the first
clock with ``pready_o`` high. The fastest read therefore has five wait states
and completes in clock p + 6. It returns the slice of the word as it is
after every word taken before clock s. ``CAP_ADDR.RAM = 3`` never waits for a
buffer.

Each buffer has one port. A write to a buffer always goes first, because
neither a stream nor a history record can wait. The rule above gives these
outcomes:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Read of a buffer that takes no word in clock p + 2
     - completes in clock p + 6
   * - Read of the raw or corrected buffer while it fills in 16-way mode,
       including a capture that starts while the read waits
     - waits for the clock after the buffer's last word, at most 256 clocks,
       and returns the new capture's word
   * - Read of the corrected buffer before its first word, in the 50 clocks
       after a start
     - served at once with the previous capture's word
   * - Read of the raw or corrected buffer while it fills in 8-way mode
     - served in the next clock without a beat slot. A word already taken
       holds the new beat, any other word the previous capture's.
   * - Read of the history buffer while a record is written
     - waits for the clock after the record's last word, at most four clocks,
       and returns the whole record
   * - Trigger or swap while a read waits
     - the capture or record is not delayed, and the read waits as above

Core reset
~~~~~~~~~~

A core reset stops a capture or a record in progress, drops an unanswered
read and clears ``CAP_STATUS``. The buffers are not reset. Their contents are
undefined after a core reset, including words written before it, until a new
capture or record writes them. While the core is in reset, from the clock in
which ``STATUS.CORE_RESET`` reads 1, reads of ``CAP_STATUS`` and ``CAP_DATA``
get PSLVERR without wait states, as do writes to them at any time. A
``CAP_DATA`` read that is still waiting in the first clock of the core's reset
completes with PSLVERR in the next clock, even when its data arrives in that
clock. ``CAP_CTRL`` and ``CAP_ADDR`` belong to the register file and keep
their values. An APB reset in the middle of a ``CAP_DATA`` read abandons it.
The capture unit drops the answer when the next read is requested.

Registers
---------

All registers are 32 bits wide and answer with zero wait states, except
``CAP_DATA`` (see "Reading the buffers"). A read returns the value of its
setup clock, and a write takes effect at the end of its access clock. Unmapped
addresses, writes to read-only registers, out-of-range values and accesses
to core resources while the core is in reset get PSLVERR, and such a write
changes nothing. Writes honour PSTRB byte by byte. A coefficient field of W
bits sits in bits W-1:0, reads back sign-extended, and ignores written bits
above W-1.

The bits below belong to no field. They read as 0, and a write of 1 to them
is ignored and gets no PSLVERR. ``ID``, ``NOMINAL``, ``QUAL_IMPULSE``,
``QUAL_SPREAD``, the counters and ``CAP_DATA`` use all 32 bits.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits without a field
   * - ``CTRL``, ``COMMIT``
     - 31:3
   * - ``STAGE``
     - 31:6
   * - ``BATCH``
     - 31:12 and 7:5
   * - ``MU``
     - 31:28 and 15:12
   * - ``CONV``
     - 31:16
   * - ``STATUS``
     - 31:17 and 7:5
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - 31:10
   * - ``CAP_CTRL``
     - 31:4
   * - ``CAP_STATUS``, ``CAP_ADDR``
     - 31:13

The ``QUAL_*`` registers are the exception. They keep all 32 written bits and
read them back, and the bits outside their fields (``QUAL_CLIP`` 31:16,
``QUAL_TONE`` 31:12 and 7:4, ``QUAL_FLOOR`` 31:24) have no effect.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x54494301
     - block identifier and version
   * - 0x004
     - ``CTRL``
     - RW
     - 0x1
     - 0 ``CAL_EN``, 1 ``MODE`` (1 = 8-way), 2 ``ROLLBACK_AUTO`` (roll back
       instead of an update with a rejected part, and after every abort,
       applied at a commit)
   * - 0x008
     - ``STAGE``
     - RW
     - 0x0
     - 1:0 gain, 3:2 offset, 5:4 skew, each 0 auto, 1 freeze, 2 override,
       3 bypass
   * - 0x00C
     - ``COMMIT``
     - WO
     - 0x0
     - 0 ``APPLY``, 1 ``ROLLBACK`` (restore the last-good store), 2
       ``CAPTURE``, read as 0
   * - 0x010
     - ``BATCH``
     - RW
     - 0x0000000E
     - 4:0 ``DEPTH`` (12 to 18), 11:8 ``DUTY`` (idle batch periods after
       each active one, see ``doc/calibration.rst``)
   * - 0x014
     - ``MU``
     - RW
     - 0x00000011
     - 3:0 gain, 7:4 offset, 11:8 skew step shifts, 19:16, 23:20, 27:24
       leakage shifts of gain, offset, skew
   * - 0x018
     - ``CONV``
     - RW
     - 0x00000040
     - 15:0 convergence threshold
   * - 0x01C
     - ``NOMINAL``
     - RW
     - 0x0000_0000
     - 15:0 minimum, 31:16 maximum phase interval per 16-way sample
   * - 0x020 to 0x030
     - ``QUAL_*``
     - RW
     - 0x0
     - qualification thresholds, each off at 0: ``QUAL_CLIP`` 15:0 ``LIMIT``
       (clipped samples per batch), ``QUAL_IMPULSE`` 15:0 ``THRESH`` (on
       ``|h|``, sample LSBs) and 31:16 ``LIMIT`` (impulses per batch),
       ``QUAL_TONE`` 3:0 ``FRACTION`` and 11:8 ``SHIFT`` (highpass power
       below ``FRACTION 2^-SHIFT`` of broadband power), ``QUAL_FLOOR`` 23:0
       ``FLOOR`` (mean ``x^2``, LSB^2), ``QUAL_SPREAD`` 7:0 ``GAIN`` and 23:16
       ``SKEW`` (1/256 of the mean), 15:8 ``OFFSET`` (16 LSBs) and 31:24
       ``OFFSET_TRACK`` (1/16 LSB), see "Batch-end rejects" in
       ``doc/calibration.rst``
   * - 0x040, 0x044
     - ``GAIN_MIN``, ``GAIN_MAX``
     - RW
     - 57344, 73728
     - gain bounds, 18 bits, must include 65536
   * - 0x048, 0x04C
     - ``OFFSET_MIN``, ``OFFSET_MAX``
     - RW
     - -16384, 16384
     - offset bounds, 20 bits, must include 0
   * - 0x050, 0x054
     - ``SKEW_MIN``, ``SKEW_MAX``
     - RW
     - -32768, 32768
     - skew bounds, 18 bits, must include 0
   * - 0x058 to 0x060
     - ``SLEW_GAIN``, ``SLEW_OFFSET``, ``SLEW_SKEW``
     - RW
     - 4096, 16384, 32768
     - largest automatic step, 18, 20 and 18 bits, read back sign-extended,
       must not be negative
   * - 0x080
     - ``STATUS``
     - RO
     - 0x0
     - 1:0 calibration state (0 off, 1 acquire, 2 track, 3 hold), 2 applied
       mode, 3 ``COMMIT_PENDING``, 4 active bank (0 A, 1 B), 15:8 epoch, 16
       ``CORE_RESET``
   * - 0x084
     - ``IRQ_STATUS``
     - W1C
     - 0x0
     - sticky events, one bit each (below)
   * - 0x088
     - ``IRQ_ENABLE``
     - RW
     - 0x0
     - enables, same bits
   * - 0x0C0 to 0x0FC
     - ``CNT_*``
     - RO, write clears
     - 0
     - 32-bit saturating event counters (below)
   * - 0x100 + 4m
     - ``OVR_GAIN[m]``
     - RW
     - 65536
     - host gain of channel m
   * - 0x140 + 4m
     - ``OVR_OFFSET[m]``
     - RW
     - 0
     - host offset of channel m
   * - 0x180 + 4m
     - ``OVR_SKEW[m]``
     - RW
     - 0
     - host skew of channel m
   * - 0x200, 0x240, 0x280 + 4m
     - ``LIVE_GAIN[m]``, ``LIVE_OFFSET[m]``, ``LIVE_SKEW[m]``
     - RO, core
     - 65536, 0, 0
     - store values of channel m
   * - 0x300
     - ``CAP_CTRL``
     - RW
     - 0x0
     - capture triggers enabled: 0 ``HOST`` (``COMMIT.CAPTURE``), 1
       ``ABORT`` (batch abort), 2 ``SLIP``, and 3 ``HISTORY`` (a record per
       swap)
   * - 0x304
     - ``CAP_STATUS``
     - RO, core
     - 0x0
     - 0 ``BUSY``, 1 ``DONE``, 2 ``MISSED``, 5:3 ``SOURCE`` (host, abort,
       slip), 11:6 ``HIST_NEXT``, 12 ``HIST_FULL``, from the capture unit
   * - 0x308
     - ``CAP_ADDR``
     - RW
     - 0x0
     - 2:0 ``SLICE``, 10:3 ``WORD``, 12:11 ``RAM`` (0 raw, 1 corrected, 2
       history, 3 none)
   * - 0x310
     - ``CAP_DATA``
     - RO, core
     - undefined
     - the slice selected by ``CAP_ADDR``, with wait states

A ``BATCH.DEPTH`` outside 12 to 18, a bound that would exclude the neutral
value (gain 65536, offset 0, skew 0) or a negative slew gets PSLVERR. The
check applies to the field bits of the value after the PSTRB merge.

``irq_o`` is the registered OR of ``IRQ_STATUS & IRQ_ENABLE`` and follows
a change one clock later. The interrupt bits are set as follows.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - ``CONVERGED``
     - the state enters track, from acquire or back from hold
   * - 1
     - ``HOLD``
     - the state enters hold
   * - 2
     - ``ABORT``
     - qualification aborts the batch or guard in progress, or an update of
       a batch with a rejected part swaps (the event of ``CNT_REJECT``)
   * - 3
     - ``SLIP``
     - an accumulation clock is marked as a slip by the skew estimator
   * - 4
     - ``ROLLBACK``
     - a swap that carries a rollback, by the host or automatic
   * - 5
     - ``CLAMP``
     - a value is clamped on its way into the store
   * - 6
     - ``DIV_OVF``
     - a division of the calibration loop overflows, whether a commit point
       uses or drops its update (see "Updates")
   * - 7
     - ``CAPTURE_DONE``
     - a capture ends, one clock after ``CAP_STATUS.DONE`` rises
   * - 8
     - ``MODE_DONE``
     - beats resume after a mode change
   * - 9
     - ``COMMIT_DONE``
     - a swap that carries a host commit, never a swap of an update alone

The counters at ``0x0C0 + 4i`` count the following events.

.. list-table::
   :header-rows: 1

   * - i
     - Name
     - Counts
   * - 0
     - ``CNT_BATCH``
     - batches that reach their last accumulated beat
   * - 1 to 7
     - ``CNT_ABORT_*``
     - aborts by cause (clip, impulse, interference, invalid input, slip,
       tone and power). Every cause present in the clock of an abort is
       counted once, and causes while the hold is already high are not
       counted.
   * - 8
     - ``CNT_REJECT``
     - updates of batches with a rejected part, at their swap
   * - 9
     - ``CNT_SLIP``
     - accumulation clocks that the skew estimator marks as slips
   * - 10
     - ``CNT_CLIP``
     - clipped samples of the beats that carry data, so a bubble counts none
   * - 11
     - ``CNT_IMPULSE``
     - impulse samples, with calibration on or off
   * - 12
     - ``CNT_ROLLBACK``
     - swaps that carry a rollback, by the host or automatic
   * - 13
     - ``CNT_SAT``
     - saturated output samples
   * - 14
     - ``CNT_SWAP``
     - every bank swap, of a commit, of an update or of both merged
   * - 15
     - ``CNT_CLAMP``
     - clamped values, those of a commit point P in clock P + 3 (see
       "Commits" and "Mode drain")

A batch whose update is dropped by a commit still counts in ``CNT_BATCH``.

``CNT_CLIP`` counts the samples of a beat when the beat is complete, which in
8-way mode is the second clock of its pair. The odd channels in 8-way mode and
the clocks of a drain count no clips. Neither does the first clock of an 8-way
pair whose second clock is the first clock of a drain, because the drain turns
that pair into a bubble.

``NOMINAL`` is read by the skew estimator as it is, without a commit. The
differences of accumulation clock a meet the ``NOMINAL`` of clock a + 3, so a
write whose access clock is a + 2 or earlier is taken. In 8-way mode this
holds for each clock of a pair on its own. A maximum of 0 (the reset value)
turns the nominal window off.

Event clocks
~~~~~~~~~~~~

Each event that a counter counts or that sets an interrupt bit belongs to one
clock x. A counter read whose setup clock is x + 1 or later shows it, and the
interrupt bit reads 1 from clock x + 1. The table gives x. In it, t is the
swap clock (see "Building a bank"), c is the input clock of the beat concerned
(in 8-way mode the second clock of its pair), and b is the clock of the
``CNT_BATCH`` event of the batch whose update it is.

.. list-table::
   :header-rows: 1

   * - Event
     - Counter or bit
     - Clock x
   * - a swap
     - ``CNT_SWAP``
     - t
   * - a swap that carries a host commit
     - ``COMMIT_DONE``
     - t + 1
   * - a swap that carries a rollback
     - ``CNT_ROLLBACK``, ``ROLLBACK``
     - t + 1
   * - the swap of an update with a rejected part
     - ``CNT_REJECT``, ``ABORT``
     - t + 1
   * - the state enters track or hold by an update's outcome
     - ``CONVERGED``, ``HOLD``
     - t + 1
   * - an abort by a clip, impulse, interference, invalid input or slip in a
       beat
     - ``CNT_ABORT_*``, ``ABORT``
     - c + 13
   * - an abort by the tone or power test of a sub-block
     - ``CNT_ABORT_TONE``, ``CNT_ABORT_POWER``, ``ABORT``
     - c + 19 of the sub-block's last beat
   * - the state enters hold by an abort of clock a
     - ``HOLD``
     - a + 1
   * - a slip of accumulation input clock k
     - ``CNT_SLIP``, ``SLIP``
     - k + 7
   * - a batch's last accumulated beat, which leaves the framer in this clock
     - ``CNT_BATCH``
     - c + 3
   * - the clipped samples of a beat
     - ``CNT_CLIP``
     - c + 3
   * - the saturated samples of a beat, which is on the output in this clock
     - ``CNT_SAT``
     - c + 53
   * - the values that an update's candidate for channel m clamps, in 16-way
       mode
     - ``CNT_CLAMP``, ``CLAMP``
     - t - 60 + m
   * - the values that an update's candidate for channel 2 j clamps, in 8-way
       mode
     - ``CNT_CLAMP``, ``CLAMP``
     - t - 52 + j
   * - the values that the automatic rollback of a rejected update clamps
     - ``CNT_CLAMP``, ``CLAMP``
     - t - 43
   * - an overflow in the skew or gain division of channel m, in 16-way mode
     - ``DIV_OVF``
     - b + 54 + m (skew), b + 70 + m (gain)
   * - an overflow in the skew or gain division of channel 2 j, in 8-way mode
     - ``DIV_OVF``
     - b + 46 + j (skew), b + 54 + j (gain)

The swap of an update is the one that its candidates and its outcome refer to,
also when it is merged with a commit. A part that is rejected, or whose
division overflows, writes no candidate and counts no clamp, and the other
parts keep the clocks above. The clocks of ``CNT_IMPULSE``, of the clamps of
a commit point and of a mode switch, of ``MODE_DONE`` and of ``CAPTURE_DONE``
are given in "Qualification settings", "Commits", "Mode drain" and
"Triggers".

Where requests meet
~~~~~~~~~~~~~~~~~~~

* A counter write with any PSTRB bit set clears the counter at the end of
  its access clock. Events of the access clock count after the clear, and
  events of earlier clocks, the setup clock included, are cleared. A counter
  at 0xFFFFFFFF stays there until it is cleared.
* A W1C write clears its bits at the end of its access clock. An event of the
  access clock on a cleared bit leaves it set, and an event of an earlier
  clock is cleared. ``irq_o`` follows one clock later.
* A transfer whose setup phase is in the first clock after the register
  file's reset ends is served normally and sees the reset values. The
  automatic commit of the reset values acts as a ``COMMIT.APPLY`` write
  whose access clock is the second clock after the reset ends.
* A transfer that is in its setup or access phase while the register file
  is in reset waits with ``pready_o`` low. The clock after the reset ends
  counts as its setup clock, so it completes one clock later and sees the
  reset values. A write of that transfer acts on the reset register file.
* A transfer whose setup phase is in the first clock after the core's reset
  ends (the first clock in which ``STATUS.CORE_RESET`` reads 0) reaches the
  core normally. ``LIVE_*`` then read the neutral store and ``CAP_STATUS``
  reads 0. A transfer to a core resource whose setup phase falls in the
  core's reset gets PSLVERR even when it completes after the reset. Core
  events of that first clock are counted.
* A history record and a ``CAP_DATA`` read of the history buffer: the record
  goes first and the read waits (see "Reading the buffers", which also gives
  the outcomes for the raw and corrected buffers).
* A trigger in a clock with ``CAP_STATUS.BUSY`` set is dropped and sets
  ``MISSED``. Triggers of different sources in one clock start one capture
  and all show in ``SOURCE``.
* ``COMMIT.CAPTURE`` written together with ``APPLY`` or ``ROLLBACK`` starts
  its capture in the write's access clock, independent of the commit.
* ``COMMIT.APPLY`` written while a commit is pending merges with it, and
  both end in one swap. A write in the clock of the commit point, or later,
  leaves a new commit pending.
* ``OVR_*`` and settings written while a commit is pending take effect in
  that commit when their access clock comes before its commit point. Later
  writes wait for the next commit, except ``OVR_*`` written up to clock
  C + 52 of a commit that changes the mode (see "Mode drain").
* A commit that is pending at a guard start behind an earlier commit's swap
  has its commit point in the clock after that swap, so ``APPLY``,
  ``ROLLBACK``, ``OVR_*`` and settings written up to the clock before it act
  in that commit.
* ``COMMIT.ROLLBACK`` written while a rollback is pending merges with it. A
  write in the clock of the commit point, or later, leaves a new rollback
  pending.
* ``COMMIT.APPLY`` and ``COMMIT.ROLLBACK`` in one write act at one commit
  point with one swap. The rollback acts first and the load second, both with
  the settings applied at that point (see "Rollback" in
  ``doc/calibration.rst``).
* A ``COMMIT.ROLLBACK`` without ``APPLY`` raises ``IRQ_STATUS.ROLLBACK`` at
  its swap but neither sets ``STATUS.COMMIT_PENDING`` nor raises
  ``COMMIT_DONE``, which belong to ``APPLY``.
* A host rollback at a commit point drops the update in flight and has a swap
  of its own. An automatic rollback shares the swap of the update that it
  replaces.
* The rollback that an abort requests under ``ROLLBACK_AUTO`` merges with a
  pending host rollback, and with the automatic rollback of a rejected update
  that is issued before its commit point, into one rollback and one swap.
  This holds for an abort in the clock of the commit point that takes the host
  rollback too, unlike a ``COMMIT.ROLLBACK`` written in that clock, because
  both restore the same last-good store. When a host rollback is pending as
  well, an abort that comes while a rejected update is running goes with that
  update's rollback and swap, and the host rollback keeps a commit point and
  a swap of its own (see "Commits").
* An abort under ``ROLLBACK_AUTO`` whose hold lets a pending ``COMMIT.APPLY``
  take its commit point in the abort's own clock does not join that commit.
  Its rollback takes the next commit point, after the ``APPLY``'s swap, and
  has a swap of its own.
* An abort in the clock in which a commit disables calibration or changes the
  mode leaves the state to the commit (off or acquire). An abort in the clock
  of an update's outcome sends the state to hold whatever the outcome.
* ``CNT_CLAMP`` counts every value that the bound clamp or the slew limit
  changes on its way into the store, at a commit's override load and re-clamp
  as well as in automatic updates, even where the store already held the
  clamped value. A clamp and a slew limit on one value count once.
