Equalizer (vb_eq)
=================

``vb_eq`` equalizes one output symbol per job. It walks the carrier map of the
symbol, reads the channel estimate of every branch from that branch's
transform memory, four bins per beat, and takes the received carriers of every
branch from the data delay of ``vb_tint``. Each carrier goes through a join
register, a scaling stage that brings the estimate to the carrier scale, and a
fixed 15-cycle datapath that combines the branches,
divides through a table reciprocal with one Newton step and forms an 8-bit
reliability. The result
lands in a 32-entry output FIFO. A carrier only enters the datapath when the
FIFO is sure to have room for it, so output backpressure holds the inputs and
never has to stall the pipeline.

A job is either a final pass or a first pass. The final pass (step 12 of the
symbol) sends equalized carriers on the output stream, then updates the noise
estimate of every branch and reports the symbol MER. Pilot and TPS carriers
are read and dropped there without entering the datapath. The first pass (step
8) feeds the decision-directed unit. Every active carrier enters the datapath,
and the carrier stream gives each one with its kind, the received value and
the scaled estimate of every branch, the hard decision and the reliability.
The decision and reliability are formed the same way for every kind, and the
receiver uses them for data carriers only. The first pass leaves noise and MER
alone.

A trial pass is a first pass whose carriers are dropped as they leave the
output FIFO, so nothing appears on either stream and ``vb_dd`` is not needed.
The sequencer uses it to compare two channel estimates of one symbol by their
decision errors (see `Decision error`_).

The received value and the estimate travel beside the datapath in its
delay registers and then wait in one FIFO per branch, pushed and popped with
the output FIFO, so the stream needs no search. The FIFOs are separate
because one FIFO for two branches would hold 4,608 bits, above the 4,096 bits
at which an array must become a RAM macro.

Without backpressure a final pass takes the active carrier count plus 57
cycles (1,762 cycles in 2K) and a first pass the carrier count plus 39
(1,744 in 2K, 6,856 in 8K), measured by ``make test-eq``. An 8K final pass
therefore needs about 6,874 cycles against the 8,200 budgeted for its step.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_start``
     - in
     - One-cycle job start, only while ``o_busy`` is low
   * - ``i_final``
     - in
     - 1 for the final pass, 0 for the first pass
   * - ``i_trial``
     - in
     - 1 for a trial pass, only with ``i_final`` = 0
   * - ``i_desc``
     - in
     - Descriptor of the output symbol (mode, pilot phase, tag, frame fields)
   * - ``i_constellation``
     - in
     - Slicer constellation, the shadowed ``CTRL.CONSTELLATION``
   * - ``i_h_set[b]``
     - in
     - Transform-memory set that holds the estimate of branch ``b``
   * - ``i_est_exp[b]``
     - in
     - Estimate exponent ``E`` of branch ``b`` (7-bit signed), from ``vb_seq``
   * - ``i_avg_shift``
     - in
     - ``NOISE_CTRL.AVG_SHIFT``
   * - ``i_noise_clear``
     - in
     - Forget the noise estimates, honoured only between jobs
   * - ``i_branch_ok[b]``
     - in
     - Branch ``b`` passed the lock-quality threshold (``o_branch_ok`` of
       ``vb_loops``), sampled at ``i_start``
   * - ``o_busy``, ``o_done``
     - out
     - Busy from the cycle after ``i_start`` through the one-cycle ``o_done``
   * - ``i_cp_table``, ``i_cp_count``, ``i_tps_table``, ``i_tps_count``
     - in
     - Firmware tables for the carrier map (``vb_cmap``, instantiated inside)
   * - ``o_tm_req[b]``, ``i_tm_rsp[b]``
     - out/in
     - Transform-memory client port of branch ``b``, reads only
   * - ``i_rd_valid[b]``, ``o_rd_ready[b]``, ``i_rd_data[b]``
     - in/out/in
     - Received carriers of branch ``b`` from the data delay, every active
       carrier in carrier order. All branches are taken in the same cycle
   * - ``o_m_tvalid``, ``i_m_tready``, ``o_m_tdata``, ``o_m_tuser``, ``o_m_tlast``
     - out/in/out
     - Output stream of the final pass, as in ``interface.rst``
   * - ``o_dec_valid``, ``i_dec_ready``, ``o_dec_data``, ``o_dec_carrier``, ``o_dec_kind``, ``o_dec_last``
     - out/in/out
     - Carrier stream of the first pass: the decided point on the output
       scale and the reliability (``out_carrier_t``), the carrier index, its
       kind, and the flag of the last active carrier
   * - ``o_dec_y[b]``, ``o_dec_h[b]``
     - out
     - Received value and scaled estimate of branch ``b`` for the same
       carrier, both on the carrier scale
   * - ``o_dec_err``
     - out
     - Decision error of the last job (40 bits), valid from ``o_done`` until
       the next ``i_start``
   * - ``o_mer``, ``o_mer_tag``, ``o_mer_valid``
     - out
     - Symbol MER and the low 16 bits of its tag, with a one-cycle valid
       after every final pass

The transform-memory responses may arrive any number of cycles after their
requests. Requests are limited so that the responses in flight always fit the
8-entry channel buffer, and full throughput needs a latency under about 24
cycles. Responses of all branches must arrive in the same cycle, and every
response valid must answer one of our own requests, which ``vb_seq`` ensures
by routing each response to the client that read.

Every request leaves a register. We decide in each cycle whether to read in
the next one, from the next state, the next count of groups left, and the
entries in use after this cycle's read and pop (held plus outstanding, which a
response does not change). ``vb_dd`` takes our request valid as its
``i_port_busy``, so this keeps the equalizer's logic out of the write path of
``vb_dd``.

Tags on the output stream come from the descriptor. The symbol index in frame
and the frame counter read zero when the descriptor's frame-sync flag is clear.

Job sequence
------------

A job runs through five phases:

1. Preparation (13 cycles): the branch weights and the combined noise term are
   computed from the smoothed noise sums. Channel reads start at once.
2. Carriers: one active carrier per cycle while all inputs are valid and the
   output FIFO has room. The channel buffer is popped after lane 3 of a group
   and after the last active carrier.
3. Drain (23 cycles): the last carrier leaves the statistics pipeline.
4. Final pass only (18 cycles): the MER ratio, the decision-error correction
   of the branch noise sums, and the noise update (see `Noise estimate`_).
5. Flush: ``o_done`` follows once the output FIFO is empty.

The descriptor must stay unchanged from ``i_start`` until ``o_done``, because
the carrier map reads the mode and pilot phase from it while it walks.

The data-carrier count is fixed by the mode (1,512 or 6,048). In the final
pass the last flag is set on the carrier with that number, so exactly one
``tlast`` leaves per symbol. In the first pass it is set on the last active
carrier (1,705 or 6,817 carriers). A carrier map that marks more data carriers than that (an inconsistent
continual-pilot or TPS table) has the extra carriers dropped; one that marks
fewer ends the symbol without ``tlast``, and an assertion fires.

Arithmetic
----------

Rounding is round half up (add half an LSB, shift right arithmetically) and
saturation is symmetric to ±(2^(w-1) - 1), as everywhere in the block. The
places where a value is truncated instead of rounded are named below. ``>>``
is an arithmetic shift.

Estimate scale
~~~~~~~~~~~~~~

The word read from the transform memory is brought to the carrier scale with
the branch's exponent ``E`` (``i_est_exp``, sampled at the start) by the rule
of the interface specification's estimate-scale section, before anything
else uses it. A shift by 18 or more gives 0 or a saturated value for every
18-bit word, so the hardware limits the shift to 18. ``H_b`` below is the
scaled estimate.

Combining
~~~~~~~~~

Each branch ``b`` has a weight ``a_b`` (unsigned, 2^16 = 1) fixed for the job.
For every carrier that enters the datapath, with ``H_b`` the channel estimate
and ``y_b`` the received carrier (18-bit signed, carrier scale):

.. code-block:: text

   G_b  = (a_b * H_b + 2^15) >> 16              per component, 18 bits
   D    = sum_b (Re G_b * Re H_b + Im G_b * Im H_b)          37 bits unsigned
   N_re = sum_b (Re G_b * Re y_b + Im G_b * Im y_b)          38 bits signed
   N_im = sum_b (Re G_b * Im y_b - Im G_b * Re y_b)

With one branch ``a_0 = 2^16``, so ``G = H`` and the quotient ``N / D`` is
``y / H``. With two branches it is ``sum conj(H_b) y_b / s_b`` over
``sum |H_b|^2 / s_b``, because the weights are proportional to ``1 / s_b``.

Quotient
~~~~~~~~

If ``D = 0`` the output point is 0. Otherwise, with ``e`` the position of the
leading one of ``D`` and ``z = 36 - e``:

.. code-block:: text

   M    = (D << z) >> 21                         16 bits, top bit set (truncated)
   R    = recip(M)                               about 2^31 / M, 17 bits
   S_re = sat20(((N_re << z) + 2^20) >> 21)      same for S_im
   I    = sat12((S_re * R + 2^21) >> 22)         same for Q from S_im

A unit transmitted point through any channel reads 512 on the output scale.

Reciprocal
~~~~~~~~~~

``recip`` takes a 16-bit mantissa ``M`` in [2^15, 2^16):

.. code-block:: text

   x0 = RECIP_SEED[(M >> 8) & 127]              RECIP_SEED[i] = round(2^16 / (1 + (i + 0.5) / 128))
   E  = (2^32 - M * x0 + 2^14) >> 15             17 bits
   R  = (x0 * E + 2^15) >> 16                    17 bits

The seed table has 128 entries of 16 bits (``rtl/eq/vb_eq_tables_pkg.sv``,
written by ``scripts/gen_eq_tables.py``). Over all 32,768 mantissas ``R`` is
within 1.71 LSB of 2^31 / M (``make test-eq`` checks every one against NumPy
with a bound of 2 LSB).

Log table
~~~~~~~~~

Reliability, noise and MER work on a fixed-point log2 with 256 LSB per octave.
For an unsigned ``x`` with its leading one at position ``e``, ``j`` is the
seven bits below that one (zero-filled when ``e < 7``):

.. code-block:: text

   L(x) = 256 * e + LOG2_FRAC[j]                 LOG2_FRAC[j] = round(256 * log2(1 + (j + 0.5) / 128))
   L(0) = 0

Reliability
~~~~~~~~~~~

``Ln`` is the combined noise term of the job (below). Then

.. code-block:: text

   P   = (L(D) - Ln) * 1541
   rel = 0 if D = 0 or P < 0, else min((P + 2^15) >> 16, 255)

1541 is round(256 * 20 log10(2)), so one octave of ``D`` over the noise is
6.02 reliability LSB, 2 LSB per dB. With one branch the ratio is
``|H|^2 / s_0``, with two it is ``sum |H_b|^2 / s_b``.

Decisions
~~~~~~~~~

Each component of the output point is sliced on its own. A magnitude on a
decision edge goes to the outer level, and zero goes to the positive level.
``CONSTELLATION`` 3 is sliced as 64-QAM.

.. list-table::
   :header-rows: 1

   * - Constellation
     - Levels
     - Edges of the magnitude
   * - QPSK
     - ±362
     - none
   * - 16-QAM
     - ±162, ±486
     - 324
   * - 64-QAM
     - ±79, ±237, ±395, ±553
     - 158, 316, 474

The levels are ``(2i + 1) * 512 / sqrt(Es)`` and the edges ``2i * 512 / sqrt(Es)``,
rounded, with ``Es`` = 2, 10 and 42.

Noise estimate
~~~~~~~~~~~~~~

The noise of a branch is measured on the decision errors of the data carriers
of a final pass. With ``X`` the decided point on the output scale:

.. code-block:: text

   p_re  = Re H_b * Re X - Im H_b * Im X          same for p_im
   e_re  = sat18(Re y_b - ((p_re + 256) >> 9))    same for e_im
   Q_b   = sum over data carriers of e_re^2 + e_im^2     48 bits

A wrong decision hides part of the noise, because the error is then taken
to a nearer point than the one sent. At 10 dB SNR this alone makes ``Q_b``
read 1.6 dB under the noise with 16-QAM and 5.7 dB under with 64-QAM. We
take the bias out with a gain that depends on the constellation and on the
MER ratio ``r`` of the same pass (the ``L(Ps) - L(Pe)`` of `MER`_, 256 LSB
per octave, signed):

.. code-block:: text

   i     = min(max(r, 0) >> 4, 159)
   G     = NOISE_CORR[c][i]                        16 bits, 2^12 = 1
   Q'_b  = min((Q_b * G + 2^11) >> 12, 2^48 - 1)

``c`` is the job's constellation, with code 3 taken as 64-QAM. Row ``c`` of
the table holds, for every step of 1/16 octave of measured MER, the true noise
over the expected decision-error power at the Es/N0 where the slicer of that
constellation measures the step's centre, ``(16 i + 8) / 256`` octaves. For
Gaussian noise of Es/N0 = g on the unit-power constellation, ``S(g)`` is the
expected power of the decided point and ``D(g)`` that of the decision error,
each found by integrating the Gaussian exactly over every decision interval
of every level, one axis at a time. ``g`` solves ``S(g) / D(g) = 2^((16 i +
8) / 256)`` by bisection, and the entry is ``round(2^12 / (g D(g)))``, at most
65,535. ``scripts/gen_eq_tables.py`` writes the three rows (QPSK, 16-QAM,
64-QAM, 160 entries each) into ``rtl/eq/vb_eq_tables_pkg.sv``. For example a
64-QAM symbol at 10 dB SNR measures a MER of 15.7 dB (index 83), and the entry
there is 15,300, a gain of 3.74 or 5.7 dB. At high MER every entry is 4,096.
Against the exact correction the step size leaves at most 0.19 dB from 10 to
30 dB (64-QAM, where the true SNR moves 2.6 dB per dB of measured MER), as
``scripts/gen_eq_tables.py --report`` prints.

The correction assumes what the decisions see is Gaussian noise on one
branch with a flat channel, so that the MER of the output points and the
decision errors of ``Q_b`` measure the same noise. In a frequency-selective
channel the MER gives more weight to carriers in fades, and with two
branches it measures the combined noise, which is lower than that of either
branch. In both cases the gain is taken from the combined MER and applied to
every branch alike, so the weights keep their ratio, and only the combined
noise ``Ln`` moves.

The smoothed sum ``s_b`` (48 bits) is updated after the pass with
``k = AVG_SHIFT``:

.. code-block:: text

   first pass after reset or noise clear:  s_b = Q'_b
   later:                                  s_b = s_b + ((Q'_b - s_b + h) >> k),  h = 2^(k-1), or 0 for k = 0
   then s_b = max(s_b, 1)

``s_b`` is a sum over the symbol, not a mean. The carrier count is taken out in
the log domain with ``C = 3216`` in 8K and ``2704`` in 2K (round(256 * log2)
of 6,048 and 1,512).

What the estimate measures is the noise at the decision, which is what the
reliability must describe. Besides the noise of the channel it contains the
channel estimate's own error, ``|H_b - Ĥ_b|^2`` per unit point, and what the
front end adds (the part of the resampler error that changes with the
fractional delay, -36.7 dB rms in the front-end chapter). The
correction leaves both in, so the estimate reads above the noise of the
channel alone by about 10 log10(1 + v), where ``v`` is the estimate's error
power over the channel noise, and at high SNR by the front end's share as
well. For one flat path the interpolated estimate gives 1.2 to 1.5 dB from
10 to 25 dB (``v`` near 0.3), and the tap path 0.1 dB at 10 and 15 dB (see
Verification).
The quantization of the carriers and of the output scale is far below both
(the transform's SQNR is over 65 dB, and the output grid adds 1/6 LSB^2 at
512 LSB per unit, -62 dB).

Branch weights and combined noise
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before the first noise update (after reset or ``i_noise_clear``) the weights are
``2^16`` (one branch) or ``2^15`` each (two branches) and ``Ln = 5120``, the
log of a noise power of 2^20 per carrier. Afterwards, with one branch,
``a_0 = 2^16`` and ``Ln = L(s_0) - C``. With two branches:

.. code-block:: text

   T   = s_0 + s_1                                49 bits, top bit at position t
   M   = (T << (48 - t)) >> 33                    truncated
   P   = (s_1 << (48 - t)) >> 33                  truncated
   a_0 = min((P * recip(M) + 2^14) >> 15, 2^16)
   a_1 = 2^16 - a_0
   Ln  = L(s_0) + L(a_0) - 4096 - C

``Ln`` is the log of the harmonic combination ``s_0 s_1 / (s_0 + s_1)`` per
carrier, which is the noise that goes with ``D`` when the weights are
``s_other / (s_0 + s_1)``.

A branch below the lock-quality threshold is left out of combining. When
``i_branch_ok`` is set for exactly one branch ``o``, that branch gets
``a_o = 2^16`` and the other 0, and ``Ln = L(s_o) - C``, both before and after
the first noise update (``Ln`` stays 5,120 before it). When both or neither
are set the rules above apply. We need this because a silent branch gives no
decision error, so its ``s_b`` falls towards 1 and, by the rule above, would
take the whole weight from the live branch. Its noise sum is still updated, so
it takes part again from the first job after its bit returns.

MER
~~~

Over the data carriers of a final pass, with ``I, Q`` the saturated output
point and ``X`` its decision:

.. code-block:: text

   Ps  = sum |X|^2                                 40 bits
   Pe  = sum (I - Re X)^2 + (Q - Im X)^2           40 bits, 0 counts as 1
   P   = (L(Ps) - L(Pe)) * 12330
   MER = 0 if P < 0, else min((P + 2^15) >> 16, 65535)

12330 is round(256 * 16 * 10 log10(2)), so the MER is in 1/16 dB.

The MER is taken against the decisions and is not corrected, so where many
decisions fail it reads above the SNR of the points (64-QAM at 10 dB reads
about 15.7 dB). Its ratio ``L(Ps) - L(Pe)`` is what picks the noise correction.

Decision error
~~~~~~~~~~~~~~

Every job, first, trial or final, sums the decision error over the data
carriers of the symbol (1,512 or 6,048), with ``I, Q`` the saturated output
point and ``X`` its decision as in the MER:

.. code-block:: text

   dec_err = sum (I - Re X)^2 + (Q - Im X)^2      40 bits unsigned

This is ``Pe`` of the MER before its zero is replaced by 1. Pilot and TPS
carriers, which a first or trial pass also equalizes, are left out, because
they are not points of the constellation. A component error is at most
2,047 + 553, so the sum stays below 2^37 and is never saturated. It is on
the output scale, so two estimates of one symbol can be compared directly.

Saturation points
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Value
     - Saturated to
   * - Normalized numerator ``S_re``, ``S_im``
     - ±(2^19 - 1)
   * - Output ``I``, ``Q``
     - ±2,047
   * - Reliability
     - 0 to 255
   * - Branch decision error ``e_re``, ``e_im``
     - ±(2^17 - 1)
   * - MER
     - 0 to 65,535
   * - Weight ``a_0``
     - at most 2^16
   * - Noise sum ``s_b``
     - at least 1

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Join register after the carrier map, channel buffer and data inputs
   * - S
     - Estimate scaling, one stage between the join register and stage 1
   * - 1, 2
     - Weight products and their rounding
   * - 3, 4, 5
     - Six 18 x 18 products per branch, sums per branch, sums over branches
   * - 6, 7, 8
     - Leading zeros of ``D``, shift of ``D`` and ``N``, rounding of ``S``
   * - 8 to 12
     - Reciprocal: seed, ``M * x0``, correction, ``x0 * E``, rounding
   * - 13, 14
     - ``S * R`` and output saturation
   * - 6 to 14
     - Log of ``D``, ratio, gain, reliability clamp, delay
   * - 15
     - Slicer, output FIFO write
   * - 16 to 20
     - Decision powers, ``H * X``, branch errors, their squares and sums

Every multiply has a stage of its own. The largest is ``S * R`` (20 x 18 bits)
in stage 13. The noise correction of ``vb_eq_stats`` runs in its final-pass
step sequence, one register per step, and takes the 48 x 16 product as three
16 x 16 slices whose sums are spread over two steps.

``make synth BLOCK=vb_eq`` gives 96,485 cells and, before placement with the
unit settle times, a worst setup slack of 67.1 ps at the slow corner (the fetch
register to the valid bit of ``o_tm_req``). Hold at the fast corner misses by
1.3 ps on 36 endpoints (``i_rd_data`` into the join register), which is before
any hold repair.

Verification
------------

``make test-eq`` (``dv/unit/eq``) builds the one-branch and the two-branch
configuration side by side. ``gen.py`` makes random channels of one to four
taps, random QAM carriers and Gaussian noise, including carriers with a zero
channel, a channel of one LSB, full-scale channels and full-scale received
values. Every job has an estimate exponent per branch, random from -5 to 2
or fixed at -19, -18, -4, 1, 18 or 19 in the jobs that check saturation and
the shift limit, and the memory holds the channel scaled by 2^-E. The expected outputs come from ``eq_model.py``, a NumPy model written
from this chapter, and every output word, last flag, tag, decision and MER is
compared exactly, and in a first pass also the kind, received value and
scaled estimate of every branch for every active carrier. After every job
the smoothed noise sums inside
``vb_eq_stats`` are compared with the model too, because the outputs show them
only through the weights. The decision error of every job is compared with the model too.
The jobs cover 2K and 8K, QPSK, 16-QAM, 64-QAM and
the reserved constellation code, first, final and trial passes (three trial
passes in the one-branch build, one in the two-branch build, with random gaps
and backpressure, which a trial pass must ignore), ``AVG_SHIFT`` of 0 to
15, noise clears, a noise-free symbol whose noise sum is zero, zero channels
under a negative noise term, random gaps on
the carrier inputs, random backpressure on both output streams, and a reset in
the middle of a job followed by a start in the first cycle after it. The
reciprocal is run over every mantissa and compared with the model exactly and
with NumPy's 2^31 / M within 2 LSB.

The noise sums compared after every final pass are the corrected ones. Six
final passes at low SNR (64-QAM at 10 dB, 16-QAM at 11 dB, QPSK at 2 dB and
the reserved code at 14 dB on one branch, 64-QAM and 16-QAM near 10 dB on
two) put the MER ratio on the steep part of the rows and, where fades pull
the MER below zero, on the clamp at index 0. ``eq_model.py`` computes the
three correction rows itself, from its own integration of the Gaussian, and
``gen.py`` stops unless every entry of ``rtl/eq/vb_eq_tables_pkg.sv`` equals
them.

The noise estimate itself is judged at the top level by ``make
test-noise_2k_<constellation>_<snr>`` (``dv/top/tests/noise_tests.sv``), for
QPSK, 16-QAM and 64-QAM at 10, 15, 20, 25 and 30 dB SNR. Each run is one path
in 2K with 1/8 guard and ``AVG_SHIFT`` = 2, and is compared bit for bit with
the model. Over 12 output symbols, after the first 6, the mean reliability
over 2 LSB per dB is the channel-to-noise ratio that the block reports, and
with one path of unit power the true one is the SNR of the channel. The test
requires the reported ratio within 1 dB of the MER of the output points
against the sent points, which is the noise the decisions see. On the tap
path (``noise_2k_<constellation>_<snr>``), whose estimate error is small at low
SNR, it also requires the reported ratio within 1 dB of the SNR of the
channel. On the interpolated estimate (``_interp``) the estimate's own error
is part of the noise at the decision, so the AWGN figure is printed only.
Figures are in dB, positive where more noise is read than there is.

.. list-table::
   :header-rows: 1

   * - Run (seed 1)
     - Estimate over the AWGN
     - Estimate over the noise at the decision
     - Noise at the decision over the AWGN
   * - ``noise_2k_64qam_10``
     - 0.16
     - 0.09
     - 0.07
   * - ``noise_2k_64qam_15``
     - 0.11
     - 0.01
     - 0.09
   * - ``noise_2k_64qam_20``
     - 0.59
     - -0.20
     - 0.80
   * - ``noise_2k_64qam_25``
     - 1.71 (fails, listed)
     - -0.11
     - 1.82
   * - ``noise_2k_64qam_30``
     - 4.17 (fails, listed)
     - -0.22
     - 4.39
   * - ``noise_2k_16qam_10``
     - 0.08
     - -0.04
     - 0.11
   * - ``noise_2k_16qam_20``
     - 0.54
     - -0.04
     - 0.58
   * - ``noise_2k_qpsk_10``
     - 0.11
     - -0.11
     - 0.22
   * - ``noise_2k_qpsk_30``
     - 4.13 (fails, listed)
     - 0.00
     - 4.13
   * - ``noise_2k_64qam_10_interp``
     - 2.05
     - 0.60
     - 1.45
   * - ``noise_2k_64qam_15_interp``
     - 2.07
     - 0.84
     - 1.24
   * - ``noise_2k_64qam_20_interp``
     - 1.38
     - 0.06
     - 1.32
   * - ``noise_2k_64qam_25_interp``
     - 1.48
     - 0.01
     - 1.47
   * - ``noise_2k_64qam_30_interp``
     - 2.36
     - 0.05
     - 2.32
   * - ``noise_2k_16qam_10_interp``
     - 1.85
     - 0.55
     - 1.30
   * - ``noise_2k_16qam_15_interp``
     - 1.39
     - 0.07
     - 1.32
   * - ``noise_2k_16qam_20_interp``
     - 1.37
     - 0.02
     - 1.36
   * - ``noise_2k_16qam_25_interp``
     - 1.26
     - 0.03
     - 1.23
   * - ``noise_2k_16qam_30_interp``
     - 1.35
     - 0.10
     - 1.25
   * - ``noise_2k_qpsk_10_interp``
     - 1.29
     - -0.10
     - 1.40
   * - ``noise_2k_qpsk_15_interp``
     - 1.32
     - -0.05
     - 1.37
   * - ``noise_2k_qpsk_20_interp``
     - 1.16
     - -0.00
     - 1.16
   * - ``noise_2k_qpsk_25_interp``
     - 1.36
     - 0.05
     - 1.31
   * - ``noise_2k_qpsk_30_interp``
     - 2.35
     - 0.09
     - 2.26

The remaining six runs of the sweep (16-QAM at 15, 25 and 30 dB and QPSK at
15, 20 and 25 dB, all on the tap path) were not run. With 64-QAM at
15 dB on the interpolated estimate the margin is 0.16 dB, because the
estimate's error multiplies the point and is not Gaussian, while the table
assumes Gaussian noise where its slope is steepest. At 30 dB on the tap path
the output points carry a residual near -26 dB of the signal whose source was
not traced, and the estimate follows it.

.. list-table::
   :header-rows: 1

   * - Check
     - Result (``make test-eq``, seed 1)
   * - Carriers compared, one branch and two branches
     - 39,148 and 29,500, all equal to the model
   * - Reciprocal, worst error against 2^31 / M
     - 1.703 LSB (mantissa 33,789)
   * - 2K final pass without backpressure
     - 1,762 cycles
   * - 2K trial pass without input gaps
     - 1,744 cycles, as a first pass

The test does not check the MER or the reliability against a floating-point
reference, and it does not run the equalizer against ``vb_tint`` or
``vb_seq``.

``make formal`` proves the output order with SymbiYosys on
``formal/out_order``. For this the unit and its carrier map take the transform
size and the active and data carrier counts of each mode as parameters
(``LOG2_8K``, ``LOG2_2K``, ``ACTIVE_8K``, ``ACTIVE_2K``, ``DATA_8K``,
``DATA_2K``), which default to the DVB-T values. The harness builds 49 active
carriers on a 64-point transform and 25 on a 32-point transform. Continual
pilots at carriers 0 and 29 and TPS carriers at 5 and 40 leave 41 and 21 data
carriers at every pilot phase, so a 64-point symbol has more data carriers
than the 32-entry output FIFO holds and the room check before the datapath
is exercised. Final passes run back to back in both modes. The transform
memory answers after its fixed latency, every other input is free (output
backpressure, data-delay gaps, resets at any time), and the descriptor is held
during a job. The tag of each job is that of the job before plus one plus a
free count of zero to three dropped windows.

The proof abstracts the data. The arithmetic outputs of the datapath and all
outputs of ``vb_eq_stats`` are cut points, which take any value in every
cycle, so the end of the preparation and of the noise update may come at any
time. What is proved therefore holds for any channel, carrier values and
statistics timing.

A property of the output stream is not inductive by itself, because it
depends on every carrier in flight. The harness adds lemmas for that: the
carrier map's walker, its table pointers and the presented carrier agree with
the tables, the data count equals the carriers sent plus those in the FIFO
and in the 17 stages from the join register to the FIFO, and in the drain
only the stages a carrier can still occupy are valid. One data-carrier number
is watched. It is free but fixed for the run, so what is shown for it holds
for every number. The harness follows that carrier from the join register
through the stages into its FIFO slot, and the lemmas fix its value, its last
flag and how many carriers are ahead of it. With the lemmas every property
is inductive, and k-induction of depth 1 proves it.

.. list-table::
   :header-rows: 1

   * - Property
     - Result
   * - A carrier leaves only while a job runs, with that job's tag, and a
       final pass sends no decision
     - Proved, unbounded
   * - Transfer k of a symbol is data carrier k of its pilot phase, so every
       data carrier leaves exactly once and in carrier order, and ``tlast``
       marks the last one
     - Proved, unbounded
   * - ``o_done`` comes only after all data carriers of the symbol have left
     - Proved, unbounded
   * - The first carrier of a symbol carries the tag of the symbol before
       plus one plus the dropped windows between them
     - Proved, unbounded

The engine is smtbmc with yices. In ``make formal`` the proof took 123 s of
wall time and 45 s of process time on the shared 8-core machine at a load of
about 25. All four proofs of ``make formal`` took 4 minutes 3 seconds there.

The harness assumes three promises of ``vb_seq``: a job starts only while the
equalizer is idle, the descriptor stays unchanged until ``o_done``, and every
final pass belongs to a new symbol. ``formal/out_once`` proves them of
``vb_seq`` (see the sequencer chapter). The tag steps themselves come from
``vb_loops`` and are assumed.

Four faults planted in copies of the RTL each make the proof fail: the last
flag one carrier early, the FIFO read from the write pointer, a TPS carrier
one place early in the carrier map, and the room check before the datapath
removed. These are deliberate test bugs, and the failures are failed
induction steps, not traces from reset.

The same properties run in simulation. ``make test-out_order`` drives the
harness with random jobs in both modes, random phases, tag jumps, bursts of
output backpressure that fill the FIFO, data-delay gaps and resets in
mid-job, and checks them as concurrent assertions on every carrier, not only
the watched one, with the lemmas as one more assertion. At seed 1 it runs 600
symbols (310 of them at 64 points) with the FIFO full in 2,106 cycles, 463
tag jumps and 6 resets. The copy with the early last flag fails there on
``ap_last_flag``.

At full size ``vb_eq`` checks the final-pass stream itself in every test that
runs it, with ``ap_out_ascending``, ``ap_final_data_only``,
``ap_tlast_count``, ``ap_symbol_complete``, ``ap_out_in_job``,
``ap_out_tag``, ``ap_final_no_decisions`` and ``ap_desc_held``.
