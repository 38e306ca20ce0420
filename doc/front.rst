Front end: vb_ingress and vb_gisync
===================================

Every branch has its own ``vb_ingress``, which resamples the input for the sampling-clock
offset and then removes the carrier offset. The corrected samples of all branches go to the
sample buffer of each branch's ``vb_fft`` and to the single ``vb_gisync``, which finds the mode
and guard interval, places the symbols coarsely and measures the fractional carrier offset
until ``vb_loops`` takes over. ``vb_ingress`` accepts one input sample per four-cycle slot at
most and can send two in one slot. Every rounding below is round-half-up (add half an LSB,
then shift right arithmetically) unless it says otherwise.

vb_ingress
----------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_valid``, ``i_sample``
     - in
     - 1, ``cplx12_t``
     - Accepted input sample, at least four cycles apart
   * - ``i_cfo``
     - in
     - 24, signed
     - Phase step per output sample in units of 2π/2^24
   * - ``i_sfo``
     - in
     - ``SFO_W`` (32), signed
     - Rate offset in units of 2^-30 (ppm × 2^30 / 10^6), magnitude below 2^29
   * - ``o_valid``, ``o_sample``
     - out
     - 1, ``cplx12_t``
     - Corrected sample, no backpressure
   * - ``o_extra``
     - out
     - 1
     - The input taken three cycles ago gives a second output. ``vb_top``
       closes the next input slot on it.

Resampler
~~~~~~~~~

``vb_farrow`` keeps the last eight inputs x(-3) .. x(4), where x(4) is the newest, and a 32-bit
position ``pos`` in units of 2^-30 input samples, measured from x(0). Reset clears the history
to zero and sets ``pos`` to 2^30. Each input moves the history by one, subtracts 2^30 from
``pos`` and loads ``step = 2^30 - i_sfo`` (sampled with that input). Then, in the next two
cycles, as long as ``pos < 2^30``, one output is issued at the fraction ``mu = pos[29:14]``
(16 bits, truncated) and ``pos`` grows by ``step``. A positive offset therefore gives an extra
output now and then and a negative one a missing output, and an input never needs more than
two. Output k lies at input time -4 + k × step / 2^30, counting the first input after reset as
time 0, so the output rate is the input rate times 1 / (1 - i_sfo × 2^-30). This is the
requested 1 + i_sfo × 2^-30 to within (i_sfo × 2^-30)^2, which is 4 × 10^-8 at 200 ppm.

Kernel
^^^^^^

An output is the sum of c_k(t) x(k) over the eight taps k = -3 .. 4, where t = mu - 1/2 and
every c_k is a cubic in t. We chose the coefficients by least squares so that a complex tone
exp(j 2π f n) comes out as exp(j 2π f (mu + n)), over mu in [0, 1) and \|f\| up to 0.42 of the
input rate (a 64 by 169 grid). The DVB-T band ends at 6,817 / 16,384 = 0.416 when the input
runs at the elementary rate, and a four-point Lagrange kernel loses 8.4 dB there at
mu = 1/2. Because the channel estimate follows a response that only changes slowly, we care
most about the part of the error that changes with mu, which moves by ppm × (N + G) per symbol.

The design is symmetric about the midpoint between x(0) and x(1), so c_k(t) = c_(1-k)(-t).
Each branch filter v_d, the coefficient of t^d, therefore works on tap pairs: the sum
x(1 + k) + x(-k) for even d and the difference x(1 + k) - x(-k) for odd d, k = 0 .. 3. This
takes 16 constant products per component instead of 32. The coefficients C[d][k] are integers
in units of 2^-12 (14-bit signed). ``scripts/gen_farrow.py`` computes and rounds them and
writes them into ``vb_farrow_coef_pkg``:

.. list-table::
   :header-rows: 1

   * - d
     - k = 0
     - k = 1
     - k = 2
     - k = 3
   * - 0
     - 2572
     - -768
     - 368
     - -180
   * - 1
     - 5111
     - -485
     - 128
     - -38
   * - 2
     - -2132
     - 3147
     - -1531
     - 753
   * - 3
     - -4101
     - 1967
     - -522
     - 154

The error relative to an ideal delay, over \|f\| ≤ 0.416 and mu uniform over [0, 1), with the
rounded coefficients:

.. list-table::
   :header-rows: 1

   * - Error
     - Eight-tap cubic, rms
     - Worst
     - Four-point Lagrange, rms
     - Worst
   * - Whole error
     - -32.0 dB
     - -16.6 dB
     - -15.6 dB
     - -4.2 dB
   * - Part that changes with mu
     - -36.7 dB
     - -23.0 dB
     - -20.8 dB
     - -8.8 dB

The part that changes with mu is the response minus its mean over mu. Its worst case is at the
band edge, where the gain swings between -1.4 dB and -0.1 dB. Near DC the gain moves between
-0.24 dB and 0 dB, so a low tone sees an error of up to -31 dB, where the Lagrange kernel stays
near -60 dB. This is the price of a flat band. ``scripts/gen_farrow.py --compare`` prints the same figures
for other sizes: six taps reach -31.3 dB rms on the varying part and ten taps -41.6 dB, while a
fourth degree gains 0.2 dB over the cubic and a second degree loses 4.5 dB.

Arithmetic
^^^^^^^^^^

I and Q run the same arithmetic on 12-bit signed samples. With ``p`` the pair sum for even d
and the pair difference for odd d (13 bits), and ``mu`` read as an unsigned 16-bit fraction:

.. code-block:: text

   v_d = (C[d][0] p_0 + C[d][1] p_1 + C[d][2] p_2 + C[d][3] p_3 + 2^7) >>> 8   (18 bits)
   t   = mu - 2^15                                                           (16 bits, signed)
   h2  = (v2 * 2^16 + 2^15 + v3 * t) >>> 16                                  (19 bits)
   h1  = (v1 * 2^16 + 2^15 + h2 * t) >>> 16                                  (19 bits)
   y   = (v0 * 2^16 + 2^19 + h1 * t) >>> 20
   y   saturated to -2047 .. +2047

The branch filters are in units of 2^-4 of a sample, and so are h2 and h1. The widths hold
for every input: the sums of \|C[d][k]\| are 3,888, 5,762, 7,563 and 6,744, so \|v_d\| stays
below 2^17 and \|h2\|, \|h1\| below 2^18.

Pipeline
^^^^^^^^

The pair sums, the constant products and the rounded branch sums each take a stage. They run
every cycle on the history, which stands for at least three cycles after an input, so their
result serves both outputs of that input and needs no enable. Horner evaluation then takes a
multiply stage and an add stage per degree, and the saturation sits in the last add stage. A
first output leaves the resampler 10 cycles after its input and a second one 11 cycles after
it. We kept the branch filters parallel rather than sharing them over the four-cycle input
slot. With constant coefficients each product reduces to a few adders, while sharing would
turn 16 constant products per component into four general 13 by 14-bit multipliers plus a
coefficient multiplexer and sequencing, for no clear saving.

The unit testbench (``make test-ingress``) checks the RTL bit for bit against this arithmetic.
It also resamples 256 random tones spread over \|f\| ≤ 0.416 at +100 and -100 ppm and compares
the outputs with the tones evaluated at the exact output times. Both the whole error and the
part that changes with mu must be within 2 dB of the design figures above. The test measured
-32.5 and -32.9 dB for the whole error and -36.4 and -36.8 dB for the varying part (seed 1).

Derotator
~~~~~~~~~

``vb_nco`` turns each resampled sample by about exp(-j 2π p / 2^24), where ``p`` is a 24-bit
accumulator, cleared by reset, that grows by ``i_cfo`` after every output (output k uses
k × ``i_cfo`` modulo 2^24 while ``i_cfo`` is constant). At the edge of the required range,
8.5 carriers in 2K, ``i_cfo`` is 69,632. Only ``p[23:12]`` addresses the table, so the angle
applied is exactly 2π (p[23:12] + 0.5) / 4096.

The top two bits of ``p`` select the quadrant ``q`` and the next ten the index ``i``. The
quarter-wave table holds T[i], the nearest integer to (2^15 - 1) sin(π/2 (i + 0.5) / 1024),
in 15 bits. It is generated by ``scripts/gen_sincos.py`` into ``vb_sine_pkg``. Because
each entry sits half a step off the grid, T[1023 - i] gives the cosine of the same angle and
the quadrant symmetry is exact:

.. list-table::
   :header-rows: 1

   * - q
     - cos
     - sin
   * - 0
     - T[1023 - i]
     - T[i]
   * - 1
     - -T[i]
     - T[1023 - i]
   * - 2
     - -T[1023 - i]
     - -T[i]
   * - 3
     - T[i]
     - -T[1023 - i]

The output is ``re = (xr cos + xi sin + 2^14) >>> 15`` and
``im = (xi cos - xr sin + 2^14) >>> 15``, each saturated to -2047 .. +2047. A full-scale input
turned by 45 degrees saturates. The phase error is at most π/4096 (-62 dBc) and the gain is
(2^15 - 1) / 2^15.

The derotator adds six cycles, so ``o_valid`` follows the ``i_valid`` of an input by 16 cycles
for its first output and 17 for its second. Two outputs can leave on consecutive cycles, and
never more than two in any four cycles.

vb_gisync
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_valid``, ``i_sample[NUM_BRANCHES]``
     - in
     - 1, ``cplx12_t``
     - Corrected samples of all branches, from ``vb_ingress``
   * - ``i_force_mode``, ``i_mode``
     - in
     - 1, ``fft_mode_e``
     - Search only the given mode
   * - ``i_force_guard``, ``i_guard``
     - in
     - 1, ``guard_e``
     - Search only the given guard interval
   * - ``i_backoff``
     - in
     - 12
     - ``WIN_CTRL.BACKOFF``, the samples by which the window opens before each start
   * - ``i_restart``
     - in
     - 1
     - Clears detection and every correlation state
   * - ``o_det_valid``, ``o_mode``, ``o_guard``
     - out
     - 1, ``fft_mode_e``, ``guard_e``
     - Detected mode and guard, held until restart or reset
   * - ``o_sym_start``
     - out
     - 1
     - Asserted with ``i_valid`` of the sample judged to be the first useful sample of a symbol
   * - ``o_frac_cfo``
     - out
     - 16, signed
     - Angle of the correlation summed over the last peaks, 2π/2^16 per LSB, so a carrier offset
       of f spacings reads f × 2^16 for \|f\| < 1/2
   * - ``o_quality``
     - out
     - 8
     - 2\|S\|/E of the peak in steps of 1/256, 255 at most

Correlation
~~~~~~~~~~~

Each accepted sample is rounded to 8-bit I and Q, ``q = (x + 8) >>> 4`` saturated to
-127 .. +127, and goes through a four-entry FIFO. The FIFO lets the second output of a
resampler slot wait, and it drains because inputs average far less than one per four cycles.
Each popped sample takes a four-cycle slot on the single-port delay line (8,192 words of
16 × ``NUM_BRANCHES`` bits): a read at lag 2,048, a read at lag 8,192 and the write. Until
2,048 (or 8,192) samples have been written since the last restart, the delayed sample is taken
as zero.

For each lag L, with r the new and d the delayed 8-bit sample of branch b:

.. code-block:: text

   c_L = sum over b of (r_b * conj(d_b))            18-bit signed re and im
   e_L = sum over b of (|r_b|^2 + |d_b|^2)          17-bit unsigned

``vb_gicorr`` (one per lag) keeps c_L and e_L for the longest guard (512 or 2,048 samples) in a
two-port product memory and updates a moving sum for every guard length G of its mode (2K: 64,
128, 256, 512. 8K: 256, 512, 1,024, 2,048), one guard per cycle of the slot:
``S_G += c(n) - c(n - G)`` and ``E_G += e(n) - e(n - G)`` in 30 bits. Older products count as
zero until the memory holds G of them. For perfectly correlated samples 2\|S\| = E. The
magnitude is approximated as ``|S| ~ max + (min >> 2) + (min >> 3)`` of \|Re S\| and \|Im S\|,
which reads at most 6.8% high.

With the right G, S peaks on the last sample of each symbol, and the peaks are N + G samples
apart.

Detection
~~~~~~~~~

Every hypothesis (mode, guard) divides the sample stream into blocks of its own period
P = N + G. A sample of a 2K hypothesis is good when ``16 * mag >= 3 * E`` and E is not zero,
that is when 2\|S\|/E is at least 3/8. An 8K hypothesis needs ``16 * mag >= 2 * E``, or 1/4. The
sampling offset sets the 8K level: at 100 ppm the delayed copy lies 0.82 samples off after 8,192
samples, and for a signal that fills 83% of the band this caps 2\|S\|/E near 0.39 even without
noise. With 3/8 an 8K signal at -97.6 ppm gave two good peaks in seven and was not detected in
seven symbols (``restart_false_acq_taps_2k``). Noise alone reaches 1/4 over the 256 samples of the
shortest 8K guard about once in 10^7 samples. In each block the hypothesis keeps three samples:

* the peak, the first sample of largest magnitude, which gives the angle and the quality;
* the edge of the peak, the first sample of the unbroken run of good samples in the block that
  ends with the peak. It gives the spacing and the block alignment, and it exists exactly when
  the peak is good;
* the rise, the first sample of the high run in the block that ends with the peak, or the peak
  itself when no high run reaches it. It gives the symbol timing. For guards of 64 and 128
  samples the rise is always the peak.

A high run starts at a sample whose magnitude is at least the level of the block,
``(m >> 1) + (m >> 2)``, and it goes on while the magnitude stays at least the hold level,
``(m >> 2) + (m >> 3)``. Both come from the magnitude m of the previous block's peak when that
peak was good, and both are 0 when it was not, after a restart and in the first block. Samples
that are left out of a block never start or continue a run. The hold level lets a run cross the
dip between a path and a strong echo, which noise pushes below the level now and then.

The short guards keep the peak because their rise is too noisy to place the window. The top of a
sum over 64 samples swings by up to a third from one symbol to the next, and behind an echo of
0.87 at 124 samples (2K 1/16) a single rise wanders by about 20 samples rms, so the first start
landed 17 samples early in ``make test-gisync_echo_long``. The peak stays on the plateau between
the paths and is never early.

A block ends with the sample at which it is judged, and that sample takes part in both
choices. A run of good samples never reaches back into the previous block. At the end of a
block:

* the peak is judged good or not by the test above;
* it is consistent when its edge lies P from the edge of the previous block, within a quarter of
  the hypothesis guard length, or 3/8 of it for the shortest guard (24, 32, 64 and 128 samples
  in 2K, 96, 128, 256 and 512 in 8K). A wrong guard of the same mode misses its own period by at
  least half its guard length, so a quarter is left for the jitter of the edge. The shortest
  guard is missed by a whole guard length, and its 64-sample window in 2K makes the edge
  noisiest, so it gets the wider tolerance;
* the run count becomes 0 for a peak that is not good, grows by one (up to 3) for a good and
  consistent peak that follows a good one, and is 1 otherwise;
* the reported rise is the mean of the rise and the previous block's reported rise plus P,
  ``r - ((r - r_prev - P) >>> 1)``, when the peak is good and consistent after a good peak,
  ``r - r_prev - P`` is within the same tolerance, and the level of this block and of the
  previous one was trusted. Such a rise is marked as averaged. Otherwise the reported rise is
  the rise alone.

The level of a block is trusted when it lies between ``(m >> 1) + (m >> 3)`` and
``m - (m >> 3)``, where m is the block's own peak, that is when the peak is 0.86 to 1.2 times the
previous one. The level of a short guard is always trusted, because it is not used.

We need the band because the level comes from the previous block. In the first blocks of a
signal the previous top can be low, so the level sits near the foot of the flank and the rise
comes early. In a fade the previous top is high and the rise comes late.

Because ``r_prev`` is itself a mean, the reported rise weighs the blocks by 1/2, 1/4, 1/8 and so
on. At detection, after three consistent blocks, its noise is that of a mean of 2.7 rises, and
in tracking that of three. A rise that jumps by more than the tolerance (a fade that empties the
flank, or a real change of the channel) starts the mean again from itself.

After a good peak whose edge is at sample e, the next block ends at e + 3P/2, so the expected
edge sits in its middle, and samples before e + P/2 are left out of that block. They are never
the peak and they are not good, so they also break a run. Without a good peak the next block
simply ends P samples after this one. A hypothesis whose run reaches 3, that is three good peaks
with edges spaced by its own period, is taken if it is allowed by ``i_force_mode`` and
``i_force_guard``.

If both modes report in the same cycle, 8K is looked at first unless the unit is locked to 2K. A
forced selection only narrows the search, so detection and timing then work the same way.
Detection normally comes within five symbols of a cold start, including the first partial symbol
and the delay-line fill.

The hypotheses that are not detected keep running, and only the detected one is used
afterwards. Changing the forced inputs has no effect until ``i_restart``.

We space the edges rather than the peaks because of echoes. With an echo of gain g and delay D
inside the guard, the correlation rises over G samples to the end of the direct path's guard and
then falls by only (1 - g^2) per sample for the next D samples. At g = 0.9 the top is a plateau
that drops by 7% over D = G/2, and noise moves its largest sample anywhere along it, so two
peaks can be up to D further apart or closer than their period. The rising flank is as steep as
without the echo (1 + g^2 per sample), and the whole top stays good, so the start of the good
run stays within a few samples of the same place in every symbol. We do not take the first good
sample of the block, because at G = 64 noise alone is good now and then, and a run that must
reach the peak leaves those samples out. The good region of a peak is at most 1.5G wide (an echo
of gain 1 at D = G), well inside the P/2 of at least 2.5G that is left out after its edge.

The edge is a poor timing reference, though, because the ratio 2\|S\|/E of a flank depends on the
noise and on how the power is shared between the paths. The rise compares the flank with the
top of the previous peak instead. Both scale with the channel power, so the rise of a single
path sits at the same place on its flank at any SNR. With several paths it moves later by a
quarter of their power-weighted mean delay, because the top loses
what the flank gains. In ``path2_8k_g32`` (8K 1/32, an echo at -3 dB and 57 samples) that is 5
samples.

Timing, offset and quality
~~~~~~~~~~~~~~~~~~~~~~~~~~

The symbol start is placed from the reported rise ``r`` of a peak. The next symbol's first useful
sample follows the start of the flank by 2G, so the start is ``r + 1 + G + G/4``, or ``r + 1 + G``
for G of 64 and 128, where the rise is the peak. The start is never placed later than the peak
would place it, ``t + 1 + G`` for a peak at t, so when the reported rise lies less than G/4
before the peak of its block, the start is taken from the peak. The correlation climbs until the
end of the earliest path's guard, so only noise can put the peak before it, and then by a few
samples. A rise that noise or a fade has pushed late, on the other hand, would open the window
in the next symbol.

On detection the unit schedules symbol starts at that sample plus every multiple of P, counted
in accepted input samples, and ``o_sym_start`` is asserted on ``i_valid`` of each scheduled
sample. Starts that have already gone by when the schedule
is set are skipped. This is the one path in the unit from an input to an output without a register,
one AND gate after a registered compare.

While locked, each peak of the detected hypothesis with a run of at least 2 and an averaged rise
gives the start that it implies, and its error against the schedule is folded into [-P/2, P/2). A
peak whose error cannot be folded is ignored, and so is a rise that is not averaged, because a
single rise that jumped would otherwise move the mean of its group by a quarter of the jump. The
errors are collected in groups of four, counted from detection, and at the end of each group the
mean ``(sum + 2) >>> 2`` is taken. The schedule is moved by the mean when it lies outside a dead
band:

* a positive mean (the symbols come later than scheduled) must be more than G/8, or G/32 for the
  first group after detection;
* a negative mean must be beyond the smaller of that band and ``i_backoff``.

The first group gets the narrow band because the start placed at detection rests on at most three
rises. In ``backpressure_drop`` (2K 1/4, nearly a single path) it lay 25 to 30 samples before the
place that the later rises gave, which a band of 64 samples (G/8) never corrected. The early side
is bounded by the back-off because the window opens ``BACKOFF`` samples before each start. A
channel that comes earlier than that puts the start of the next symbol into the window, while a
channel that comes later only uses more of the guard. For example, in 2K with a 1/8 guard and
``BACKOFF`` at 16, a mean of -22 moves the schedule and a mean of +22 does not. A move that puts
the next start before the current sample skips one start, so that period reads as 2P less the move.

The noise of a sum over G products has an rms of about sqrt(G) products, and the flank climbs by
about one product per sample, so a single rise moves by about sqrt(G) samples rms from symbol to
symbol (16 at G = 256, 45 at G = 2,048). The schedule must not follow that, because every move of
the window also moves the pilots that the time interpolation combines. The running mean and the
group mean with its dead band hold the schedule still in a static channel, and they still follow a
real change such as the drift before the sampling loop has locked. With the narrow early band,
noise can move the schedule earlier now and then. The window then opens further inside the guard,
which costs nothing while the channel still fits the guard.

Each accepted peak (the detecting one and the tracked ones) is measured:

* ``o_frac_cfo`` is the angle of the vector V by 18 CORDIC vectoring steps on 34-bit x and y. V
  is the sum of S at the peak and at the one or two peaks before it that belong to the same run,
  in 32 bits. A peak that is good and consistent after a good peak adds the pair sum of that
  peak, which is its own S plus, when it too continued a run, the S before it. Every measured
  peak continues a run, and a detecting one always sums three symbols, which cuts the noise
  power in the angle by three and matters at G = 64. A vector with a negative real part is first
  negated and z starts at 2^19 (π), otherwise z starts at 0. Step i (0 .. 17) does
  ``x += y >>> i, y -= x >>> i, z += A[i]``, both shifts taken from the old x and y, when y is
  zero or positive and the opposite otherwise. A[i] is the nearest integer to atan(2^-i) × 2^20 / (2π),
  from ``vb_atan_table_pkg``. The result is z rounded to 16 bits, ``(z + 8) >> 4`` modulo 2^16.
* ``o_quality`` is floor(512 × mag / E) by restoring division, saturated to 255, and 0 when E
  is 0.

``o_det_valid`` rises when the measurement of the detecting peak is finished, about 20 cycles
after the peak is judged, and ``o_frac_cfo`` and ``o_quality`` show that measurement from the
same cycle, so a consumer can load the offset as detection rises. Later measurements are shown
from the next ``o_sym_start`` after they finish. A start that falls in the 20 cycles before
``o_det_valid`` rises is skipped.

Reset and restart
~~~~~~~~~~~~~~~~~

Reset clears every control register, the FIFO and the sample counter. ``i_restart`` clears
detection, the schedule, the outputs, the moving sums, the hypothesis states, the angle and
quality units and the fill counts of both memories, but the FIFO and the delay-line pointer
keep running. A product that was already in the pipeline counts as the first one after the
restart. Memory contents are never relied on, because each read is masked until it has been
written since the restart.

At the top level the timing of this chapter was compared with the timing from the peak alone,
both at seed 1 with ``WIN_CTRL.BACKOFF`` at 16:

.. list-table::
   :header-rows: 1

   * - Test
     - Channel
     - From the peak
     - This timing
   * - ``make test-path2_8k_g32`` (``make long``)
     - 8K 1/32, -3 dB echo at 57 samples
     - 13.0 to 13.9 dB per symbol
     - 18.26 to 18.90 dB per symbol (bound 15 dB)
   * - ``make test-rand_2k_d`` (``make long``)
     - 2K 1/32, 32 paths within 58 samples, 97 Hz
     - -3.32 dB against 4.96 dB ideal, window moved about once a symbol
     - 5.24 dB against 4.98 dB ideal
   * - ``make test-rand_2k_b``
     - 2K 1/4, 28 paths over 501 samples
     - 4.65 dB against 6.77 dB ideal
     - 3.56 dB against 3.65 dB ideal
   * - ``make test-backpressure_drop``
     - 2K 1/4, echo at -18.7 dB and 16 samples, three windows dropped
     - Passes
     - Passes, 22.95 and 22.46 dB on the two symbols before the drop
   * - ``make test-mrc_fade_2k_g8_2b``
     - 2K 1/8, two branches, one fading by 15 dB
     - Passes, 23.35 to 24.12 dB on sent symbols 10 to 14
     - Passes, 23.34 to 24.12 dB on sent symbols 10 to 14

With the G/8 band on the first group as well, ``backpressure_drop`` read 18.90 and 13.36 dB on
the two symbols before the drop with the window never moved.

The limit at the peak came from ``mrc_fade_2k_g8_2b`` (paths at 0 and 49 samples on one branch,
0 and 35 on the other). Without it the three rises at detection placed the first start 28
samples after the first useful sample of the direct path, so the window opened 12 samples late
with ``BACKOFF`` at 16 and took the start of the next symbol. None of the rises of the six blocks after
detection was averaged (they lay between 32 samples early and 120 late), so the first group
ended only after sent symbol 13 and moved the schedule by -30.
Sent symbols 10 to 12 read 16.47 to 16.73 dB against the bound of 17.23 dB, where the peak timing
gave 23.37 to 23.77 dB. The peak of that detecting block was 6 samples after the direct path, and
with the limit the window opens 10 samples before it and the outputs come within 0.01 dB of
those of the peak timing. In the unit tests the limit removed every move in ``make test-gisync`` and
``make test-gisync2``, where 5 of the 32 scenarios moved before.

``rand_2k_d`` has a short guard, so it keeps the peak. It gains from the running mean, the dead band
and the window that follows the schedule in one step. ``rand_2k_b`` passes its comparison but reads
1.1 dB lower than with the peak, because the interpolation centre stays at ``BACKOFF`` with the tap cap at
0 and a channel of 501 samples then reaches past the span of the frequency interpolation (see the
loops chapter, interpolation centre). The float runs ``float_2k_g8_echo_30`` and
``float_2k_g8_echo_20_1d`` were not run on this timing.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Wrapper
     - Size
   * - Sample delay line
     - ``vb_ram_sp``
     - 8,192 × 16 bits per branch
   * - 2K product line
     - ``vb_ram_1r1w``
     - 512 × 53 bits
   * - 8K product line
     - ``vb_ram_1r1w``
     - 2,048 × 53 bits

The product lines are needed because the four moving sums of a mode read four delayed products
in every slot, which the single-port sample line cannot serve.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Target
     - Checked by
     - Result
   * - Every ``vb_ingress`` output equals the NumPy model bit for bit (ten scenarios: DC, tones
       and band-limited noise, ±200 ppm and ±488 ppm, ±8.5 carriers in 2K, a full-scale input
       that saturates, a reset in mid-traffic, an input in the first cycle after every reset,
       and a whole-band signal at ±100 ppm)
     - ``make test-ingress`` (tb_ingress)
     - 70,505 outputs equal
   * - Fixed-point error against floating-point eight-tap Farrow interpolation and an exact
       rotation, per output, within 1.7 LSB plus π/4096 of the amplitude
     - ``make test-ingress`` (check.py)
     - Worst 2.3 LSB against a 2.9 LSB bound
   * - Error against the ideal signal within the kernel error computed for the tones present,
       plus input rounding
     - ``make test-ingress`` (check.py)
     - -56 to -38 dB for tones, -37 dB for noise up to 0.2 fs, -34 dB up to 0.416 fs
   * - Whole band at ±100 ppm within 2 dB of the design figures (-32.0 dB whole, -36.7 dB for
       the part that changes with ``mu``)
     - ``make test-ingress`` (check.py)
     - -32.5 and -32.9 dB whole, -36.4 and -36.8 dB changing with ``mu``
   * - Mode and guard detected for all eight combinations, automatically and with every kind of
       forcing, at 10 dB SNR with an echo of 0.3 to 0.7 amplitude at up to G/4, carrier offset
       up to ±8.45 carriers, a reset in mid-stream, two samples in one slot now and then
     - ``make test-gisync`` and ``make test-gisync2`` (two branches)
     - All detected within 4 to 5 symbols (6 with the reset after two symbols)
   * - Every ``o_sym_start`` within G/8 early or G/8 plus the echo delay late of the first
       useful sample of the direct path, none skipped or doubled, and at most one move of the
       schedule after detection in a static channel, with ``i_backoff`` at 16
     - ``make test-gisync``, ``make test-gisync2``
     - Worst 33 samples early (8K 1/4) and 2 late with one branch, 44 early (8K 1/4) and 3
       late with two. No move in the 32 static scenarios
   * - After the whole channel comes earlier in mid-symbol by more than ``i_backoff`` (16) and
       less than G/8 (2K 1/4 by 60 samples, 8K 1/8 by 120 and 8K 1/4 by 240, an echo of 0.5),
       every start from 13 symbols after the step at most ``i_backoff`` + G/32 after the first
       useful sample, with at most two moves more than in a static channel
     - ``make test-gisync``, ``make test-gisync2``
     - Latest start 0, 2 and -4 samples after the first useful sample with one branch, -2, 1
       and -7 with two
   * - With ``TAP_CAP`` 0 and ``BACKOFF`` 16, a channel that comes earlier in mid-symbol by more
       than ``BACKOFF`` and less than G/8 (2K 1/8 by 22 samples, 2K 1/4 by 56, an echo at -3 dB
       and 12 samples, 25 dB SNR): every output of the sent records from 17 after the step on at
       the 15 dB bound, and every output equal to the model
     - ``make test-early_step_2k_g8``, ``make test-early_step_2k_g4``
     - Window 20 and 40 samples earlier, 18.81 and 18.76 dB lowest on the judged records after
       the step
   * - ``o_frac_cfo`` within 0.05 carrier spacing (3,277 LSB) of the fractional offset, valid
       as ``o_det_valid`` rises and at every later start
     - ``make test-gisync``, ``make test-gisync2``
     - Worst 798 LSB (0.012 spacing)
   * - No detection on noise alone or on a signal forced to the wrong guard
     - ``make test-gisync``, ``make test-gisync2``
     - None
   * - The same checks with an echo of 0.85 to 0.95 amplitude at G/4 to G/2
     - ``make test-gisync_echo``
     - All detected within 4 to 5 symbols (7 with the reset), starts at worst 7 samples early
       and 48 late (echo 810), offset error at worst 1,100 LSB, one move in 7 of the 16
       scenarios
   * - The same checks with an echo of 0.85 to 0.95 amplitude at G/2 to G
     - ``make test-gisync_echo_long``
     - All detected within 4 to 5 symbols (7 with the reset), starts at worst 10 samples early
       and 70 late (echo 622), offset error at worst 1,760 LSB, one move in 6 of the 16
       scenarios

With an echo late in the guard, the 64-sample window of 2K 1/32 is the weak case. Its top sinks
to a ratio of about 0.6, and its offset error (1,760 LSB in the first scenario of
``make test-gisync_echo_long``) comes closest to the tolerance.

Scenario 9 of ``make test-gisync_echo_long`` (2K 1/16, an echo of 0.87 at 124 samples) is the
reason the short guards keep the peak. With the rise its first start landed 17 samples early
against the limit of 16, and with the peak it lands 3 samples late. The sampling offset is not
applied to the
``vb_gisync`` test signals. The test compares every 8-bit delay-line sample and every correlator
input with a bit-exact model of the Correlation section. The moving sums, peak picking, angle
and quality have no bit-exact model yet, so those checks are against the transmitted truth with
the tolerances above.
