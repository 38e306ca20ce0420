Acquisition and tracking loops (vb_loops)
=========================================

``vb_loops`` turns the guard correlator's detection and the pilot unit's
per-symbol metrics into everything that keeps the receiver on the signal: the
NCO and Farrow settings of every ``vb_ingress``, the FFT window starts, the
final descriptor of each measured symbol (tag, pilot phase, epoch and frame
fields), lock and lock loss, and the TPS bits. There is one instance for all
branches, because the branches share the tuner and the ADC clock.

The unit is built from ``vb_loops`` (acquisition, descriptors, lock),
``vb_loops_meas`` (reduction of the metrics over the branches),
``vb_loops_cordic`` (vectoring, one micro-rotation per cycle),
``vb_loops_pi`` (one loop filter, instantiated for carrier and sampling
offset), ``vb_loops_window`` (window timing), ``vb_loops_place`` (the tap
list and the interpolation centre) and ``vb_loops_tps``. Widths,
gains and the state codes are in ``vb_loops_pkg``.

Normal operation
----------------

Every window that ``vb_loops`` starts is captured and transformed by the
sequencer, which then hands over the pilot unit's measurement with
``i_meas_valid`` and the window descriptor. We reduce the metrics, decide, and
answer with ``o_meas_ack``, ``o_meas_keep`` and the final descriptor
``o_meas_desc``. This takes about 60 cycles per symbol and happens before the
sequencer extracts anything of the symbol, so a slip is corrected before any
carrier is taken against the wrong pilot map. The metrics must stay valid from
``i_meas_valid`` to the ack, which the pilot unit guarantees by holding its
results until its next measurement starts.

In tracking every measured symbol is kept. Its tag continues the tag count,
its pilot phase is checked, the carrier and sampling loops are updated, its
TPS bit is written, and it counts towards lock or lock loss.

Acquisition
-----------

.. list-table:: Acquisition states (``o_acq_state``)
   :header-rows: 1

   * - Code
     - State
     - Leaves when
   * - 0
     - ``COLD``
     - ``i_run`` is high (the receiver is enabled)
   * - 1
     - ``DETECT``
     - ``i_det_valid`` is high after having been low since the state was entered
   * - 2
     - ``ALIGN``
     - the window timing is armed (next cycle)
   * - 3
     - ``ICFO``
     - two consecutive clean symbols have been measured
   * - 4
     - ``PHASE``
     - a clean symbol whose phase is not refused has been measured
   * - 5
     - ``SFO``
     - two consecutive clean symbols, and at least ``MEAS_SYMBOLS`` measured since detection
   * - 6
     - ``TRACK``
     - lock loss, or ``i_run`` low

On detection we latch mode and guard (``o_mode_valid`` rises), load the NCO
with the fractional offset and arm the window timing. In ``ICFO`` the integer
offset ``v`` of the winning metric is added to the NCO. If ``v`` is 0 the same
symbol also gives the pilot phase and ``PHASE`` is skipped, unless that phase
is refused (see "Measurement reduction"). In ``SFO`` the
first sampling offset is added to the Farrow rate, and tracking starts.

A measured symbol is clean if its window started after the last NCO or Farrow
load. The window open at the time of a load has samples from both settings, so
it is not used, and differential metrics also need the symbol before to be
clean. Measurement-only symbols are acknowledged with ``o_meas_keep`` low.
If tracking is not reached within 32 measured symbols, acquisition restarts
without a lock-loss event.

With an integer offset the symbols after the first window run as follows
(counting the windows from 0): the offset is found in window 1, window 2 is not
clean, the phase comes from window 3 and the sampling offset from window 4,
and window 5 is the first kept symbol. Windows 5, 6 and 7 fill the data delay,
and window 5 is output during the job list of window 8. Detection by the guard
correlator comes first, so the first carrier leaves about eleven symbols after
the signal appears. ``make test-loops`` checks that tracking starts within
eight windows.

Measurement reduction
---------------------

A branch is included when it passes the lock ratio (see the lock section
below). When no branch does, all are included. A symbol is good when at least
one branch passes. ``o_branch_ok`` shows the last symbol's branches.

Over the included branches we sum the four phase energies ``E[p]`` (33 bits
unsigned), the four coherent pilot correlations ``C[p]`` (34 bits signed, each
part), the CPE correlation and the slope correlation (33 bits signed, each
part), the TPS metric (33 bits signed) and, for every offset, the
integer-offset metric (33 bits unsigned). Summing complex correlations weights
each branch by its signal, and none of these sums can overflow.

* The pilot phase is decided twice and the coherent decision takes precedence.
  Both search four values in the same way: values 0 and 1, and 2 and 3, are
  compared first, then the two winners. The higher index wins only if it is
  strictly larger, so ties go to the lower index. The runner-up is the loser
  of the winning pair if it is strictly larger than the other pair's winner,
  and that winner otherwise.
* The coherent decision compares the ratios ``Q[p] / E[p]`` of the magnitudes

  .. code-block:: text

     Q[p] = max(|C[p].re|, |C[p].im|) + (min(|C[p].re|, |C[p].im|) >> 1)

  (35 bits unsigned, between 1 and 1.118 times ``|C[p]|``) to the class
  energies. No division is done. The ratio of ``a`` is larger than that of
  ``b`` when ``Q[a] * E[b] > Q[b] * E[a]``, with exact products. The winner
  ``pc`` is clear when ``Q[pc] * E[r] >= 2 * Q[r] * E[pc]`` for the runner-up
  ``r`` and ``5 * Q[pc] >= 2 * E[pc]``.
* The energy decision searches ``E[p]``. Its winner ``pe`` is clear when
  ``4 * E[pe] >= 5 * E[runner-up]`` (35-bit compare).
* The pilot phase ``p`` is ``pc`` and is clear when the coherent winner is
  clear. Otherwise ``p`` is ``pe`` and is clear when the energy winner is,
  unless it is refused.
* An energy winner is refused when ``E[pe] >= 4 * E[w]`` (35-bit compare),
  where ``w`` is the class with the least energy. The rule is the same in
  acquisition and in ``TRACK``.
* On a refused symbol in ``TRACK``, ``p`` is the symbol's expected phase
  ``x`` (see "Symbol numbering") and clear when ``x`` has the largest ratio
  (``pc`` is ``x``, without the coherent compares). Otherwise ``p`` stays
  ``pe`` and is not clear, so the symbol is no slip. If ``p`` differs from
  ``x`` the symbol counts as bad for lock but leaves the good run as it is
  (see "Lock"). In acquisition the phase of a refused symbol is not taken,
  and ``PHASE`` waits for the next one.
* The integer offset ``v`` is found by scanning ``j`` from ``8 - R`` to
  ``8 + R``, with ``R = min(ACQ_CTRL.CFO_RANGE, 8)``, one index per cycle. An
  index replaces the best only if strictly larger, so ties go to the most
  negative offset. ``v = j - 8``.
* The CPE angle ``t`` and the slope angle ``a`` are the angles of the two
  summed correlations, in units of 2π/2^16.

The sent class holds scattered pilots only, so its ratio is close to the
channel's correlation over 12 carriers, which is 1 for an echo at any multiple
of N/12. Noise of the data carriers' power lowers it to 16/25, and noise of
the pilots' own power to 1/2. A data class
reaches about the inverse square root of its pair count (1/12 in 2K). Taking the
ratio rather than ``Q`` alone keeps the decision right when the echo leaves
the sent class with the least energy. Where the channel's correlation over 12
carriers is small (an echo near N/24 of similar power, or a long dense
channel) no class is clear and the energies decide, and in those channels
the class energies stay balanced.

Behind an echo of about the main path's power at exactly N/12 the class
gains differ by 20 dB and more. When the class in the notch is sent at low SNR,
its pilots sink into the noise, its ratio falls under 2/5, and the largest
energy belongs to a data class at the peak. That is why such an energy
winner is refused. At equal gains the boosted pilots give the sent class
16/9 of a data class's energy, so a gap of four times or more comes from the
channel and says nothing about the phase. We compare with the weakest class
rather than the expected one, because after a symbol lost or repeated
upstream the sent class can lie in the notch while the expected class does
not. The data class at the peak then holds only 1.5 to 3.5 times the
expected class's energy and would be taken as a clear slip to a third phase.
A real slip in such a channel is still found by the coherent winner, because
the classes outside the notch keep a high ratio. The expected class is kept
on a refused symbol only when its ratio is the largest. Otherwise the symbol
is bad for lock, so a slip that is never found still ends in a lock loss. A
phase that is merely not clear is still taken in acquisition, as a signal
without pilots must reach ``TRACK`` and lose lock there.

For example, in 2K with QPSK behind an echo of -1.2 to -1.8 dB exactly
2,048/12 samples late at 10 dB SNR, the decision without the refusal took
1,342 false slips in 20,000 symbols and the decision with it none, and 46
of those symbols counted as bad. Acquisition would have taken a wrong phase
on the same 1,342 symbols, and now takes none. A real slip was found on its
first symbol equally often by both (93.3% behind that echo, where the sent class lies in
the notch on some symbols, and 99.2% to 100% in flat channels, behind echoes
near N/24 and in the long channels of the random set), all in
``make test-py_phase_tracking``.

The same check puts the sent class within 45 degrees of the notch of an
echo of -1.60 to -1.49 dB exactly 2,048/12 samples late, in 2K with QPSK at
10 dB SNR, and judges the first symbol after a symbol lost or repeated
upstream. With the refusal against the expected class, 5,135 of 20,000 such
symbols took a third phase, each followed by a second slip. With the
refusal against the weakest class none does. The first symbol is right and
clear on 74.3% of them, and on the others it is bad and keeps the old
expected phase, so the slip is taken on the next symbol. That first symbol
therefore leaves against the old pilot map, once per event.

The phase is used in ``ICFO`` when ``v`` is 0, in ``PHASE`` after the NCO has
taken ``v``, and for the slip test in ``TRACK``, so every use comes after the
integer offset is found to be 0 or removed. A symbol measured with an integer
offset left has no class whose signs line up, its coherent winner is not
clear, and the energies decide as before. In ``ICFO`` with ``v`` not 0 the
phase is not used.

The angle of ``(x, y)`` is computed by vectoring on 35-bit signed values. If
``x < 0``, ``x`` and ``y`` are negated and ``z = -32,768``, otherwise
``z = 0``. Then for ``i`` = 0 to 15, with arithmetic shifts,

.. code-block:: text

   if y >= 0:  x, y, z = x + (y >> i), y - (x >> i), z + A[i]
   else:       x, y, z = x - (y >> i), y + (x >> i), z - A[i]

   A = 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0

and the angle is ``z`` modulo 2^16 as a signed 16-bit value. ``A[i]`` is
atan(2^-i) rounded to 2π/2^16. In the unit test the result stays within four
LSB of the exact angle.

Symbol numbering
----------------

The window descriptor carries the raw window count ``w``, which counts every
window started since reset, dropped ones included. At the ack we set

.. code-block:: text

   tag      = w + adjust                 (16 bits, wrapping)
   expected = (tag + phase_offset) mod 4

``phase_offset`` is set during acquisition so that ``expected`` is the measured
phase of that symbol, and ``adjust`` starts at 0. In tracking, on a good
symbol, a measured phase ``p`` different from ``expected`` is a slip of
``s = (p - expected) mod 4`` symbols when ``p`` is clear: ``tag`` and
``adjust`` both grow by ``s``, ``o_slip`` pulses, and frame sync is cleared.
A mismatch whose ``p`` is not clear is no slip, and the symbol counts as bad
for lock. A symbol that no branch passes is never taken as a slip, because in
a silent window the four classes tie in both decisions and ``p`` reads 0. An inserted
symbol therefore moves the tag forward by 3.

We need the margin because a deep fade still passes the lock ratio. In 2K at
0 dB SNR, with the energy decision alone, the wrong class has the largest
energy on about 3 symbols in 1,000
(613 of 200,000 in ``make test-py_phase_margin``, 115 at 1 dB), and each of
them would be a false slip that moves the tag for good. No
wrong class won by a quarter in those runs, while at 10 dB SNR the right class
was clear on all 10,000 symbols, so a real slip is still found. A real slip
that is not clear (below about -3 dB SNR on average) gives bad symbols
instead, and lock falls after ``LOSS_SYMBOLS`` of them.
A dropped window shows as a step of 2 in ``w``. The descriptor's pilot phase
is ``expected`` after the slip correction.

A kept symbol follows a gap when it is the first kept symbol since tracking
started, or when its tag is not the last kept tag plus one. It starts a new
epoch when it is the first kept symbol since tracking started, or when more
than 8 windows have passed since the last kept symbol while the trusted slope
of the timing ramp has taken fewer than 8 updates (see "Timing ramp" for the
bound). Any other gap left by windows that the receiver dropped itself keeps the epoch,
however young the epoch is, because the tags say exactly how many symbols are
missing and the pilot store bridges such a gap (see the pilot-store chapter,
section "Epochs").

A slip keeps the epoch as well. After a real slip the corrected tag counts
the symbols in between exactly, so the pilot store bridges it as it bridges a
drop. A symbol lost upstream gives a tag step of 2 and a repeated one a step
of 4, each plus the windows dropped around it. For example, with every other
window dropped the kept tags before a lost symbol carry phases 0 and 2 and
those after it phases 1 and 3. A slip that started an epoch would leave the
new epoch with two phases for as long as the drops last, and no grid would
ever be whole.

The cost is a false slip, which now writes pilots of a wrong class into a
live epoch. The false symbol is lost under any rule, because its pilots and
data are taken from the wrong carriers. Its pilots also enter the grids of
the three symbols stored before it, as their pseudo-pilots on its class, and
of the symbols after it until a symbol of the right numbering rewrites that
class. In ``make test-py_drop_epoch`` at 30 dB behind the echo at 205 samples
and ``TAP_CAP`` 0, a false slip of 1, 2 or 3 followed by its correction costs
one or two more outputs under 15 dB without drops, where a new epoch at each
slip costs none. With every other window dropped a false slip of 1 or 3
costs every later output while the drops last under either rule (all 12 in
the run, and one before the slip as well when it keeps the epoch). A false
slip of 2 there costs none when it keeps the epoch and all 12 when it starts
one. False slips are rare (none in 200,000
symbols at 0 dB in ``make test-py_phase_margin`` and none in 20,000 behind
an echo at N/12 in ``make test-py_phase_tracking``), while a real slip under
drops loses every later output when it starts an epoch.

An epoch that starts under sustained
drops therefore collects its four pilot phases over the kept symbols that
follow, and the sequencer decides from those phases whether a grid is whole
(see the sequencer chapter, section "Whole grids"). The epoch counter (4 bits)
grows by one at every new epoch and at every restart, and the descriptor
carries its value after the increment. The window descriptor's own epoch and
pilot phase are predictions and are replaced at the ack. ``win_offset``,
``mode`` and ``guard`` are passed on unchanged.

Common phase
------------

``o_cpe`` is the phase that the extraction of the acknowledged symbol removes,
in units of 2π/2^16. It is the sum, modulo 2^16, of the CPE angles ``t`` of the
kept symbols of the epoch, so every symbol of an epoch is turned back to the
phase of the epoch's first symbol. A kept symbol that starts an epoch sets it
to 0, and a kept symbol that is not clean leaves it unchanged. The CPE angle
compares a symbol with the previous measured symbol, so for a symbol after
dropped windows or a slip it spans the whole gap, and adding it keeps the sum
right across the gap. It changes before
the ack, so it is stable for the whole extraction.

Timing ramp
-----------

``o_ramp`` is the phase slope across the band that the extraction of the
acknowledged symbol removes along with ``o_cpe``, in units of 2^-28 of a turn
per carrier (28 bits, wrapping). It turns every symbol of an epoch back to the
sample timing of the epoch's first symbol, as ``o_cpe`` does for the phase.
We need it because the sampling loop leaves a rate error for some symbols
after acquisition, and the pilot store then combines pilots whose timing
drifts apart. For example, ``acq_8k`` at -86 ppm was left with 9.5 ppm, which
turns the band edge by 0.2 rad per symbol, and its first output symbol, which
holds pilots of the three symbols after it, reached 12.4 dB instead of about
20 dB.

The ramp advances by one step per kept symbol, and a step is either the
symbol's measured slope or a prediction. A symbol's slope ``a`` spans the
``g`` symbol periods since the last kept symbol, counted by the raw window
count ``w`` (so a gap of dropped windows counts, and the tags that a slip
adds do not). We predict it from the trusted slope ``S``, a per-period slope
angle kept with 3 bits below the angle's LSB, and unwrap the measured angle
around the prediction:

.. code-block:: text

   pred     = (S * g + 4) >> 3                     S in units of 2^-3 of the angle LSB
   residual = (a - pred) mod 2^16, taken as signed
   A        = pred + residual                      unwrapped slope angle
   step(x)  = (x * INV_D[mode] + 128) >> 8         INV_D = 1374 in 2K, 304 in 8K

``INV_D`` is ``round(2^20 / D)`` with the centroid distance ``D`` above, so
``step(A)`` is the measured change of phase per carrier. The products are
taken modulo 2^36 before the shift, which gives the 28-bit ramp exactly. With
``g = 1`` and a usable slope ``A`` equals ``a``. ``S`` moves towards the
slope that the sampling loop takes, at the ack where the loop takes it:

.. code-block:: text

   S = S + ((a_taken * 8 - S + 4) >> 3)

and is cleared by the acquisition load of ``o_sfo``, a restart and a stop.

A slope goes into the ramp for good only once the next kept symbol confirms
it, as the sampling loop waits for its slope. Two ramp values are kept: the
output ``R`` with the symbol's own step, and ``R_alt`` with the predicted
step ``step(pred)`` in its place. At every kept symbol, with ``u`` its slope
usable for the ramp (see "Slopes that the loops refuse" below):

.. list-table:: Ramp update at a kept symbol
   :header-rows: 1

   * - Symbol
     - Base ``B``
     - New ``R``
     - New ``R_alt``
   * - starts an epoch
     - (none)
     - 0
     - 0
   * - not clean
     - ``R`` if the last symbol's slope is pending and ``u``, else ``R_alt``
     - ``B``
     - ``B``
   * - any other
     - as above
     - ``B + step(A)`` if ``u`` and the last kept symbol's slope was usable
       or the symbol not clean, else ``R_alt``
     - ``B + step(pred)``

A slope is pending when it went into ``R``. So the extraction of a symbol
still gets the symbol's own slope at once, as it would without the
confirmation step, and only the value carried on to later symbols waits. A
symbol that is not clean spans a load, so its slope counts as usable for the
next symbol's condition. ``o_ramp`` is ``R`` and changes before the ack, like
``o_cpe``.

We need the confirmation because a step of the channel delay mixes both
delays into two symbols, the one the step falls in and the next. Their
slopes keep part of the pilots' agreement, and one of them can pass both
tests of the refusal rule with its angle off by a few thousand LSB. Where the
step falls a fraction ``f`` into the window, the first keeps about ``1 - f``
of the agreement and the second about ``f``, so at most one of them passes
7/8 of it, and neither is confirmed. The ramp
takes the predicted step for both, and after the window has followed the
step the extraction sees the channel as before. In ``make
test-py_timing_ramp`` (300 steps at 30 dB for each case), 2K 1/4 with paths
at 0 and 17 samples (-9 dB) and a step 43 samples later, with a window margin
of 24 samples, keeps a median drift of 0.0031 samples and at most 0.0145,
where a ramp that adds every usable slope at once keeps a median of 0.0069
and up to 0.147 (41% of the steps over 0.02 samples). With 2K 1/8, paths at
0 and 11 samples and a step 36 samples earlier, the figures are 0.0027 and
0.0154 against 0.0036 and 0.132. The bound of the check is 0.02 samples, which
turns the 2K band by 0.030 rad RMS, 30 dB under the signal. What is left is
the noise of the pilots of the symbols just before and after the step, which
the sum of the slopes no longer cancels. In ``delay_step_62_2k`` the outputs
after the step read 28.64 dB and above (the bound is 25.34 dB).

A steady residual is followed as before, because every symbol whose slope
and the one before are usable adds its own slope. In ``make
test-py_timing_ramp`` the largest error against the true drift over 29
symbols is the same as that of a ramp without confirmation in every case
run: 0.105 samples in 8K
1/4 at 9.5 ppm and 30 dB (the acquisition residual of ``acq_8k``), 0.070 in
2K 1/4 at 9.5 ppm, and 0.143, 0.118 and 0.129 samples at 12 ppm and 10 dB in
8K 1/4, 2K 1/32 and 2K 1/4. These errors are the few percent by which the
slope metric misreads a drift (see the gears below).

After dropped windows the slope angle holds the drift over the whole gap,
and alone it is known only modulo one turn, ``N / D`` samples (2.68 in 2K,
2.38 in 8K). The unwrapping stays right while the drift that the prediction
misses over the gap stays under half a turn:

.. code-block:: text

   g * P * |r - s| < N / (2 D)        1.34 samples in 2K, 1.19 in 8K

where ``r`` is the residual rate and ``s`` the rate that ``S`` stands for,
both as a fraction of the sample rate, and ``P`` is the symbol period in
samples. Past it the ramp would be a whole turn across ``D`` carriers off
for the rest of the epoch. The epoch logic can rely on the ramp across a gap
of any length where this holds, which is the case once the sampling loop has
taken slopes for a few symbols and ``S`` has followed them. In
``make test-py_timing_ramp`` a steady 9.5 ppm at 30 dB (which the sampling
loop would remove, so the test is harder than tracking) with ``S`` trained
over the 23 kept symbols before the gap was bridged over 120 tags in 2K 1/4 (a drift of 3.53
samples, ramp within 0.45 samples of it) and 40 tags in 8K 1/4 (6.32
samples, within 0.36), and 2 ppm at 10 dB over 40 tags in 2K 1/4 stayed
within 0.11 samples. The error grows with ``g`` because the slope metric
reads the drift a few percent off. Without a trained ``S`` (the first kept
symbols of tracking) the prediction is 0 and the bound is the old one: a
residual of 14.5 ppm over 8 tags in 8K 1/4 and 65 ppm in 2K 1/4. So a gap of
more than 8 windows starts an epoch until ``S`` has taken 8 updates since it
was cleared, and keeps it from then on (see "Symbol numbering"). ``make
test-loops`` runs a stall of 9 windows on either side of that point.

One slope at 10 dB SNR scatters by 547 to 788 LSB of angle in 2K (9.7 to
15.3 ppm over the guards) and 292 to 492 LSB in 8K (1.0 to 2.1 ppm), in
``make test-py_timing_ramp``. That is why ``S`` averages over the loop's
slopes instead of taking the last one, whose noise times ``g`` would
reach half a turn after about 40 tags in 2K.

Carrier and sampling loops
--------------------------

The discriminators are the two angles times a gain that depends on the guard
interval (and, for the slope, on the mode). The products are signed 30-bit:

.. code-block:: text

   Pc = t * CFO_GAIN[guard]              CFO_GAIN = 248, 241, 228, 205
   Ps = a * SLOPE_GAIN[mode][guard]      2K: 5331, 5174, 4886, 4398
                                         8K: 1180, 1145, 1082, 973

for guard 1/32, 1/16, 1/8 and 1/4. ``CFO_GAIN`` is 256 N / (N + G), so
``Pc >> log2 N`` is the NCO error per sample in 2π/2^24 for a CPE step ``t``
over one symbol period. ``SLOPE_GAIN`` is 2^22 N / ((N + G) D), where ``D`` is
the distance between the centroids of the two halves of the slope metric
(763 carriers in 2K, 3,447 in 8K, from the pilot unit's chapter), so
``Ps >> 8`` is the rate offset in 2^-30.

Both loops use the same filter. An update with error ``e`` and base shift
``b`` does

.. code-block:: text

   rs(e, s)   = e                          if s = 0
              = (e + 2^(s-1)) >> s          otherwise (arithmetic)
              = e << -s                     if s < 0
   integrator = sat(integrator + rs(e, b + KI_SHIFT - 16), 2^16 L)
   output     = sat(rs(integrator, 16) + rs(e, b + KP_SHIFT), L)

where the new integrator is used for the output, ``sat(x, m)`` clips
symmetrically to ±m and ``L = 2^(W-1) - 1``. The integrator keeps 16 bits
below the output LSB, so an error too small to move the output still adds up.
Without them the sampling loop ignored any residual below about 0.5 ppm for
good, and the timing ramp grew without bound. ``W`` is 24 for the carrier
loop (``o_cfo``) and 32 for the sampling loop (``o_sfo``). The carrier loop takes ``e = Pc`` and
``b = log2 N`` (11 or 13), the sampling loop ``e = Ps`` and ``b = 8``. The
hardware computes ``rs`` as ``((e >> (s - 1)) + 1) >> 1``, which is the same.
The gains are ``CFO_LOOP`` and ``SFO_LOOP``. With ``KP_SHIFT`` = 0 a
discriminator step is corrected in full by the next symbol.

The carrier loop is updated by a tracked symbol that is clean, does not follow
a gap and does not end in a lock loss. The sampling loop takes the slope of
such a symbol one symbol late, at the ack of the next kept symbol, and only
when the slopes of this symbol and of the kept symbols just before and after
it are all usable (see "Slopes that the loops refuse" below). The outputs
change within eight cycles of the ack.

After its acquisition load the sampling loop shifts its integral gain down
in gears. Update ``k`` after the load (``k`` = 1 for the first) uses
``min(KI_SHIFT, floor(log2 k))`` in place of ``KI_SHIFT``, so the first
update goes into the integrator whole, the next two with half weight, the
four after them with a quarter, and so on until the programmed shift is
reached (after 1,024 updates with the reset ``KI_SHIFT`` of 10). The count
restarts at every acquisition load and restart, and stops at gear 31. Only
the updates that the loop takes are counted. The gear only serves the
integrator. The proportional term always uses ``KP_SHIFT``.

The first update is taken whole because the load is measured at the full
offset, where the phase spread within each half of the band makes the slope
metric read several percent off (11% low at -86 ppm in 8K, 7% high in 2K).
At the normal gain that residual took hundreds of symbols to go, while the
timing ramp followed it. A single symbol's slope is noisy, though, and the
gears are there so that its noise does not stay in the integrator. In
``place_drift_2k`` (``make long``) at 60 ppm, with the loop updates printed
from a copy of the RTL, the slope of a tracked symbol scattered by 2.2 ppm
(one standard deviation over 44 updates). With only the first update taken
whole, the loop kept the 1.6 ppm of noise in that one measurement, and
because the integrator at ``KI_SHIFT`` = 10 moves by 1/1,024 of the measured
error per update, the timing ramp grew by about 0.0034 samples per symbol at
first. With the gears the integrator is close to the mean of the
measurements so far, and its error falls with the square root of their
number.

The acquisition loads set the output to one value and the integrator to that
value times 2^16:

.. code-block:: text

   detection:  o_cfo = (F + 2^(s-1)) >> s,  F = i_frac_cfo, s = log2 N - 8
   ICFO:       o_cfo = o_cfo + v * 2^(24 - log2 N)
   SFO:        o_sfo = o_sfo + ((Ps + 128) >> 8)

None of these sums can leave its width for offsets within the specification's
range. Restart and ``COLD`` clear both loops to 0.

``o_cfo`` is the phase step that ``vb_ingress`` removes from each sample, and
``o_sfo`` the rate offset it applies. A positive CPE angle raises ``o_cfo``
and a positive slope angle raises ``o_sfo``. These signs follow the
definitions of the front-end and pilot chapters and need the top-level
acquisition test to confirm them.

Slopes that the loops refuse
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A slope is usable when both of these hold:

.. code-block:: text

   16 * sum(Q) > 7 * sum(P)              over the included branches
   -2^24 <= Ps < 2^24                    Ps = a * SLOPE_GAIN[mode][guard]

``Q`` and ``P`` are the lock quality and power of each branch (see "Lock
ratio"), summed over the branches that the measurement reduction includes.
Two identical symbols give ``Q = P / 2`` at zero common phase, so the first
test asks for 7/8 of that agreement. The second limits the rate that the
slope reads to ±65,536 in units of 2^-30 (about 61 ppm). A refused slope
does not move the sampling loop, and the timing ramp takes its predicted
step in its place. The carrier loop and
``o_cpe`` do not look at it.

The test applies to the tracking updates of the sampling loop and to the
timing ramp. The acquisition load of ``o_sfo`` takes the slope of its symbol
unchecked, because an offset of up to ±100 ppm reads above the rate limit
before the load (``Ps`` is about 1.64 × 2^24 at 100 ppm).

For the ramp the rate limit is scaled by the periods ``g`` since the last
kept symbol (see "Timing ramp"), because the slope of a symbol after dropped
windows holds the drift over all ``g`` periods of the gap:

.. code-block:: text

   -m * 2^24 <= Ps < m * 2^24              for the ramp, m = min(g, 8)

A real residual of 30 ppm, for example, reads about 90 ppm after a gap of
two dropped windows (``g = 3``). The unscaled limit would refuse it, and the
ramp would then take the prediction for that symbol. Beyond 8 periods the
angle can hold any value of the turn, and the unwrapping of "Timing ramp"
decides. The sampling loop takes only symbols that follow no gap, so its
limit stays unscaled. In logic the test compares the bits of ``Ps`` above
bit 24 with ``±m``.

We need this because a step of the channel delay, such as a change of
transmitter, is no sampling offset. A sampling offset turns the continual
pilots a little more on every symbol, while a step of ``d`` samples turns them
by ``d (k - c) / N`` turns, many turns across the band for any step of more
than a sample or two. The sums over each half of the band then lose their
agreement, and the slope angle lands anywhere on the turn. Before this rule
the loop read such an angle as a rate, and in the first 1,024 updates after
the acquisition load the integral gear turned it into thousands of LSB of
``o_sfo``.

The rate limit alone does not catch steps. A slope spread evenly over the
turn passes it with a probability of ``2^9 / SLOPE_GAIN`` (12% in 2K 1/4,
53% in 8K 1/4), and a step inside a window mixes both delays into the two
symbols around it, whose slopes keep part of their agreement and read
smaller angles. ``make test-py_slope_step`` simulates the continual pilots
of 2K 1/4 with paths at 0 and 4 samples and steps of 62 to 119 samples at
30 dB SNR. The rate limit alone passes 58% of the slopes that a step
touches, and the agreement test refuses most of the rest. One of the two
mixed symbols can still pass both tests with its slope off by a few
thousand LSB of angle, which is why the loop also waits for the neighbours.
With the whole rule the integrator at gear 4 (updates 16 to 31 after the
load) moves by at most 210 LSB over
1,000 steps, against a median of 8,754 and a maximum of 34,299 with the old
rule (8K 1/4 with steps of 62 to 476 samples: at most 23 LSB, against up to
7,716).

A real offset passes. After the acquisition load the residual is about a
tenth of the offset at most (see the gears above), far inside the rate
limit, and at 10 dB SNR, the lowest the requirements name, the continual
pilots agree to about 0.94 of full agreement. In
``make test-py_slope_step`` a residual of 12 ppm at 10 dB SNR loses none of
740 slopes in 2K and 222 in 8K, and the slopes taken read the offset within
0.4 ppm, while one 2K symbol's slope scatters by 12 to 14 ppm.

The agreement test also refuses symbols in which the channel itself changes
fast. With two equal paths at plus and minus a Doppler frequency at 30 dB
SNR, the loop takes every slope up to 150 Hz in 2K 1/4 and 50 Hz in 8K 1/4,
19% at 72 Hz in 8K and none from 100 Hz in 8K (``make test-py_slope_step``).
While slopes are refused, ``o_sfo`` holds its value and the ramp advances
by the predicted step. Below about
6 dB SNR the pilots fail the agreement test as well, while lock can still
hold.

Window placement
----------------

Window starts are counted in accepted samples (``i_valid``). The symbol period
is ``P = N + G`` with ``G = N >> (5 - guard)``. When the timing is armed, the
first ``i_sym_start`` from the guard correlator is taken as sample
``BACKOFF`` of a window, so the first window starts ``P - BACKOFF`` samples
later and every window opens ``WIN_CTRL.BACKOFF`` samples before the useful
part, inside the guard interval. ``o_win_start`` is asserted with the
``i_valid`` of the first sample of a window.

Every period carries a move ``m``, and the period lasts ``P + m`` samples, so
the next window starts ``m`` samples later. The window offset
``o_win_offset`` starts at 0 when the timing is armed and adds every move
modulo N when its period ends (a later window reads positive). It goes into
each window descriptor. Moves are whole samples and change only at symbol
boundaries. Two rules choose ``m``: the guard correlator until the first tap
list arrives, and the tap list from then on.

Guard-correlator tracking
~~~~~~~~~~~~~~~~~~~~~~~~~

Each ``i_sym_start`` at window sample ``c`` gives ``d = c - BACKOFF``, less
``P`` when ``d >= P/2`` (``P/2`` rounded down). The move of the next period
becomes ``d`` clipped to ±G/4, and the start seen in that next period is not
judged, because its window has not moved yet. A later start in the same period
replaces the move. This rule is in charge after arming, and again whenever the
tap cap is 0.

The guard correlator holds its schedule still unless the channel really moves,
so the window follows it in one step. It reads ``BACKOFF`` as well and moves
its schedule for every channel that comes more than ``BACKOFF`` samples earlier
(front-end chapter, Timing, offset and quality), so a window that such a step
leaves after the first useful sample opens before it again within about 14
symbols. We apply the move to the next period
rather than the current one because a start can arrive in the last samples of
a period, after the current period could still be shortened. For example, in
2K with a 1/8 guard and ``BACKOFF`` = 16, a start at window sample 2,300 gives
2,284 less P = 2,304, so ``d = -20``. The period after it lasts 2,284 samples,
and from the window after that on the starts fall at sample 16 again.

The tap list
~~~~~~~~~~~~

Every grid search (step 5 of the job list) reports its committed taps one at
a time on ``i_commit`` with the delay ``d``, an index of the inverse transform.
The search covers ``S`` samples around the centre ``τc`` it was given
(``S`` = 683 in 2K and 2,731 in 8K), so we turn ``d`` into a delay after the
window start of the searched symbol:

.. code-block:: text

   s = τc - floor(S/2)
   p = s + ((d - s) mod N)

A pre-echo therefore reads negative even though the transform holds it at the
end of its buffer. Each branch keeps its earliest and latest ``p`` and a count.
When the search has ended on every branch, the branches that pass the lock
ratio (all of them when none passes, as in the
measurement reduction) and that committed a tap are merged into one list: the
earliest tap ``e``, the latest tap ``l`` and the number of taps. The list is
tagged with the searched symbol's tag, epoch, window offset ``W``, mode and
guard.

The list is empty after reset and is emptied at the start of every grid
search, at every restart (lock loss or an acquisition that gives up), when the
receiver stops, and for as long as the tap cap that the job list uses is 0. A
search that commits no tap leaves it empty. A search that was running when the
list was emptied by a restart is ignored when it ends, so a list can never
describe a symbol of an earlier acquisition or of the other mode. A symbol
whose grid is not whole runs no grid search (see the sequencer chapter,
section "Whole grids"), so it leaves the list, the target and both centres
as they are.

Placement from the list
~~~~~~~~~~~~~~~~~~~~~~~

A new list sets the target offset

.. code-block:: text

   T = (W + e - MARGIN) mod N

which is the window offset at which the list's earliest tap falls
``WIN_CTRL.MARGIN`` samples after the window start. Because ``W`` is the
offset of the symbol that the list came from, moves made since that symbol
are not counted twice. When a period ends, the move of the next period is

.. code-block:: text

   error = T - (offset of the window that now starts), wrapped into [-N/2, N/2)
   m     = error clipped to ±G/4

A quarter guard per symbol keeps consecutive windows from overlapping, so
the sample buffer never holds two captures at once. The list takes over three
cycles after it arrives and keeps the target until the next list, a restart or
a tap cap of 0, so one search without taps does not hand the window back to
the guard correlator.

For example, in 2K with a 1/8 guard, ``BACKOFF`` = 16, ``MARGIN`` = 24 and a
pre-echo 48 samples before a stronger main path, the guard correlator holds
the main path at 16. The pre-echo sits at -32, which the grid search finds at
index 2,016. The list gives ``e = -32``, so ``T = W - 56`` and, with
``G/4`` = 64, the next window moves 56 samples earlier in one step. The lists
of later symbols then give ``e = 24`` and the window stays.

Note that the list is read in the timing that the extraction leaves, which
is the epoch's first symbol once the timing ramp is removed. A path that
drifts within an epoch therefore keeps its delay in the list. The drift that
the list misses is

.. code-block:: text

   drift = -((ramp + 2^(s-1)) >> s)        s = 28 - log2 N (17 in 2K, 15 in 8K)

samples (arithmetic shift), where ``ramp`` is the timing ramp of the searched
symbol read as a signed 28-bit value. A positive ramp means that the signal
now arrives earlier. The target takes the earliest tap with its drift,

.. code-block:: text

   T = (W + e + drift - MARGIN) mod N

while the list itself, the alias check and both centres keep ``e`` as found,
because the search and the interpolation work in the ramp-corrected timing.
We keep the tag and the ramp of the last four kept symbols, cleared at every
restart, and take the ramp of the one whose tag is the searched symbol's.
When none matches, ``drift`` is 0. A list moved by an alias trial keeps the
drift of its search. In the example above a ramp of 458,752 (3.5 samples
early) gives ``drift`` = -4 and ``T = W - 60``.

``place_drift_2k`` (``make long``) sends the channel of ``place_pre_echo_2k``
at 60 ppm over an epoch of 169 extractions and fails if the drift of any
extraction reaches half a sample. At seed 1 the largest drift is 0.045
samples. With only the first sampling-loop update taken whole, the rule
before the gears, the drift grew by about 0.0034 samples per symbol at
first, reached 0.146 samples after 49 extractions and 0.284 after 169, as
the normal integral gain slowly took the residual out. Both pass the
half-sample bound, so this test does not tell the two rules apart, and the
loops unit test is the one that fails on the old rule. The correction above
acts only once the drift passes half a sample, which no top-level test
reaches, so it is checked in the placement unit test alone.

Interpolation centre
~~~~~~~~~~~~~~~~~~~~

The interpolation centre is the delay, in samples after the window start,
around which frequency interpolation and the grid search work. We keep two.
The grid centre ``o_tau_c`` serves the grid search, so it keeps a whole guard
interval from the earliest tap inside the span of the third-carrier grid,
which passes ``S`` samples around it (a path outside that span is seen ``S``
samples away, at its alias). The unclamped centre ``o_tau_c_1d`` sits on the
channel itself and serves every interpolation that is kept as the estimate.
The sequencer gives it to ``INTERP`` while the tap cap in use is 0 and to
``REINTERP`` and ``REINTERP_DD`` in both modes, and every other job, the grid
interpolation for the search included, takes the grid centre. A symbol's own
pilots lie 12 carriers apart and pass only N/12 samples (±85 in 2K, ±341 in
8K), so a one-dimensional estimate needs the unclamped centre to hold a path
at all.

Both start from the back-off centre, the position of the main path in the
window as the guard correlator places it. Once the window has settled it is
``BACKOFF``. The end of this section gives how it is held while the window
moves.

The grid centre is chosen as follows.

* With the tap cap at 0, both the one the job list uses and the programmed
  ``EST_CTRL.TAP_CAP``, it is the back-off centre, where the guard correlator
  holds the earliest path. The interpolated estimate is used as it is, so a
  channel longer than ``floor(S/2)`` (341 samples in 2K, 1,365 in 8K) reaches
  past the span and its tail is seen at its alias. In ``rand_2k_b`` (2K 1/4, 28 paths
  over 501 samples) the float model on ideal reception reads 3.65 dB with the
  window placed by the guard correlator, where it read 6.77 dB with the window
  placed from the peak of the correlation alone, 80 samples later than from
  its rise (``make test-rand_2k_b``). A centre placed later by part of
  the channel spread could recover this. It is not built.
* With either cap above 0 and no list since the last restart, it is the
  back-off centre plus ``max(0, G - floor(S/2) + 1)``, the rule below for a
  list whose only tap sits at the back-off centre. The programmed cap counts
  because the sequencer copies the centre for every output symbol, while a new cap waits
  for the next frame start when frame sync holds. If only the cap in use
  counted, the first search would run around ``BACKOFF``, and in 8K with a
  1/4 guard an echo 1,500 samples late would enter the first list as a
  pre-echo at -1,215, which every later list then confirms.
* With a list it is the middle of the list, kept where the span still holds
  a whole guard interval from the earliest tap:

.. code-block:: text

   mid  = (e + l) >> 1                     (arithmetic)
   low  = e + G - floor(S/2) + 1
   high = e + floor(S/2) - 1
   c    = min(max(mid, low), high)

Every path within a guard interval after the earliest tap is therefore
searched at its own delay and never at its alias, so the centre cannot follow
an alias. Take 8K with a 1/4 guard, ``BACKOFF`` = 16 and an echo 1,500
samples after the main path. Before the first list the centre is
16 + 2,048 - 1,365 + 1 = 700 and the span reaches from -665 to 2,065, so the
echo is found at 1,516 and not at its alias, -1,215, which lies 1,231 samples
before the main path. The list (``e`` = 16, ``l`` = 1,516) gives ``mid`` = 766
inside [700, 1,380], and the window stays. For guards up to 1/8 the clamp never
acts on a channel that fits the guard, and the centre is the middle of
the channel. For 1/4 it keeps a single path up to ``G - floor(S/2) + 1``
samples before the centre (172 in 2K, 684 in 8K), where the interpolator's
gain is corrected by the gain table.

The unclamped centre is the back-off centre without a list and ``mid`` with
one. It takes no clamp, because the clamp only serves the grid search. For
example, in 2K with a 1/4 guard and ``BACKOFF`` = 16, ``TAP_CAP`` is written
from 0 to 32 at symbol 10 of a frame while frame sync holds. From the next
output symbol on the grid centre is 16 + 512 - 341 + 1 = 188, but the cap in
use stays 0 until the frame ends, so symbols 11 to 67 keep the interpolated
estimate. Around 188 the only path, at 16, would lie 172 samples off. That is
beyond the ±85 samples of own pilots, and on the third-carrier grid it is far
enough out that the cubic filter loses a large part of the path. Around
``o_tau_c_1d`` = 16 they are interpolated exactly as before the write. The same
holds for a symbol whose grid search falls back or commits nothing, which
keeps the interpolated estimate of ``REINTERP``. In 8K the grid centre would
be 700, 684 samples from the path. With one path at 16 and 30 dB SNR, the
kept estimate reads 28.40 to 29.09 dB against the transmitted points when
every search falls back (``make test-fallback_centre_2k``) and when no search
commits a tap (``make test-search_empty_centre_2k``).

Both centres are held as ``W + c`` and ``W + mid`` modulo N and handed out in
the timing of the symbol that is interpolated next. That is the oldest of the
last four kept symbols: when the job list of symbol n copies the centres, n
has just been acknowledged and n-3 is the oldest symbol in the data delay. We
keep the window offsets of the last four kept symbols for this, cleared at
every restart, and output each held value minus the oldest, wrapped into
[-N/2, N/2).

The back-off centre is held in the same way. The window timing keeps the
window offset of the period in which the guard correlator's last symbol start
fell, plus its window sample ``c``, less ``P`` when the start belongs to the
next window (``d >= P/2`` above). Every start updates it, judged or not. Once
the window has settled this is ``W + BACKOFF``, and we hand out the held value
minus the oldest kept offset, wrapped as above. Before the first start after
an arm (and after reset, a stop or a restart) the back-off centre is
``BACKOFF`` itself. Because ``WIN_CTRL`` is not shadowed, a new ``BACKOFF``
moves the window while the path stays where it is in the input, and the
symbols already captured keep the path at the old back-off. For example, in
2K with a 1/4 guard the path is held at 16 and ``BACKOFF`` is written to 205.
The next start still falls at 16, so the window moves 128 and then 61 samples
earlier, and the symbols are interpolated around 16, 144 and then 205, each
around the path in its own window (``make test-backoff_move_2k``, 28.47 to
29.11 dB on every symbol).

Aliases the rule cannot tell apart
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A pre-echo more than ``c - floor(S/2)`` before the window start is seen on the
third-carrier grid about ``S`` samples later, as a late echo. When that alias
also lands within a guard interval of the other taps, the grid cannot tell the
two apart. The plan's example is 8K with a 1/4 guard and a pre-echo 1,000
samples before the main path. With the main path at 16 the pre-echo sits at
-984 and its alias at 1,746.7, inside the span -665 to 2,065. Either reading
fits the 2,048-sample guard. We settle it with an alias trial: the searched
symbol is equalized once with the list as found and once with the late taps
moved back by ``S``, and the reading with the smaller decision error is kept.

Every new list is checked for the case. Let ``P`` be the positions ``p`` of
all taps committed by the included branches (the set from which ``e`` and
``l`` are taken) and ``A`` = 15. Then

.. code-block:: text

   group  = { p in P : p >= l - A }          the latest tap and its neighbours
   g      = min(group)
   r      = max { p in P : p < l - A }        the latest tap outside the group
   armed  = r exists and g - r >= S - G

``S - G`` is 683 in 8K and 171 in 2K with a 1/4 guard, 1,707 and 427 with
1/8, and larger for the shorter guards. The group takes in the taps up to 15
samples before the latest one, because an alias lands a third of a sample off
the integer grid (``N/3`` is not an integer) and the search then commits it as
a run of adjacent taps. In ``alias_pre_echo_2k`` a path at 456.7 was committed
as seven taps from 454 to 460, 5.5 to 32.2 dB below the strongest tap. ``g - r >= S - G`` is the condition that the
channel read with the group at ``p - S`` still spans no more than ``G``
samples.

Fifteen samples is also the widest aliased cluster that the trial handles. A
pre-echo whose own paths spread over more than 15 samples (a distant
transmitter with its own multipath) is split: its earlier taps become ``r``,
``g - r`` falls below ``S - G``, the list is not armed and the pre-echo stays
at its alias. Clusters are not grouped further.

An armed list is placed as usual at once, and it waits for a trial result.
The sequencer takes the trial in the same job list, on the symbol that was
searched, when the list is armed at the end of its tap-value step
(``VALUES_GRID``, or ``VALUES_1D`` in one-dimensional mode) and every
branch's grid search committed a tap. The job list chapter gives the steps.
We hand the tap estimators the start of the group as an offset in the search
span, ``o_alias_from = g - s`` with ``s = τc - floor(S/2)`` as above, and each
branch writes its trial vector with every tap at span offset
``(d - s) mod N >= o_alias_from`` moved to index ``(d - S) mod N``. Its value
is left as it is, because the grid saw the path with the interpolator's gain
at the searched delay.

The result comes with ``i_alias_done``. When ``i_alias_wins`` is high (the
trial's decision error is strictly smaller), the list becomes

.. code-block:: text

   e = g - S
   l = r

with its tag, window offset and count unchanged, and it is offered again to
the window timing and the centre, exactly as a new list. The target offset and
both centres are therefore worked out again from the new ``e`` and ``l``. When
``i_alias_wins`` is low, the list stays as it is. Either way the list is no
longer armed. A result that arrives while no list is armed is ignored. The
list stops being armed when it is emptied (a grid search starts, a restart, a
stop or a tap cap of 0) or replaced, so a result can never move a list of an
earlier acquisition or of the other mode. A result that arrives in the very
cycle of the clear still finds the list armed, so the clear also blocks that
result, and it empties the steps that lead from a new list to a valid centre.
Without this, a restart could start its acquisition with the old list's
centre moved by one span. A trial on a symbol that is discarded by a flush or
stop never reports a result.

In the example the list reads ``e`` = 16 and ``l`` = 1,747 (with 1,746 beside
it), so ``g`` = 1,746 and ``r`` = 16, and 1,730 >= 683 arms it. With the
pre-echo committed as two taps the trial vector holds it at -985 and -984,
close enough to the true -984 that the trial error is far below the
as-found error, in which the path carries a 120° error on two carriers out of
three. The list becomes ``e`` = -985 and ``l`` = 16. With
``MARGIN`` = 24 the target moves the window 1,009 samples earlier, in steps
of ``G/4``, and the next lists find the pre-echo at its own delay. Those lists are armed again (the main path lies
1,000 samples after the pre-echo, and its alias at -1,707 fits the guard
too), and every later trial keeps the list as found. A channel whose latest
path lies less than ``S - G`` after the path before it never takes the trial.

The pending flag ``o_alias_pending`` is high from the start of a grid search
until the checks above have been made on its list, and the sequencer does not
end ``VALUES_GRID`` or ``VALUES_1D`` while it is high.

The trial is taken in the same way in one-dimensional mode. The grid search
still runs on the third-carrier grid there and has the same ambiguity, and
the list's values come from the symbol's own pilots. Those pilots all sit on
carriers whose index from the centre is a multiple of 3, where a path at τ
and one at τ + N/3 give the same phase, so the values of an aliased group
are the values of the pre-echo, and the own-pilot residual is the same for
both readings (up to the third of a sample by which ``S`` rounds N/3). Only
the carriers between the pilots tell the two readings apart, which is why
the comparison is made on the decision error of the data carriers, as in
two-dimensional mode. The trial vector is written from the one-dimensional
values that ``VALUES_1D`` left in the held list.

Lock
----

Lock is judged on tracked symbols only. A good symbol (see above) that is
not a mismatch without a clear phase counts up a run of good symbols and
resets the run of bad ones, and lock is set when the good run reaches
``LOCK_SYMBOLS``. Every other symbol counts up the bad run and resets the
good run. The one exception is a good symbol whose phase was refused and
not kept (see "Measurement reduction"), which counts up the bad run but
leaves the good run as it is. When the bad run reaches ``LOSS_SYMBOLS`` (0
acts as 1) acquisition restarts. The restart pulses ``o_flush`` and ``o_gisync_restart``, raises ``o_lock_loss`` if
lock was set, acknowledges the symbol with keep low, disarms the window
timing, clears both loops and the TPS state and returns to ``DETECT``. Lock
stays set until a restart or ``COLD``.

We hold the good run on a refused phase because of echoes at exactly N/12
near antiphase. Behind such an echo the sent class lies in the notch on one
symbol in four, and most of those symbols are refused, so four good symbols
in a row would come late or only by chance. A run of refusals still ends in
a lock loss, and a slip that is never found is therefore not hidden. For
example, in 2K with QPSK behind a 0 dB echo exactly 2,048/12 samples late
with one class at antiphase, at 10 dB SNR, lock came after a median of 12
and at worst 32 tracked symbols when a refusal reset the good run, and in
one of 40 draws not within 60. With the hold it came after a median of 5 and
at worst 6. The check (``make test-py_phase_tracking``) requires lock within
8 tracked symbols at ``LOCK_SYMBOLS`` 4 behind echoes of 0, -0.5 and -1.2 dB
at antiphase and 5 and 10 degrees from it, at 10, 20 and 30 dB SNR.

Lock ratio
~~~~~~~~~~

A symbol is judged by how well the continual pilots of two consecutive
symbols agree, measured against their own power, so a fade or a weak input
does not look like a lost signal. For every branch ``vb_pilot`` gives the
quality ``Q = |C.re| + |C.im|`` of the common-phase correlation ``C`` and the
power ``P``, the sum of the continual-pilot energies of this symbol and the
previous one (see the pilot document). The branch passes when

.. code-block:: text

   Q * 2^13 > THRESH * P

so ``THRESH`` is the least ratio of ``Q`` to the mean power per symbol
``P / 2``, in units of 2^-12. The test is exact and takes four cycles of the
reduction, with the multipliers in a stage of their own behind registered
operands:

.. list-table:: Lock ratio arithmetic (``vb_loops_meas``)
   :header-rows: 1

   * - Stage
     - Operation
     - Width
   * - ``M_LOCK_LOAD``
     - ``THRESH``, ``Q`` and ``P`` into registers
     - 16, 32 and 32 bits
   * - ``M_LOCK_MULTIPLY``
     - ``THRESH * P[15:0]`` and ``THRESH * P[31:16]``
     - 16 × 16 unsigned, 32 bits each
   * - ``M_LOCK_ADD``
     - ``(high << 16) + low``
     - 48 bits
   * - ``M_LOCK_COMPARE``
     - ``(Q << 13) > sum``
     - 48 bits

A branch must also pass a power floor against its own recent history and a
vote of its continual pilots:

.. code-block:: text

   16 * P >= A
   16 * V >= VOTE * N

where ``A`` is the recent power, ``V`` and ``N`` are the votes and the
continual pilots of the symbol from ``vb_pilot`` (see the pilot document),
and ``VOTE`` is the field of ``LOCK_VOTE`` in sixteenths (reset 7, and 0
turns the vote off). Every symbol on which the branch passes the ratio, the
vote and the floor sets ``A = (A + P) >> 1`` (33-bit sum) in ``M_SUM``. A
symbol that passes the ratio and the vote but fails the floor does the same
only when at least three quarters of its continual pilots vote:

.. code-block:: text

   4 * V >= 3 * N

This share is fixed and holds whatever ``VOTE`` is. A restart, a stopped
receiver and reset clear ``A`` to 0, so the first symbols of an acquisition
always pass the floor.

A branch whose power falls by more than 12 dB at once fails the floor until
``A`` has come down to ``16 P``. With ``P`` steady that takes the smallest
``k`` with

.. code-block:: text

   15 * P * 2^k >= A - P

symbols that pass the ratio and three quarters of the vote. That is one
symbol for a fall of 12 to 14.9 dB (``A`` up to ``31 P``), three for 20 dB,
seven for 30 dB and at most 29 for any 32-bit values. The symbol at the step
usually fails the ratio too (see the level step below), so the branch is bad
on ``k + 1`` symbols in a row. After a step of 13 dB that is two symbols, and
it passes from the third on. Noise after a lost signal fails the ratio and
leaves ``A`` alone. A tone on one continual pilot moves ``A`` only on a
symbol where three quarters of the pilots vote, and noise on the other pilots
gives that with a probability of 4.9 × 10^-12 per symbol in 2K and below
10^-43 in 8K (the binomial tail of the vote below).
``VOTE * N`` is formed in ``M_LOCK_MULTIPLY`` (4 × 8 bits) from the operands
that ``M_LOCK_LOAD`` registers with the others.

Nothing is rounded or saturated, so the decision is exact for any 32-bit
``Q`` and ``P``. Because the compare is strict, a silent branch (``Q = P =
0``) never passes, and ``THRESH`` = 0 passes every branch with ``Q > 0``.
``M_LOCK_LOAD`` takes ``i_pilot_quality``, ``i_pilot_power`` and the
``LOCK_CTRL`` field in the cycle after the start, and a later write of
``THRESH`` counts from the next symbol on.

In the figures below we give the lock metric ``m = Q * 2^13 / P`` in the
units of ``THRESH``, so a branch passes when ``m > THRESH``. This is what a
few cases read:

* The same pilots at the same level in both symbols, without noise: ``m`` is
  4,096 times ``|cos t| + |sin t|`` for a common phase ``t`` between the
  two, so 4,096 to 5,793. In tracking ``t`` is small.
* Noise with a pilot SNR of ``r`` (the boosted pilots are 2.5 dB above the
  data carriers) scales ``m`` by about ``r / (1 + r)``, so about 3,870 at
  10 dB SNR. A common level in both symbols cancels.
* A level step by an amplitude ratio ``a`` from one symbol to the next scales
  the one symbol at the step by ``2a / (1 + a^2)``, 0.80 for 6 dB and 0.57 for
  10 dB.
* Data instead of pilots, or noise alone, makes ``C`` a sum of ``n`` random
  products, where ``n`` is 45 in 2K and 177 in 8K. Then ``Q / (P / 2)`` is
  distributed as ``(|u| + |v|) / sqrt(2n)`` for two standard normal ``u`` and ``v``, so
  ``m`` averages 690 in 2K and 350 in 8K and exceeds ``4,096 x`` with a
  probability below ``4 Qn(x sqrt(n))``, where ``Qn`` is the normal tail.

The reset ``THRESH`` is 2,560 (a ratio of 0.625). By the last item a
symbol without pilots passes it with a probability below 6 × 10^-5 in 2K
and 10^-15 in 8K, and lock needs ``LOCK_SYMBOLS`` good symbols in a row.

The top-level testbench writes the metric of every measured symbol into
``lock_metric.txt`` in the run folder, and these figures count tracked
symbols only. At seeds 1 to 3 a 2K 1/8 signal over two paths at 10 dB SNR
(``make test-lock_snr10``) read 3,817 to 4,331, and the 2K 1/32 signal whose
carriers all carry data (``make test-no_pilots_reset``) read 20 to 1,828
over six runs, seeds 1 to 3 each at two settings of ``THRESH``, which does
not change the metric.
Over the 88 symbols without pilots of ``no_pilots``, ``no_pilots_reset`` and
``no_pilots_levels_2k`` at seed 1 the mean was 659, against 690 from the
formula. Channel noise alone, in the gap of ``make test-lock_loss_guard``,
read 40 to 1,440. So 2,560 sits 1.49 times below the weakest signal symbol and
1.40 times above the strongest symbol without pilots. In 8K, ``acq_8k``
(``make long``, seed 1, 25 dB SNR) read 4,089 to 4,127. The 8K signal without
pilots (``level_no_pilots_8k``, ``make long``) has only been run in part, on
the design before the vote: it reached tracking three times over its first 51
input symbols and never locked, and no metric was written. Two acquisition symbols of that run, measured before the
integer offset was corrected, when the continual pilots do not line up, read
287 and 307, near the 350 of the formula. Symbols measured
during acquisition are left out. They read up to 38,321 just after a loop
load, because the two symbols of the correlation then straddle the load, but
they never count towards lock.

The floor and the vote are there for inputs that keep a strong tone on a
continual pilot after the signal is gone. With a DC offset in 8K at integer
offset 0 the centre carrier 3408 is a continual pilot, and noise plus DC
passes the ratio on every symbol once the DC is within about 14 dB of the
noise power. Any tone within about half a carrier of one of the 45 pilots does
the same in 2K. The ratio cannot tell these from a signal, because one strong
carrier makes both ``Q`` and ``P``.

A fall of the pilots' power by more than 12 dB at once fails the floor, and a
steady fall is followed as long as ``P`` drops by less than 2.75 dB per symbol
(``A / P`` then stays below 16), which covers the 1.5 dB per symbol of
``lock_level_sweep_2k``. A fade of 10 dB at once, held for a whole frame,
keeps lock (``level_fade_frame_2k``). The loss of a signal at 25 dB SNR
takes ``P`` down by about 25 dB, and the noise that is left fails the ratio,
so ``A`` stays at the level of the signal. A branch that still passes the
ratio with three quarters of its pilots voting after a larger fall carries
the signal at a lower level, and it is taken back after the ``k`` symbols
above. A tone left on a continual pilot more than 12 dB under the lost signal
fails the floor from then on, with the vote on or off. With one branch lock
falls after ``LOSS_SYMBOLS`` bad symbols, also with ``VOTE`` 0
(``level_tone_drop_2k``). With two branches, while the other branch holds
lock, a tone 12 to 14.9 dB under the lost signal needs one symbol with three
quarters of the votes to come back into the sums, and one 20 dB under needs
three. At 4.9 × 10^-12 per symbol the first such symbol comes after 2 × 10^11
symbols on average, which is 1.8 years of 2K 1/4. A tone less than 12 dB
under the lost signal passes the floor, so only the vote can catch it.

The fixed share has a cost. A real signal whose pilots vote under three
quarters after a fall of more than 12 dB at once is not followed either. A
signal at 10 dB SNR gives 94% or 78% (see below) and is followed, but the
two paths at ±100 Hz below give 64% and are not. With one branch, lock then
falls after ``LOSS_SYMBOLS`` symbols and acquisition starts again at the new
level. With two, the branch stays out of the sums while the other holds lock.

The vote catches the tone whatever the level. Every pilot of a signal votes
unless the channel or the noise turns it away, while a pilot that carries
noise votes with a probability of about 1/4, so a tone on one pilot with noise
on the others gives ``V`` of about ``N / 4``. The reset share of 7/16 lies
between the two. A 2K branch of noise alone gives 20 or more of 45 votes with
a probability of 3.5 × 10^-3 per symbol (6.4 × 10^-3 with the tone's own
vote), and an 8K branch 78 or more of 177 with a probability of 3 × 10^-8,
so at most a symbol now and then passes and lock still falls after
``LOSS_SYMBOLS`` bad ones. Worked out for a pilot SNR of
12.5 dB (10 dB SNR on the data) over two paths 3 dB apart, 94% of the pilots
vote with the common phase on a quadrant's centre and 78% with it 45 degrees
away. Two equal paths at ±100 Hz in 8K 1/4 at 20 dB SNR give 64% and 53%,
and at ±150 Hz 50% and 39%, where the ratio has already failed.

A level change of the whole input leaves the metric where it was. ``make
test-lock_level_sweep_2k`` read 4,163 to 4,352 from 30 dB below full scale up to
full scale and back, and the 10 dB fade of ``lock_fade_frame_2k`` (``make
long``) read 4,056 to 4,216. The long run ``float_2k_g8_highway_20_1d_taps``,
whose channel fades 6 to 9 dB, read 3,863 or more and holds lock.

High Doppler lowers the metric. Two equal paths at plus and minus ``f_d``
give about ``4,096 cos(2 pi f_d T_s)`` for a symbol period ``T_s``, so in 8K
1/4 at 20 dB SNR the reset ``THRESH`` holds to about 125 Hz and reads about
3,100 at 100 Hz. ``highway_1d_8k`` (``make long``, seed 1, 8K 1/32, six
Rayleigh paths at 100 Hz) read 3,803 to 4,231 on its 19 tracked symbols,
1.49 times the reset ``THRESH``. That run was made before the floor was
added, and replaying the floor on its metric file gives ``8 P`` at least 5.3
times ``A``. ``level_doppler_100_8k`` and ``level_doppler_150_8k`` (``make
long``) send exactly the two paths at ±``f_d`` in 8K 1/4 and require lock to
hold, but neither has been run to its end.

What a restart keeps
~~~~~~~~~~~~~~~~~~~~

A restart (a lock loss, or an acquisition that gives up after 32 measured
symbols) must leave the receiver as a cold start would, apart from the
symbol numbering, which carries on so that tags never repeat. The table
gives what each unit does at the restart pulse. Memory contents are never
cleared, and each row says what keeps a stale entry from being read.

.. list-table:: State at a restart
   :header-rows: 1
   :widths: 18 41 41

   * - Unit
     - Cleared
     - Kept
   * - ``vb_loops``
     - Acquisition state (back to ``DETECT``), lock, mode valid, both loop
       filters and their integrators, the sampling-loop gear, window timing
       (disarmed, offset 0 at the next arming), tap list, both centres, the
       ramps of the last four kept symbols, the trusted slope of the timing
       ramp and its pending slope, the recent pilot power of the
       lock floor, TPS shift register, frame sync and frame register, and the
       pilot phases of the epoch. The run counters, clean run and
       measurement count restart at detection.
     - Window count ``w`` and ``adjust``, so tags keep counting. The epoch
       grows by one, and the first kept symbol after it (a gap) by one
       more. ``phase_offset`` is set again in ``ICFO`` or ``PHASE``.
   * - ``vb_gisync``
     - Detection, schedule, moving sums and fill counts (see the front-end
       chapter).
     - FIFO and delay-line pointer. Memory reads are masked until written.
   * - ``vb_seq``
     - The symbol in the job list and every captured or capturing half are
       discarded once no symbol is on the output, and the data delay count
       goes to 0. No window is granted until jobs already started have
       drained.
     - Data-delay head, transform-memory set, estimate exponents and the
       tap flags of the last search. Each is written again before the first
       symbol of the new acquisition reads it.
   * - ``vb_tapest``
     - Held list and snapshot (a search that is running is dropped when it
       ends).
     - RAM contents.
   * - ``vb_eq``
     - Noise average.
     - Everything else.
   * - ``vb_tint``, ``vb_fint``, ``vb_pilot``, ``vb_dd``, ``vb_fft``
     - Nothing at the restart itself.
     - Store slots, latest-pilot RAM, data delay and the previous-symbol
       pilots. The store writes the slots stored since the last symbol of
       its pilot phase, by tag distance and epoch, the interpolation takes
       pseudo-pilots only from writers stored after the target, and it
       reads the latest-pilot RAM only for the target's epoch,
       whose first four kept symbols write every grid position before the
       first of them is output. The data delay is read only at slots written
       since the restart. The loops take a differential metric only from a
       symbol whose predecessor was measured clean in the same acquisition.
       The quadrant of the pilot vote is kept too, and every finished
       measurement replaces it, so only the first measurement after the
       restart votes on a stale one, and that one never counts for lock.

``make test-restart_fade_2k`` and ``make test-restart_fade_1d_2k`` take the
signal of a locked 2K 1/8 receiver away for 20 symbols while its noise goes
on. Lock falls, the receiver restarts and locks again once the signal is
back. Every output matches the model bit for bit, and every output whose
estimate takes no pilot of the loss reaches the 15 dB bound. No window is
started while the guard correlator detects, so across the restart the tag
moves by less than the sent symbol. These tests once faded the signal by
9 dB, which restarted the receiver while lock followed the absolute pilot
quality, but lock is now meant to hold through a fade of 10 dB.
The testbench's record search used to look for each output's record only
among the eight after the last one, and so read the outputs after a restart
as matching no sent symbol (-2.95 dB in ``restart_fade_2k``, -4.9 to
-3.8 dB in ``float_2k_g8_highway_20_1d_taps``). It now searches the whole
signal after any tag step other than one.

TPS
---

Each tracked symbol gives one bit, 1 when the summed TPS metric is negative.
The bit is valid unless the symbol follows a gap, because then its
differential reference is missing. The advance ``m`` is the tag step from the
last kept symbol, or 127 for the first symbol of a tracking run. The last 16
bits are kept in a shift register ``R`` with valid flags ``V``, newest in bit
0: for ``m < 16`` both shift left by ``m`` and take the new bit, otherwise they
restart from it, so missing symbols enter as invalid bits.

Without frame sync, a symbol whose ``V`` is all ones and whose ``R`` equals
``TPS_SYNC`` or its inverse establishes sync. ``R`` then holds bits 1 to 16 of
the frame (bit 1 in ``R[15]``), the symbol has index 16, the frame register is
cleared and gets those 16 bits as valid, and the frame counter starts at 0 for
the plain word and 1 for the inverted one, so that its parity follows the
polarity.

With frame sync, and without a slip or an advance of 68 or more, the index
moves on by ``m`` modulo 68. Crossing index 67 adds one to the frame counter,
clears the frame register and its mask and, if the frame was not latched at
index 67 (that symbol was missing), latches it first. The bit and its valid flag are then written at the new index.
At index 67 the 68 bits and the mask are latched into ``o_tps_bits`` and
``o_tps_mask`` (bit ``i`` is index ``i``) and ``o_tps_frame_valid`` pulses. At
index 16 a complete ``R`` that matches neither word drops the sync. A slip, or
an advance of 68 or more, drops the sync as well and the search starts again.

The descriptor's frame fields are the values after the symbol's own update,
and zero while frame sync is not established.

Ports
-----

.. list-table:: ``vb_loops`` ports (``[b]`` per branch)
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_run``
     - in
     - Receiver running (not ``o_stopped`` of ``vb_seq``)
   * - ``i_valid``, ``i_sym_start``
     - in
     - Accepted-sample strobe and symbol start of ``vb_gisync``
   * - ``i_det_valid``, ``i_det_mode``, ``i_det_guard``, ``i_frac_cfo``
     - in
     - Detection of ``vb_gisync``
   * - ``o_gisync_restart``
     - out
     - One-cycle restart of ``vb_gisync``
   * - ``o_win_start``, ``o_win_desc``
     - out
     - Window start and window descriptor to ``vb_seq``
   * - ``i_meas_valid``, ``i_meas_desc``
     - in
     - Measurement finished, window descriptor of the symbol
   * - ``o_meas_ack``, ``o_meas_keep``, ``o_meas_desc``, ``o_flush``
     - out
     - Decision, final descriptor, lock-loss flush to ``vb_seq``
   * - ``i_phase_energy[b]``, ``i_cfo_metric[b]``, ``i_cpe_corr[b]``, ``i_slope_corr[b]``, ``i_tps_metric[b]``, ``i_pilot_quality[b]``, ``i_pilot_power[b]``
     - in
     - Measurement results of ``vb_pilot`` (32 bits each)
   * - ``i_coherent[b]``
     - in
     - Coherent pilot correlations of ``vb_pilot`` (4 × 2 × 33 bits signed)
   * - ``i_cfo_range``, ``i_meas_symbols``
     - in
     - ``ACQ_CTRL`` fields
   * - ``i_lock_thresh``, ``i_lock_symbols``, ``i_loss_symbols``
     - in
     - ``LOCK_CTRL`` fields
   * - ``i_cfo_kp_shift``, ``i_cfo_ki_shift``, ``i_sfo_kp_shift``, ``i_sfo_ki_shift``
     - in
     - ``CFO_LOOP`` and ``SFO_LOOP`` fields
   * - ``i_backoff``, ``i_margin``, ``i_tps_sync``
     - in
     - ``WIN_CTRL.BACKOFF``, ``WIN_CTRL.MARGIN`` and ``TPS_SYNC``
   * - ``i_taps_on``, ``i_taps_next``
     - in
     - The tap cap that the job list uses, and the programmed ``TAP_CAP``, is above 0
   * - ``i_search_start[b]``, ``i_search_grid``, ``i_search_done[b]``
     - in
     - Tap-estimator job start, grid-search operation, job done
   * - ``i_search_desc``, ``i_search_tau_c``
     - in
     - Descriptor of the searched (output) symbol and the centre the search used
   * - ``i_commit[b]``, ``i_commit_delay[b]``
     - in
     - A committed tap of the running search and its delay (13 bits)
   * - ``o_alias_pending``, ``o_alias_armed``, ``o_alias_from``
     - out
     - A grid search's list is not yet checked, the list is armed for an alias trial, and the span offset (12 bits) from which the trial moves taps
   * - ``i_alias_done``, ``i_alias_wins``
     - in
     - Trial result pulse from ``vb_seq``, and whether the moved list had the smaller decision error
   * - ``o_cfo``, ``o_sfo``
     - out
     - NCO step (24 bits, 2π/2^24) and rate offset (32 bits, 2^-30) for every ``vb_ingress``
   * - ``o_cpe``, ``o_ramp``
     - out
     - Common phase (16 bits, 2π/2^16) and timing ramp (28 bits, 2^-28 turn per carrier) for the extraction
   * - ``o_tau_c``, ``o_tau_c_1d``
     - out
     - Grid centre and unclamped centre of the kept estimate, 14-bit signed samples
   * - ``o_lock``, ``o_mode``, ``o_guard``, ``o_mode_valid``, ``o_frame_sync``, ``o_acq_state``, ``o_branch_ok[b]``, ``o_win_offset``
     - out
     - Status
   * - ``o_lock_loss``, ``o_slip``, ``o_tps_frame_valid``
     - out
     - One-cycle events
   * - ``o_tps_bits``, ``o_tps_mask``
     - out
     - Last latched TPS frame

Verification
------------

``make test-loops`` runs ``dv/unit/loops`` with two branches through four
acquisitions: 2K with a 1/32 guard until a lock loss, 2K with a 1/4 guard
until a reset in tracking (every output checked cleared, acquisition
restarting with ``i_run`` held high), 2K with a 1/8 guard until a second lock
loss, and 8K with a 1/16 guard, followed by one that cannot finish. The
testbench drives samples and symbol starts, detects after two symbol periods,
and answers every window with
scripted metrics of a true symbol sequence: the pilot phase, an integer offset
of -4 to +4 (never 0), TPS frames whose sync word alternates in polarity, and
random CPE and slope angles with random magnitudes. It checks the acquisition
path and the three acquisition loads exactly, the keep flag of every symbol,
tag steps against the true symbol steps, pilot phase and epoch of every kept
symbol, every loop output against a model of the arithmetic above (the
model's own angle is checked against ``atan2``), lock after exactly
``LOCK_SYMBOLS`` and loss after exactly ``LOSS_SYMBOLS``, window moves of one
sample each way, the window position of every symbol start, and the TPS frame
fields, latched bits and masks against a model of the rules above. Every
branch gets a pilot power drawn log-uniformly from 2^3 to 2^31 and a quality
on the side of the lock ratio that the script wants, one symbol in eight
exactly on the bound and some silent (quality and power 0), and
``o_branch_ok`` of every tracked symbol is checked against the ratio, the
floor and the vote. Lasting power steps of 15 to 24 dB reach the floor. The
vote is off on about one symbol in four, though never on one that a branch
fails by its votes. A passing symbol mostly carries three quarters of the
votes or more, as a signal does, and about one in five carries fewer, as a
tone on one pilot now and then does. The model moves ``A`` by the rule above
and also clears it on a flush or a stop between measurements. The test fails
unless a branch is taken back after a step down at least three times and a
floor failure under three quarters of the votes with the vote off leaves
``A`` alone at least five times (16 and 16 at seed 1). The script includes
a second branch with noise-only metrics that fail the ratio, a dropped
window, an upstream symbol loss (slip of one), an inserted symbol (slip of
three, so the tag steps by four), a symbol loss followed by a dropped window
after each of the next eight kept symbols, dropped windows after each of the
first kept symbols of an acquisition, an acquisition held back by
``MEAS_SYMBOLS`` until it gives up after 32 symbols without a lock-loss event,
and frame sync found twice on the inverted and three times on the plain word.
Every class also gets a coherent correlation, clear on the sent phase on
about half the symbols and far below a quarter of its energy otherwise. Six
tracked symbols, and the 2K acquisition with a 1/4 guard with its first ten
kept symbols, sit behind an echo at N/12, where a wrong class has ten to twenty times
the energy of the sent one and only the coherent ratio shows the sent phase.
The symbols whose wrong class wins narrowly also carry a coherent winner that
fails either the ratio margin or the 2/5 floor. A dead branch carries a strong
wrong coherent class that must stay out of the sums. The test fails unless
three slips keep their epoch and a drop falls in an epoch that has not yet
carried all four phases. It takes about 25 seconds with
the build. CI uses seed 1, and seeds 2 to 5 also pass. Seed 6 stops at the
first sampling-offset load of an acquisition (3,245 against 3,283 expected)
with the slip rule as it is and as it was, and was not traced.

The sampling loop's integral gears are checked on every update, and the
test fails unless one acquisition reaches ``2^KI_SHIFT`` updates (it reaches
303 with ``KI_SHIFT`` = 6), so the gear is seen to stop at the programmed
shift. Three deliberate test bugs, each in a copy of the RTL, made it fail:
only the first update taken whole (the rule before the gears), the gear not
capped by ``KI_SHIFT``, and each gear one update short.

Fifteen one-line faults were put into a copy of the RTL by hand (PI
rounding, branch inclusion, TPS bit sign, slip tag, epoch, window move in each
direction, CORDIC table, frame-counter polarity, integer-offset compare, lock
and loss counts, a slope gain value, the slope gain's mode select and the
acquisition limit) and each made the test fail.

Not covered: the 8K gains other than 1/16, and the closed loop with the real
front end and pilot unit, which the top-level acquisition test has to provide.

Restarts and lock against the input level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The top-level tests ``restart_KIND[_1d][_taps]_2k`` (or ``_8k``, and ``_2b``
for the two-branch build) drive the receiver through a restart and then
judge the acquisition that follows. ``_1d`` runs one-dimensional mode and
``_taps`` the tap search with ``TAP_CAP`` 32, which leaves room for four taps
per path.

.. list-table::
   :header-rows: 1

   * - Kind
     - Stimulus
   * - ``cut``
     - Ten symbol periods of silence while locked, then the same paths with a
       new carrier offset, sampling offset and resampler phase
   * - ``mode_change``
     - The transmitter goes from 2K 1/32 to 2K 1/4 (``_2k``) or to 8K 1/8
       (``_8k``) while locked, without a gap
   * - ``false_acq``
     - Seven symbols of the other mode ahead of the signal, so the first
       acquisition takes the wrong mode
   * - ``no_lock``
     - ``THRESH`` at 65,535 until the first acquisition has tracked and
       restarted without lock, then back to the reset value of 2,560
   * - ``branch_fade``
     - Two branches. One fades by 3 dB per symbol, is silent for eight
       symbols and comes back, while the other holds

Every run is compared with the top-level model bit for bit from cold to the
end. Every output of the last acquisition must match the next sent symbol at
15 dB of MER or better (the datapath tests' bound), with tags stepping by
one, and lock must be set at the end. ``cut`` and ``mode_change`` must count
exactly one lock loss, and ``branch_fade`` none.

The ``level_*`` tests keep ``LOCK_CTRL`` at its reset value and judge lock
alone. The top of their range is 6 dB above the datapath tests' ADC gain, with
the signal's RMS 9.8 dB under full scale, and ``REF_SCALE`` does not follow the
level. ``level_sweep`` locks at the top and then lowers signal and noise by
1 dB per symbol down 30 dB. ``level_rise`` acquires 30 dB down and rises to the
top. Lock must hold through both. In ``level_fade_frame`` a 10 dB fade of the
channel holds for a whole frame, and lock must hold. In ``level_no_pilots`` the
signal without pilots sits for 20 symbols at each of 0, -10, -20 and -30 dB,
acquisition must reach tracking at every level and lock must never be set.

Two level tests put a tone on the continual pilot 873 (bin 21 in 2K, moved by
the channel's carrier offset). In ``level_tone_cut`` the receiver locks, and
then the input is cut to noise and the tone, each at half of the signal's
power, as a gain control ahead of the receiver would restore the level. Lock
must fall within 14 symbol periods of the cut and never come back, with one
lock loss counted. In ``level_tone_start`` the signal without pilots carries
the tone 6 dB under its own power from the start. Tracking must be reached and
lock must never be set. Without the vote both hold or set lock, because the
tone passes the ratio and keeps the power of the pilots.

``level_tone_drop_2k`` turns the vote off (``LOCK_VOTE`` 0). The receiver
locks, and then the signal is lost, leaving the channel noise 25 dB under the
signal's power and the tone on pilot 873 20 dB under the former power of the
continual pilots. The tone passes the ratio and fails the floor, and lock
must fall within 14 symbol periods of the cut. With the vote off the tone may
set lock again after the restart, so only the first fall is judged.

Three top-level tests cover the lock ratio with ``LOCK_CTRL`` at reset.
``lock_level_sweep_2k`` scales the ADC samples so that the receiver acquires
from cold 30 dB below full scale, then sweeps the level to full scale and back
at 1.5 dB per symbol. ``REG_SCALE`` stays at the full-scale value. Lock must
be set at -30 dB and never fall, and every output is compared with the model
and judged at 15 dB. ``lock_fade_frame_2k`` (``make long``) fades a flat
channel at 30 dB SNR by 10 dB, 1 dB per symbol, holds the fade for 68 symbols
and brings it back. Lock must hold, every held symbol must leave, and every
output is compared with the model and judged at 15 dB (17.32 dB lowest at
seed 1). ``no_pilots_levels_2k`` sends the pilotless signal of ``no_pilots``
at 0 to -30 dB in steps of 6 dB, 24 symbols each. Lock must never be set,
tracking must go back to ``DETECT`` at every level, and no lock loss may be
counted. At seed 1 the last two pass, and ``lock_level_sweep_2k`` holds lock,
matches the model on all 61 outputs and fails only its MER check on the bends
of the ramp (known issues).

``branch_step_2k_2b`` runs two branches of one path each in 2K 1/32 with
16-QAM, branch 0 at 15 dB SNR and branch 1 at 30 dB, and steps branch 1 down
by 13 dB in front of its noise at sent symbol 24. That leaves it at 17 dB and
still the better branch. ``NOISE_CTRL.AVG_SHIFT`` is 0, so that the combining
weights follow each symbol's own noise. Lock must hold, and ``BRANCH_OK`` must
read 3 at every poll from four symbols after the step on (the step symbol, one
floor failure, one more for noise in ``P``, and one symbol that ``STATUS`` may
lag the input). Every output is compared with the model and must match its
own sent symbol, and from sent symbol 31 on it must come within 3 dB of the
zero-forcing MER of perfect estimates combined over both branches at their own
SNRs (19.12 dB), the margin of the diversity tests. At seed 1 ``BRANCH_OK``
reads 3 again from sent symbol 26, and the judged outputs read 17.42 to
18.02 dB (``make test-branch_step_2k_2b``). ``level_fade_step_2k`` fades the
one-branch signal of the ``level_*`` tests by 13 dB at once and holds the fade
for 30 symbols, and lock must hold.

Placement
~~~~~~~~~

``make test-place`` runs ``dv/unit/place``, which connects ``vb_loops_place``
and ``vb_loops_window`` as ``vb_loops`` does and drives two-branch grid
searches, kept symbols and the sample stream. A model of the rules above
gives every expected value. It checks each list (earliest and latest tap,
count, tag, window offset and mode), both centres with the tap cap at 0, with
a cap programmed but not yet in use, before the first list, clamped from above
and from below and for a target symbol whose window has moved since the list,
and the length and offset of every
window after a list. The script includes a pre-echo that wraps to the end of
the search span, one that needs a move clipped to a quarter guard, lists of
windows captured before and after a move (the target must not change), a
branch below the lock threshold (left out, and taken again when no branch
passes), targets with the drift of a searched symbol 3.5 samples early and
5.25 samples late (the list and centres unchanged), a searched symbol that is
no longer among the last four kept (no drift), and the list being emptied by a grid search, by a search without
taps, by a restart in mid-search and by a tap cap of 0. A winning trial result
in the cycle of a restart must give no list offer, no centre and no move of
the earliest tap. Before the clear blocked it, that case gave one offer, a
valid centre and the earliest tap moved from 16 to -984. Four faults planted
in a copy of the RTL (a half-guard step, the centre taken in the timing of
the wrong kept symbol, no emptying at a grid search and branch quality
ignored) each made it fail. Four more deliberate test bugs in copies of the
RTL, the drift left out of the target, its sign flipped, its rounding
dropped and the drift lost when an alias trial moves the list, each made it
fail as well. The alias trial in 8K runs with a drift of one sample. The unclamped centre is checked beside
the grid centre at every step, and for a single tap in 1/4 it must stay on
the tap while the grid centre is clamped away from it. The test's guard
correlator gives only the start that fixes the first window, at the
back-off of window offset 0, so after four symbols kept 100 samples later
both centres without a list must read the back-off 100 samples earlier, with
the tap cap at 0 and with a cap programmed.

The alias trial is checked in the same test against a model of its rule: the
armed flag and ``o_alias_from`` of every list, a winning result (8K, 1/4
guard, taps at 16 on both branches and at 1,746 and 1,747, moved to -985 and
the window moved 1,009 samples earlier in steps of ``G/4``), a losing result,
a result for a list that is not armed, groups with a tap 15 and 16 samples
behind the latest, a cluster tap pushed out of the group by a later
commit, a branch below the lock threshold whose taps would break the gap,
a restart between the arming and the result, and that the pending flag falls
only once the list is armed. Three faults planted in copies of the arming
lines (the list disarmed in every cycle without a search start, armed
whenever a tap lies outside the group, and armed on every checked list) each
made it fail.

The top-level placement tests send a fixed channel at 30 dB SNR in 2K with
integer path delays, the tap search on and ``MARGIN`` = 24 against
``BACKOFF`` = 16. After six output symbols they take a snapshot and require
every path at its own delay, the earliest tap of all branches exactly at
``MARGIN``, no stray tap before the channel or within 10 dB of the strongest
tap, and ``TAU_C`` equal to the centre rule applied to the snapshot's list.
The four output symbols after the snapshot must then reach 15 dB of MER
against the transmitted points. Every output symbol and every unit job is
also compared with the top-level model, which in the alias tests includes
each trial vector, the decision error of every equalizer pass and each trial
result.

.. list-table:: Placement tests
   :header-rows: 1

   * - Test
     - Channel (delay in samples, power)
     - List, window and centre
     - MER after the snapshot
   * - ``place_close_2k``
     - 1/8 guard: 0 (0 dB), 1 (-1 dB), 40 (-6 dB)
     - All three paths, four stray taps at 26 to 29, -30 to -35 dB
     - 14.7 dB lowest, fails (channel notch)
   * - ``place_pre_echo_2k``
     - 1/8 guard: -48 (-3 dB), 0 (0 dB), 100 (-10 dB)
     - All three paths, the window moved 50 samples earlier
     - 12.8 dB lowest, fails (channel notch)
   * - ``place_guard_end_2k``
     - 1/8 guard: 0 (0 dB), 230 (-3 dB), which falls at 254 of 256
     - Both paths
     - 24.5 dB lowest
   * - ``place_taps32_2k``
     - 1/4 guard: 32 paths 13 samples apart, 0 to -9.3 dB
     - All 32 paths, no stray tap
     - 6.1 dB, fails (estimate scale)
   * - ``place_union_2k_2b``
     - 1/8 guard: branch 0 without the pre-echo, branch 1 as
       ``place_pre_echo_2k``
     - Each branch its own paths, the pre-echo of branch 1 at ``MARGIN``
     - 7.4 dB, fails (estimate scale)
   * - ``place_late_echo_8k``
     - 8K, 1/4 guard: 0 (0 dB), 1,500 (-3 dB), a long run
     - Both paths at their own delay, centre 774
     - 18.5 dB lowest

The rows give seed 1, which CI uses, on the design with the estimate-scale
fix. ``place_close_2k``, ``place_pre_echo_2k`` and ``place_guard_end_2k``
were run again with it, and ``place_late_echo_8k`` (``make long``, about 570 s of CPU time) was run
once. Its output has a best-fit gain of 1.10 and reads 25.0 dB once that
gain is fitted out. Both paths lie 750 samples from the centre and the test
loads a gain table of ones, so the gain fits the interpolator's loss at that
distance, although this was not checked in the run. The
``place_taps32_2k`` and ``place_union_2k_2b`` rows were not run again with
the fix. ``place_close_2k``,
``place_pre_echo_2k`` and ``place_taps32_2k`` were also run at seeds 2 and
3 before the fix, with the same list, window and centre results.

The two 2K failures are set by the channel that seed 1 draws and not by the
placement. With the path phases of that draw, both channels have a notch
about 42 dB (``place_pre_echo_2k``) and 45 dB (``place_close_2k``) under
their mean power, and because the output is divided by the estimate, the
15 or so carriers in the notch decide the MER of a symbol. The runs
``float_place_pre_echo_2k`` and ``float_place_close_2k`` (``make long``)
send the same signals with the chain model on and record them, and
``dv/py/record_limits.py`` then divides each symbol's received carriers by
the true channel, with the output's own clipping. That perfect estimate
stays under 15 dB on the same symbols:

.. list-table:: Output symbols after the snapshot at seed 1, MER in dB
   :header-rows: 1

   * - Test
     - Tag
     - RTL
     - True channel
     - RTL, weighted by channel power
     - True channel, weighted
   * - ``place_pre_echo_2k``
     - 10, 11, 12, 13
     - 14.24, 12.97, 12.80, 16.00
     - 15.34, 12.97, 14.97, 16.75
     - 29.95, 29.85, 30.05, 29.53
     - 30.18, 30.22, 30.18, 29.91
   * - ``place_close_2k``
     - 10, 11, 12, 13
     - 16.91, 14.74, 14.72, 19.70
     - 19.43, 15.20, 14.73, 21.77
     - 24.41, 24.78, 24.55, 24.07
     - 29.25, 29.35, 29.39, 29.20

The received carriers of these symbols hold nothing but the channel noise
(within 0.35 dB of the 30 dB SNR), their timing is within 0.02 samples of
whole samples, and the RTL matches the model bit for bit and the float model
on the same carriers to 0.01 dB. Weighted by channel power, which takes the
notch out, ``place_pre_echo_2k`` comes within 0.4 dB of the true channel, so
its estimate is sound. ``place_close_2k`` stays about 5 dB short. That gap
is the tap search as specified: on the recorded paths without noise, its
estimate of the one-sample pair is 26 to 28 dB under the channel power, with
stray taps at 26 to 30 that one re-estimation pass does not remove, while the
interpolated estimate is exact. With ``TAP_CAP`` = 32 and ``ITER_CAP`` = 48
it commits 13 taps, strays at 15 to 19 included, and stays 26.6 to 27.7 dB
under. The notch depth follows the drawn path phases. The earlier seed-1
draw and seeds 2 and 3 passed, and their notches were not measured.

Not covered: a reacquisition in
the other mode with the tap search on, placement with the decision-directed
pass on, and window moves in one-dimensional mode.

``alias_pre_echo_2k`` and ``alias_pre_echo_8k`` run the placement checks
above on a pre-echo that the grid first sees at its alias: 2K and 8K with a
1/4 guard, a main path at 0 dB and a pre-echo at -3 dB 250 samples (2K) or
1,000 samples (8K) before it, 30 dB SNR, two-dimensional mode, the tap search
on and ten output symbols before the snapshot. They also require that at
least one trial moved the list. The 8K test runs under ``make long`` and
takes about 575 s of CPU time.

.. list-table:: Alias tests at seed 1
   :header-rows: 1

   * - Test
     - List, window and centre
     - Trials
     - MER after the snapshot
   * - ``alias_pre_echo_2k``
     - Pre-echo at 24, main path at 274, ``TAU_C`` 196, no stray tap
     - 12 taken, one moved the list
     - 19.97 dB lowest
   * - ``alias_pre_echo_8k``
     - Pre-echo at 24, main path at 1,024, ``TAU_C`` 708, no stray tap
     - 10 taken, one moved the list
     - 21.88 dB lowest

The output symbols before the window had moved read -3 to 0 dB against the
sent points, and those during the move 7 to 11 dB, in both tests. The tests
do not judge them. Like the other placement tests, the alias tests compare
every output symbol and unit job with the top-level model.

The trial after lock is tested in both estimation modes. ``alias_after_lock_2k``
and ``alias_after_lock_1d_2k`` lock on a single path in 2K with a 1/4 guard
and then fade in a -3 dB pre-echo 400 samples ahead of it over transmitted
symbols 28 to 32. The grid first sees the pre-echo at its alias, 283 samples
after the main path, so the list is armed. Fourteen symbols after the fade
the snapshot must hold each path within one sample of its delay (the timing
loop leaves a weaker tap beside each path when the channel's centre moves),
with the earliest tap at ``MARGIN`` and ``TAU_C`` by the centre rule. The
eight output symbols after the snapshot must reach 15 dB, lock must hold from
lock to the end and every output must match the model. In two-dimensional
mode a trial must have moved the list. ``alias_late_echo_2k`` and
``alias_late_echo_1d_2k`` send a real -3 dB echo 400 samples after the main
path, beyond ``S - G`` = 171, so that every list is armed, and require the
placement checks, at least five trial results and no trial that moved the
list. Each of these tests and the alias tests above also read ``CNT_ALIAS``
and ``CNT_ALIAS_WIN`` and compare them with the results that the sequencer
reported and with the model's own decisions. The 8K forms with a 1,600-sample
lead or lag (``alias_after_lock_8k``, ``alias_after_lock_1d_8k`` and
``alias_late_echo_8k``) run under ``make long``.

.. list-table:: Alias tests after lock and on a late echo at seed 1
   :header-rows: 1

   * - Test
     - Trial results
     - Moved the list
     - MER after the snapshot
   * - ``alias_after_lock_2k``
     - 25
     - 1
     - 16.43 dB lowest
   * - ``alias_after_lock_1d_2k``
     - 27
     - 1
     - 22.39 dB lowest
   * - ``alias_late_echo_2k``
     - 22
     - 0
     - 16.67 dB lowest
   * - ``alias_late_echo_1d_2k``
     - 22
     - 0
     - 22.03 dB lowest

Until the trial moves the list, the symbols that leave carry the pre-echo at
its alias with lock set. In one-dimensional mode tags 24 to 29 read 5.5 to
12.7 dB against the sent points, and in two-dimensional mode eight symbols
read 4.3 to 12.0 dB. The tests print these symbols and do not judge them.

``place_centre_1d_2k`` is a ``make long`` test of the unclamped centre
(175 to 200 s of CPU time in two runs). It sends a single path at 25 dB SNR in 2K with a
1/4 guard in one-dimensional mode, with ``BACKOFF`` = 16 and the tap cap at
0. After an output symbol between 17 and 30 of a synchronized frame has left,
it writes ``TAP_CAP`` = 32. ``TAU_C`` reads the grid centre 188 at once, while
the cap in use stays 0 until the next frame. Every output symbol from the
write to the end of that frame must have been interpolated one-dimensionally
around 16, and every one from the write to four symbols into the next frame
must reach 15 dB of MER against the transmitted points. At seed 1 the write
follows symbol 17, and all 54 judged symbols (50 of them in the write's frame)
reach 22.9 dB or more. In a copy of the RTL where every job takes the grid
centre, as before the one-dimensional centre existed, the 50 symbols were
interpolated around 188 and read -2.6 to -3.2 dB at best against any sent
symbol, and the test failed.

``place_centre_2d_2k`` (``make long``, 94 s of CPU time) runs the same case in
two-dimensional mode, where the symbols up to the next frame keep the
interpolated estimate of the third-carrier grid. Every one of them must be
interpolated around 16. At seed 1 the 50 symbols of the write's frame read
23.45 to 24.12 dB, as do the symbols before the write (23.34 to 24.04 dB).
