Floating-point comparison
=========================

The RTL must lose no more than 0.5 dB of channel-estimate MSE and of output
MER against a floating-point model of the same algorithms, over a random
channel set at input SNR from 10 to 30 dB. We measure this at the top level.
A run from cold records what the equalizer of branch 0 took in, and
``dv/py/top_float.py`` feeds the same received carriers to the float model of
``dv/py/float_model.py``. Both estimators therefore see the same transform
output, window timing, common-phase correction and centre delay, so any
difference between them comes from the arithmetic.

Recorded run
------------

Every recorded test (``float_*`` and ``rand_*``) is a normal top-level
datapath test. Every output symbol is compared bit for bit with the top-level
model and matched to its transmitted symbol. The model writes
``float_record.txt`` in the run folder while it follows the RTL, and the test
adds the output words and the truth at the end.

.. list-table::
   :header-rows: 1

   * - Line
     - Contents
     - Written by
   * - ``P``
     - Test, channel name, mode, guard divisor, SNR, constellation, estimation
       mode, ``NOISE_CTRL.AVG_SHIFT``, Doppler in Hz, ``EST_CTRL.TAP_CAP``,
       ``CTRL.DD_ENABLE``, ``ITER_CAP``, ``SEARCH_WIN``, ``TAP_THRESH.START``
       and ``FALL``, ``LSE_THRESH``, ``DD_CTRL.REL_MIN`` and ``SWEEPS``,
       ``DD_TAP_THRESH.START`` and ``FALL``, and ``DD_LSE_THRESH``
     - Test, from the registers after the tables are loaded
   * - ``G``
     - The 64 words of the inverse gain table
     - Test, read back with ``P``
   * - ``Y``
     - Tag, mode, pilot phase, window offset and epoch of a symbol, and every
       active carrier of its data extraction on the carrier scale
     - Model, at each data extraction
   * - ``F``
     - Tag and ``τc`` of each frequency-interpolation job, and its estimation
       mode
     - Model
   * - ``H``
     - Tag, whether the noise sum is valid, the noise sum ``s_0`` that the
       reliability of this symbol uses, the estimate exponent ``E``, and the
       estimate words that the equalizer read for every active carrier
     - Model, at each final equalizer pass
   * - ``O``
     - Tag, transmitted record, and I, Q and reliability of every output
       carrier
     - Test, from the output monitor
   * - ``X``
     - Every transmitted active carrier of a record, unit amplitude, for the
       record of every output symbol and the three records on each side
     - Test
   * - ``C``
     - Delay and complex gain of every path, averaged over the useful part of
       the record's symbol, for the same records
     - Test

``dv/top/check.py`` runs after every top-level test that passed and judges
the recorded tests. A recorded test whose record is missing, unreadable or
without a symbol that can be compared fails.

Float estimate
~~~~~~~~~~~~~~

A symbol is compared when it left the output and the float model has what
it needs. In two-dimensional mode that is the three symbols on each side
recorded in the same epoch, because the RTL never interpolates pilots of two
epochs. The first outputs after lock are therefore left out. The received
carriers of each neighbour are turned into the window timing of the target
by ``exp(+j 2π b d / N)``, with ``d`` the difference of window offsets, as
the pilot store does. The float model then forms pilot LS values, linear time
interpolation and cubic frequency interpolation centred on the recorded
``τc``. It equalizes by division and saturates I and Q at 2,047/512, as the
output format does, because otherwise a carrier in a deep fade would decide
the float MER on its own.

With ``TAP_CAP`` above 0 the float model runs the tap path of the job list on
the same grid response: the grid search over N/3 around ``τc``, the
re-estimation and the gain correction with the recorded table (16,384 is 1.0),
and with ``DD_ENABLE`` the decision-directed pseudo-pilots and the search over
``SEARCH_WIN``. In one-dimensional mode the values of the grid taps come from
the symbol's own pilots instead, from zero in list order for ``SWEEPS``
sweeps. The search takes the recorded register values. It works on the
impulse response of ``np.fft.ifft``, where a unit path reads K/N, so a count
of ``START`` is worth 2^8 / (8,192 N) there and a count of ``LSE_THRESH``
2^32 / (8,192 N)^2, and the threshold falls by truncation on the count, as
the register does. The estimate words of the record are brought to the
carrier scale with their exponent by the rule of the interface's
estimate-scale section before anything is compared.

Truth
~~~~~

The channel that a window saw is the recorded paths with their averaged
gains, turned by one timing and one complex gain, times a smooth correction
of degree 8 across the band. The three are fitted by weighted least squares
to the received carriers over every active carrier of the symbol, so they take
up the window position, the fractional sampling phase, the common phase and
the front end's response. Its 11 complex parameters cost about 0.6 % of the
noise over the 1,705 carriers of 2K. The remaining noise, ``|y - H x|^2`` over
data carriers, is printed as ``residual_db`` against the channel's AWGN. It
reads about 0 dB for a clean reception, and more with Doppler or where the
window lets in the neighbouring symbol, because that interference is noise
to both estimators. The testbench matches each output to the record that gives
the best MER, at any MER, because at 10 dB SNR a correct output can read near
0 dB. The comparison then requires the matched record to fit the received
carriers at least 3 dB better than the records before and after it, and a
run that fails this fails as matched to the wrong record.

Ideal reception
~~~~~~~~~~~~~~~

The float model also runs on an ideal reception of the same paths: every
symbol of the span is the target's fitted channel (its timing, gain and band
correction applied to that symbol's own paths) times the transmitted
carriers, plus Gaussian noise at the nominal SNR. The noise is raised by the
resampler error that changes with the fractional delay (-36.7 dB of the
signal, from the front-end chapter) and by ``(π fd)^2 / 3`` of the signal for
a maximum Doppler of ``fd`` carrier spacings, an upper bound on inter-carrier
interference. This figure (``mer_ideal_db``) shows what the algorithms reach
when the front end, the loops and window placement work as intended. It is
the MER bound of the random runs and is reported for the named channels.

Figures and bounds
------------------

Every figure is taken over the data carriers of all compared symbols of a run.

.. list-table::
   :header-rows: 1

   * - Figure
     - Definition
     - Bound
   * - ``mse_rtl_db``, ``mse_float_db``
     - Mean ``|Ĥ - H|^2`` over the AWGN variance, in dB
     - RTL within ±0.5 dB of float
   * - ``mer_rtl_db``, ``mer_float_db``
     - Transmitted power over the error of the output points against the
       transmitted points (RTL output divided by 512)
     - RTL within ±0.5 dB of float
   * - ``mer_ideal_db``
     - The same for the float model on ideal reception
     - RTL at most 0.5 dB below it in the random runs, reported in the
       named runs
   * - ``residual_db``
     - Noise and interference left by the truth, over the AWGN
     - Reported
   * - ``rel_vs_float_lsb``
     - Mean RTL reliability minus that of a float equalizer that measures
       noise on its own decisions with the specified smoothing, started from
       the RTL's noise sum at the first compared symbol
     - Within ±1 LSB (0.5 dB)
   * - ``rel_vs_scale_lsb``
     - Mean RTL reliability minus the interface's log scale computed in
       floating point from the RTL's own estimate and noise estimate, over
       carriers that neither clamps (``unclamped_carriers``)
     - Within ±1 LSB (0.5 dB)
   * - ``rel_vs_truth_lsb``
     - Mean RTL reliability minus the true ``|H|^2`` over the residual noise,
       over the same carriers
     - Reported
   * - ``rel_channel_part_lsb``
     - The part of ``rel_vs_truth_lsb`` that the channel estimate's error
       explains, ``20 log10(|Ĥ| / |H|)`` at 2 LSB per dB
     - Reported
   * - ``noise_vs_residual_db``, ``noise_vs_awgn_db``
     - The RTL's noise estimate (``s_0`` over 1,512 or 6,048) against the
       residual noise of the truth and against the channel's AWGN
     - Reported
   * - ``decision_errors``
     - Share of output points sliced to a wrong point
     - Reported

The distance of the reliability from the truth has two parts, the noise
estimate's error (twice ``noise_vs_residual_db``, with the opposite sign) and
the channel estimate's (``rel_channel_part_lsb``). Both belong to the
algorithms, and the float model shares them, so only the log scale itself is
held to a bound against floating point. A wrong decision hides part of its
error, and both the RTL and the float equalizer take that bias out with the
decision-error correction of the equalizer chapter (the float one from the
same curve without the table's steps).

Channel set
-----------

The named channels are given in fractions of the guard length ``G``. Path
phases are random, the total power is one, and pre-echoes move the earliest
path to delay 0 of the channel model. Doppler is a sum of eight sinusoids per
path at the given maximum frequency, where 100 Hz is highway speed at about
800 MHz (0.0224 carrier spacings in 2K, 0.0896 in 8K). Every run also has a
random carrier offset within ±8 carriers and a sampling offset within ±100 ppm.

.. list-table::
   :header-rows: 1

   * - Name
     - Paths (delay, power)
     - Doppler
   * - ``flat``
     - (0, 0 dB)
     - none
   * - ``echo``
     - (0, 0 dB), (G/4, -3 dB)
     - none
   * - ``guardend``
     - (0, 0 dB), (0.9 G, -3 dB)
     - none
   * - ``preecho``
     - (0, 0 dB), (-G/8, -6 dB), (G/3, -10 dB)
     - none
   * - ``highway``
     - (0, 0 dB), (G/16, -2 dB), (G/8, -4 dB), (G/4, -8 dB), (3G/8, -12 dB),
       (G/2, -16 dB)
     - 100 Hz

A test named ``float_<mode>_g<guard>_<channel>_<SNR>`` runs one channel at
one SNR in dB, for example ``float_2k_g8_echo_20``. The suffix ``_1d``
selects one-dimensional estimation, ``_taps`` the tap search and ``_dd`` the
decision-directed pass as well, in that order. ``float_tap_echo_2k`` is
``tap_echo_2k`` with a record, on the same signal and settings.

Random channels
~~~~~~~~~~~~~~~

``rand_2k_<name>``, ``rand_8k_<name>`` and ``rand_any_<name>`` draw the
transmitter and the channel with ``randomize()``, on the test seed salted by
the name, so every name is a fixed seed. A number after the name replaces the
drawn SNR with that many dB on the same draw, so ``rand_2k_c_15`` is the
channel of ``rand_2k_c`` at 15 dB. The suffix ``_1d`` then selects
one-dimensional estimation, and ``_taps`` and ``_taps_dd`` run the same
signal through the tap path. The transmitter draws the mode (2K only for
``rand_2k`` and 8K only for ``rand_8k``), the guard interval and the
constellation. The channel draws:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Range
   * - Paths
     - 1 to 32, main path at 0 dB, others uniform in -20 to 0 dB
   * - Delays
     - Late echoes up to 0.8 G. When the drawn pre-echo bit is set, delays
       also reach 0.2 G before the main path.
   * - Doppler
     - 0 to 100 Hz
   * - SNR
     - 10 to 30 dB
   * - Carrier and sampling offset
     - ±8 carriers, ±100 ppm

The output must match the model bit for bit, its MER must be within 0.5 dB
of the float model's on the same received carriers, and at most 0.5 dB below
the float model's on ideal reception.

Runs
----

CI runs a short 2K set (``FLOAT_CI_TESTS`` in ``dv/top/tests.mk``) and
``make long`` a larger one (``FLOAT_LONG_TESTS``). Both hold runs of the
interpolation path and of the tap path. ``make float-set`` runs the random
set of ``FLOAT_SET_TESTS`` outside both, two runs at a time: every shipped
configuration (two- and one-dimensional, each with the interpolated estimate
and with the tap path and the decision-directed pass) on the channels ``a``
to ``h`` of ``rand_2k`` at 10, 15, 20, 25 and 30 dB, and of ``rand_8k`` at
10, 20 and 30 dB. It prints the worst MSE and MER difference of each
configuration with the run that gave it, and fails on a run that fails its
comparison and is not a listed known failure, or that has not run.
``make float-set-report`` judges the finished runs again without running
any.

A tap-path run loads the kernel and the gain table that
``scripts/gen_tapest_gain.py`` gives for the Lagrange coefficients, and the
settings below. Thresholds are given as a share of a unit path, which reads
32 K counts of ``START`` on the carrier scale.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - ``TAP_CAP``, ``ITER_CAP``, ``SEARCH_WIN``
     - 32, 48, N
   * - ``TAP_THRESH``
     - ``START`` 3% of a unit path (1,637 in 2K, 6,544 in 8K), ``FALL`` 65,535
   * - ``DD_TAP_THRESH``
     - ``START`` half of that, ``FALL`` 65,535
   * - ``LSE_THRESH``, ``DD_LSE_THRESH``
     - 0
   * - ``DD_CTRL``
     - ``REL_MIN`` 40 (20 dB), ``SWEEPS`` 1

With ``FALL`` at 65,535 the threshold drops by one count per iteration, so a
search ends when no peak is left above about 3% of a unit path, or at a cap.
A decision
is taken as a pseudo-pilot only where the carrier's own SNR reaches 20 dB,
because a 64-QAM decision below that is often wrong. A tap-path run feeds one
sample in 40 cycles in 2K (80 in 8K), because the longer job list would not
fit a symbol at the interpolation path's rate. ``float_tap_echo_2k`` keeps the
settings of ``tap_echo_2k`` (``TAP_CAP`` and ``ITER_CAP`` 8, ``START`` 2,048,
``FALL`` 57,344).

Results
-------

Every run below was made with ``make test-<name>`` at seed 1 on the
interpolation path (``TAP_CAP`` 0). In every run all 16 output symbols matched
the top-level model bit for bit, and the RTL's channel-estimate MSE and output
MER were within 0.01 dB of the float model's on the same received carriers,
so the specification's 0.5 dB bound holds with a wide margin wherever it was
measured. The reliability kept to its log scale within 0.02 LSB on average,
and to the float equalizer's within 0.02 LSB. MSE is over the AWGN variance,
and the last two columns are ``residual_db`` and ``noise_vs_awgn_db``.

.. list-table::
   :header-rows: 1

   * - Test
     - SNR (dB)
     - MSE RTL, float (dB)
     - MER RTL, float (dB)
     - MER ideal (dB)
     - Residual (dB)
     - Noise vs AWGN (dB)
   * - ``float_2k_g16_highway_20_1d``
     - 20.0
     - -3.10, -3.10
     - 9.16, 9.16
     - 9.33
     - +0.28
     - +0.62
   * - ``float_2k_g4_guardend_30``
     - 30.0
     - 27.39, 27.39
     - -0.58, -0.58
     - -0.59
     - +0.52
     - +21.20
   * - ``float_2k_g8_echo_10``
     - 10.0
     - -5.00, -5.00
     - 2.65, 2.65
     - 2.99
     - +0.00
     - -4.33
   * - ``float_2k_g8_echo_10_1d``
     - 10.0
     - -1.41, -1.41
     - 3.44, 3.44
     - 3.58
     - -0.01
     - -3.55
   * - ``float_2k_g8_echo_20``
     - 20.0
     - -4.90, -4.90
     - 14.04, 14.04
     - 13.88
     - +0.04
     - +0.12
   * - ``float_2k_g8_echo_20_1d``
     - 20.0
     - 5.80, 5.80
     - 1.99, 1.99
     - 4.27
     - +5.48
     - +5.33
   * - ``float_2k_g8_echo_30``
     - 30.0
     - 6.04, 6.04
     - 12.90, 12.90
     - 23.23
     - +10.86
     - +10.58
   * - ``float_2k_g8_echo_30_1d``
     - 30.0
     - 15.96, 15.96
     - 10.83, 10.83
     - 10.83
     - +0.55
     - +12.85
   * - ``float_2k_g8_flat_10``
     - 10.0
     - -5.04, -5.04
     - 8.57, 8.57
     - 8.72
     - +0.04
     - -4.76
   * - ``float_2k_g8_flat_10_1d``
     - 10.0
     - -3.72, -3.72
     - 8.16, 8.16
     - 8.15
     - +0.04
     - -4.69
   * - ``float_2k_g8_flat_20``
     - 20.0
     - -4.99, -4.99
     - 18.88, 18.88
     - 18.80
     - +0.06
     - +0.60
   * - ``float_2k_g8_flat_20_1d``
     - 20.0
     - -3.47, -3.47
     - 18.29, 18.29
     - 18.34
     - +0.06
     - +0.96
   * - ``float_2k_g8_flat_30``
     - 30.0
     - -3.70, -3.70
     - 28.89, 28.89
     - 28.05
     - +0.61
     - +1.57
   * - ``float_2k_g8_flat_30_1d``
     - 30.0
     - -2.60, -2.60
     - 28.19, 28.20
     - 27.60
     - +0.61
     - +1.85
   * - ``float_2k_g8_guardend_10``
     - 10.0
     - -2.91, -2.91
     - 4.18, 4.18
     - 4.10
     - -0.01
     - -3.89
   * - ``float_2k_g8_guardend_10_1d``
     - 10.0
     - 7.97, 7.97
     - -2.21, -2.21
     - -2.16
     - +0.02
     - +2.29
   * - ``float_2k_g8_guardend_20``
     - 20.0
     - 3.76, 3.76
     - 11.51, 11.51
     - 11.43
     - +0.01
     - +2.47
   * - ``float_2k_g8_guardend_20_1d``
     - 20.0
     - 17.73, 17.73
     - -1.15, -1.15
     - -1.13
     - +0.11
     - +11.68
   * - ``float_2k_g8_guardend_30``
     - 30.0
     - 12.96, 12.96
     - 13.69, 13.69
     - 13.70
     - +1.39
     - +11.16
   * - ``float_2k_g8_guardend_30_1d``
     - 30.0
     - 27.68, 27.69
     - -0.89, -0.89
     - -0.88
     - +0.91
     - +21.64
   * - ``float_2k_g8_highway_10``
     - 10.0
     - -4.70, -4.70
     - 2.39, 2.39
     - 2.68
     - +0.15
     - -2.89
   * - ``float_2k_g8_highway_10_1d``
     - 10.0
     - -0.69, -0.69
     - 3.53, 3.53
     - 3.37
     - +0.09
     - -2.85
   * - ``float_2k_g8_highway_20``
     - 20.0
     - -3.98, -3.98
     - 7.37, 7.36
     - 6.71
     - +0.43
     - +2.22
   * - ``float_2k_g8_highway_20_1d``
     - 20.0
     - 7.48, 7.48
     - 3.93, 3.93
     - 3.76
     - +0.67
     - +3.57
   * - ``float_2k_g8_highway_30``
     - 30.0
     - 4.84, 4.84
     - 8.95, 8.95
     - 12.10
     - +8.69
     - +8.83
   * - ``float_2k_g8_highway_30_1d``
     - 30.0
     - 13.36, 13.36
     - 10.67, 10.67
     - 11.34
     - +7.25
     - +11.27
   * - ``float_2k_g8_preecho_10``
     - 10.0
     - -5.14, -5.14
     - 4.26, 4.26
     - 4.36
     - +0.11
     - -4.59
   * - ``float_2k_g8_preecho_10_1d``
     - 10.0
     - -0.48, -0.48
     - 3.40, 3.40
     - 3.57
     - +0.16
     - -3.23
   * - ``float_2k_g8_preecho_20``
     - 20.0
     - -3.81, -3.81
     - 13.85, 13.85
     - 14.54
     - +1.27
     - +0.90
   * - ``float_2k_g8_preecho_20_1d``
     - 20.0
     - 6.73, 6.73
     - 9.52, 9.52
     - 9.90
     - +1.27
     - +4.06
   * - ``float_2k_g8_preecho_30``
     - 30.0
     - 0.22, 0.22
     - 21.21, 21.21
     - 24.21
     - +3.99
     - +7.26
   * - ``float_2k_g8_preecho_30_1d``
     - 30.0
     - 16.90, 16.90
     - 9.82, 9.82
     - 10.19
     - +6.04
     - +13.90
   * - ``float_8k_g8_echo_20``
     - 20.0
     - -4.96, -4.96
     - 13.95, 13.95
     - 13.84
     - +0.07
     - +0.23
   * - ``float_8k_g8_highway_20_1d``
     - 20.0
     - 4.20, 4.20
     - 3.53, 3.53
     - 2.55
     - +4.19
     - +5.22
   * - ``rand_2k_a``
     - 28.3
     - 0.98, 0.98
     - 12.66, 12.66
     - 13.11
     - +4.36
     - +12.61
   * - ``rand_2k_b``
     - 26.8
     - 11.18, 11.18
     - 4.65, 4.65
     - 6.77
     - +10.13
     - +9.78
   * - ``rand_2k_c``
     - 26.8
     - -3.80, -3.80
     - 15.62, 15.62
     - 15.81
     - +1.15
     - +2.67
   * - ``rand_2k_d``
     - 12.6
     - 9.50, 9.50
     - -3.32, -3.32
     - 4.96
     - +0.15
     - +4.20
   * - ``rand_2k_e``
     - 30.0
     - 6.78, 6.78
     - 10.08, 10.08
     - 13.51
     - +9.34
     - +10.79
   * - ``rand_2k_f``
     - 22.4
     - -5.08, -5.08
     - 13.18, 13.17
     - 12.95
     - +0.08
     - +0.88
   * - ``rand_2k_g``
     - 20.6
     - -3.83, -3.83
     - 8.72, 8.73
     - 9.61
     - +1.14
     - +1.21
   * - ``rand_2k_h``
     - 10.1
     - -4.94, -4.94
     - 1.92, 1.92
     - 2.01
     - +0.02
     - -4.49
   * - ``rand_any_a``
     - 10.1
     - -0.67, -0.67
     - 0.01, 0.01
     - -0.26
     - +0.59
     - -1.08
   * - ``rand_any_b``
     - 28.0
     - 22.12, 22.12
     - -2.75, -2.75
     - -2.26
     - +16.21
     - +22.69

``rand_any_a`` and ``rand_any_b`` drew 8K. The row of ``rand_2k_a`` was
measured again with ``make test-rand_2k_a`` on a later tree than the other
rows, which were not. Not measured on the interpolation path: the other 8K
runs of ``make long``, and two branches.

The figures that do not concern the arithmetic show where the receiver loses
against ideal reception:

* An echo far from ``τc`` is attenuated or aliased by the interpolator in RTL
  and float alike, as the centre stays on the main path while no tap list
  exists. The 1/4-guard echo at 0.9 G aliases on the third-carrier grid
  (``float_2k_g4_guardend_30``, -0.6 dB MER), and at 1/8 the same echo is
  beyond the twelfth-carrier grid's range in one-dimensional mode.
* A high ``residual_db`` means the received carriers carry interference that
  no estimator removes. In ``float_2k_g8_echo_30`` and
  ``float_2k_g8_echo_20_1d`` the window starts 16 and 36 samples after the
  main path instead of 16 before it, and in ``float_2k_g8_preecho_30`` it
  starts 5.5 samples after the pre-echo. These figures were measured with the
  timing from the peak and were not measured again after the timing from the
  rise. ``rand_2k_b`` and ``rand_2k_d`` pass with it, while ``rand_2k_e`` and
  ``rand_2k_g`` (1/16, still timed from the peak) miss the ideal-reception
  bound by 3.88 and 0.66 dB and are known failures.
* With 64-QAM at 10 dB SNR about three quarters of the decisions are wrong,
  and before the decision-error correction the noise estimate read 2.8 to
  4.8 dB under the AWGN in the runs whose estimate MSE is below the noise and
  whose residual is under 1 dB. In the same runs at 20 to 30 dB it read 0.1
  to 2.2 dB above the AWGN, because the estimate's own error and the front
  end's count as noise. These figures were not measured again with the
  correction.

Tap path
~~~~~~~~

The runs below were made with ``make test-<name>`` at seed 1, and
``float_tap_echo_2k`` also with ``SEED`` 2, 3 and 5. The four runs
``float_2k_g8_echo_10_taps_dd``, ``float_2k_g8_echo_20_taps``,
``float_2k_g8_echo_30_taps_dd`` and ``float_2k_g8_preecho_20_taps`` were made
again after the tap values went to half scale, and their rows give the new
figures, within 0.01 dB of the float model. The other rows predate that
change. Every output symbol
matched the top-level model bit for bit. The float model ran the same searches
with the same registers on the same received carriers, and the RTL's
channel-estimate MSE and output MER were each within 0.05 dB of its figures,
against the specification's 0.5 dB. The reliability kept to the float
equalizer's within 0.03 LSB. ``float_tap_echo_2k`` compares three symbols,
``float_tap_deep_fade_2k`` the eleven symbols clear of its fade, and the
others thirteen.

.. list-table::
   :header-rows: 1

   * - Test
     - SNR (dB)
     - MSE RTL, float (dB)
     - MER RTL, float (dB)
     - MER ideal (dB)
     - Residual (dB)
   * - ``float_2k_g8_echo_10_taps_dd``
     - 10.0
     - -12.95, -12.95
     - 4.72, 4.72
     - 5.00
     - -0.02
   * - ``float_2k_g8_echo_20_taps``
     - 20.0
     - -6.66, -6.66
     - 14.88, 14.87
     - 14.86
     - +0.15
   * - ``float_2k_g8_echo_20_taps_dd``
     - 20.0
     - -10.34, -10.35
     - 15.09, 15.09
     - 15.03
     - +0.04
   * - ``float_2k_g8_echo_30_taps_dd``
     - 30.0
     - 1.43, 1.44
     - 21.89, 21.88
     - 21.32
     - +0.44
   * - ``float_8k_g8_echo_20_taps_dd``
     - 20.0
     - -7.52, -7.47
     - 14.81, 14.81
     - 14.83
     - +0.12
   * - ``float_2k_g8_preecho_20_taps``
     - 20.0
     - -2.55, -2.55
     - 14.44, 14.45
     - 14.36
     - +0.17
   * - ``float_tap_echo_2k``, seed 1
     - 25.0
     - -3.46, -3.46
     - 19.23, 19.23
     - 18.68
     - +0.08
   * - ``float_tap_echo_2k``, seed 2
     - 25.0
     - -1.20, -1.19
     - 18.95, 18.95
     - 18.75
     - -0.10
   * - ``float_tap_echo_2k``, seed 3
     - 25.0
     - -4.92, -4.92
     - 19.93, 19.93
     - 19.53
     - +0.06
   * - ``float_tap_echo_2k``, seed 5
     - 25.0
     - 7.49, 7.49
     - 13.02, 13.02
     - 12.83
     - +0.11
   * - ``float_tap_deep_fade_2k``
     - 25.0
     - 6.73, 6.73
     - 13.32, 13.32
     - 13.30
     - +0.22
   * - ``rand_2k_a_taps_dd``
     - 28.3
     - 6.60, 6.61
     - 10.47, 10.48
     - 10.46
     - +3.98
   * - ``rand_2k_b_taps_dd``
     - 26.8
     - 5.02, 5.02
     - 10.01, 10.00
     - 10.83
     - +3.57
   * - ``rand_2k_c_taps_dd``
     - 26.8
     - 4.52, 4.52
     - 15.44, 15.49
     - 14.61
     - +0.32
   * - ``rand_2k_h_taps_dd``
     - 10.1
     - -5.77, -5.77
     - 1.89, 1.89
     - 1.99
     - -0.02

The float model with the interpolated estimate alone, on the received
carriers of the same runs, reads 2.60, 13.86 and 23.91 dB for the echo at 10,
20 and 30 dB (the 2K ``_taps_dd`` runs), 13.89 dB for the 8K echo, and 12.67, 7.40, 16.55 and 1.86 dB for
``rand_2k_a``, ``b``, ``c`` and ``h`` (``--caps 0 0``). With the settings
above the tap path therefore gains 0.9 to 2.6 dB at 10 and 20 dB SNR and on
the 501-sample spread of ``rand_2k_b``. It loses 2.0 dB at 30 dB, 2.2 dB on
the twelve paths within 59 samples of ``rand_2k_a`` and 1.1 dB on
``rand_2k_c``, in RTL and float alike, because a path between samples spreads
over several taps and close paths share them. The
window of both random runs lets in interference (residual 3.6 and 4.0 dB),
which no estimator removes.
``rand_2k_b_taps_dd`` misses the ideal-reception bound by 0.82 dB and is a
known failure, like ``rand_2k_b``.

The one-dimensional tap runs of ``make long``
(``float_2k_g8_highway_20_1d_taps`` and its ``_dd`` run) were not run again
for this chapter. The one-dimensional tap path with the decision-directed pass
is measured on the random set below, where every output matched the model bit
for bit.

``tap_echo_2k`` runs two paths with ``TAP_CAP`` 8. A path whose delay falls
between samples reads as a tap with neighbours 5 to 20 dB down, and eight taps
no longer hold both paths once each needs more than four. At seed 5 the echo
is 68 samples late, the main path sits about half a sample off the grid (its
neighbour reads 5 dB down), and the output reads 12.8 to 13.2 dB against the
test's 15 dB bound. The float model gives 13.02 dB on the same received
carriers, as the RTL does. On the same carriers it gives 19.29 dB with
``TAP_CAP`` and ``ITER_CAP`` at 16, 19.62 dB with 32 and 48, and 13.80 dB with
the interpolated estimate alone (``python3 dv/py/top_float.py --caps 16 16``
on the run folder). The loss therefore belongs to the specified search at
that cap and not to the RTL. At seeds 1 to 3 both paths sit near a sample and
the output reads 18.95 to 19.93 dB.

``float_tap_deep_fade_2k`` is ``tap_deep_fade_2k`` with a record. Its -3 dB
echo lies 28 samples after the main path, with a sampling offset of
-67.6 ppm, and the test runs ``TAP_CAP`` and ``ITER_CAP`` 8. The RTL and the
float model read 13.32 dB over the symbols clear of the fade. On the same
received carriers the float model reads 13.32 dB with ``ITER_CAP`` up to 48
at ``TAP_CAP`` 8, 17.06 dB with ``TAP_CAP`` 12, 16 or 32, and 15.40 dB with
the interpolated estimate alone (``--caps``). Eight taps therefore do not
hold these two paths, and more iterations do not help. The loss belongs to
the specified search at that cap, as in ``tap_echo_2k`` at seed 5.
``tap_deep_fade_taps32_2k`` runs the same signal with ``TAP_CAP`` 32 and
``ITER_CAP`` 48 and reads 16.80 dB at its lowest symbol.


Random channel set
~~~~~~~~~~~~~~~~~~

The runs below were made with ``make float-set`` (``FLOAT_SET_TESTS``) at
seed 1, two at a time on a loaded machine, in the list's order until the time
set aside for them ran out. They cover all four configurations at 10, 15, 20,
25 and 30 dB on ``rand_2k_a`` (1/32, 12 paths within 59 samples, 97.7 Hz),
``rand_2k_b`` (1/4, 28 paths, 2.4 Hz) in all four at 10 and 15 dB, and
``rand_8k_a`` (1/16, 32 paths, 97.1 Hz) with the interpolated
estimate in two dimensions at 10 dB, which timed the 8K runs. That is 29 of
the 256 runs of the set. ``rand_2k_b`` from 20 dB up, the channels ``c`` to
``h`` of ``rand_2k`` and the other 95 runs of ``rand_8k`` were not run. A 2K
run took 27 to 47 s of CPU time with the interpolated estimate and 119 to
319 s with the tap path, and the 8K run 302 s.

Every output symbol of every run matched the top-level model bit for bit,
the one-dimensional tap path included. The RTL's channel-estimate MSE and
output MER were within 0.03 dB of the float model's on the same received
carriers in every run, against the specification's 0.5 dB. The first table
gives the worst difference of each configuration and the run that gave it.

.. list-table::
   :header-rows: 1

   * - Mode
     - Estimation
     - Estimate
     - Runs
     - Worst MSE difference (dB)
     - Worst MER difference (dB)
   * - 2K
     - 2D
     - interpolated
     - 7
     - -0.00 (``rand_2k_a_10``)
     - -0.00 (``rand_2k_a_10``)
   * - 2K
     - 2D
     - tap path and pass
     - 7
     - -0.03 (``rand_2k_b_10_taps_dd``)
     - -0.01 (``rand_2k_a_25_taps_dd``)
   * - 2K
     - 1D
     - interpolated
     - 7
     - -0.00 (``rand_2k_a_10_1d``)
     - -0.00 (``rand_2k_a_10_1d``)
   * - 2K
     - 1D
     - tap path and pass
     - 7
     - -0.00 (``rand_2k_a_10_1d_taps_dd``)
     - -0.03 (``rand_2k_a_30_1d_taps_dd``)
   * - 8K
     - 2D
     - interpolated
     - 1
     - -0.00 (``rand_8k_a_10``)
     - -0.00 (``rand_8k_a_10``)
   * - 8K
     - 2D
     - tap path and pass
     - 0
     - not run
     - not run
   * - 8K
     - 1D
     - interpolated
     - 0
     - not run
     - not run
   * - 8K
     - 1D
     - tap path and pass
     - 0
     - not run
     - not run

.. list-table::
   :header-rows: 1

   * - Test
     - Guard
     - MSE RTL, float (dB)
     - MER RTL, float (dB)
     - MER ideal (dB)
     - Residual (dB)
   * - ``rand_2k_a_10``
     - 1/32
     - -4.75, -4.75
     - 1.62, 1.62
     - 1.54
     - +0.04
   * - ``rand_2k_a_10_1d``
     - 1/32
     - -3.50, -3.50
     - 1.52, 1.52
     - 1.10
     - +0.03
   * - ``rand_2k_a_10_taps_dd``
     - 1/32
     - -9.35, -9.35
     - 1.80, 1.80
     - 2.01
     - +0.16
   * - ``rand_2k_a_10_1d_taps_dd``
     - 1/32
     - -7.83, -7.83
     - 2.04, 2.05
     - 2.06
     - +0.16
   * - ``rand_2k_a_15``
     - 1/32
     - -4.47, -4.47
     - 5.37, 5.37
     - 5.57
     - +0.21
   * - ``rand_2k_a_15_1d``
     - 1/32
     - -3.20, -3.20
     - 5.48, 5.48
     - 5.21
     - +0.19
   * - ``rand_2k_a_15_taps_dd``
     - 1/32
     - -5.82, -5.82
     - 5.56, 5.56
     - 5.34
     - +0.27
   * - ``rand_2k_a_15_1d_taps_dd``
     - 1/32
     - -4.22, -4.22
     - 5.43, 5.44
     - 5.21
     - +0.27
   * - ``rand_2k_a_20``
     - 1/32
     - -3.46, -3.46
     - 8.84, 8.84
     - 8.98
     - +0.91
   * - ``rand_2k_a_20_1d``
     - 1/32
     - -2.05, -2.05
     - 8.93, 8.93
     - 8.84
     - +0.82
   * - ``rand_2k_a_20_taps_dd``
     - 1/32
     - -1.49, -1.49
     - 8.56, 8.56
     - 8.16
     - +0.92
   * - ``rand_2k_a_20_1d_taps_dd``
     - 1/32
     - -0.36, -0.36
     - 7.91, 7.92
     - 7.63
     - +0.92
   * - ``rand_2k_a_25``
     - 1/32
     - -1.19, -1.19
     - 11.66, 11.66
     - 11.79
     - +2.57
   * - ``rand_2k_a_25_1d``
     - 1/32
     - 0.29, 0.29
     - 11.93, 11.93
     - 12.08
     - +2.36
   * - ``rand_2k_a_25_taps_dd``
     - 1/32
     - 3.26, 3.26
     - 10.22, 10.23
     - 9.79
     - +2.50
   * - ``rand_2k_a_25_1d_taps_dd``
     - 1/32
     - 3.96, 3.96
     - 9.52, 9.53
     - 9.16
     - +2.50
   * - ``rand_2k_a_30``
     - 1/32
     - 2.37, 2.37
     - 13.08, 13.08
     - 13.61
     - +5.60
   * - ``rand_2k_a_30_1d``
     - 1/32
     - 3.86, 3.86
     - 13.80, 13.80
     - 14.23
     - +5.26
   * - ``rand_2k_a_30_taps_dd``
     - 1/32
     - 8.27, 8.28
     - 10.68, 10.68
     - 10.42
     - +5.48
   * - ``rand_2k_a_30_1d_taps_dd``
     - 1/32
     - 8.59, 8.59
     - 10.03, 10.06
     - 9.92
     - +5.48
   * - ``rand_2k_b_10``
     - 1/4
     - -0.96, -0.96
     - -0.19, -0.19
     - 0.04
     - +0.08
   * - ``rand_2k_b_10_1d``
     - 1/4
     - 8.29, 8.29
     - -4.35, -4.35
     - -4.24
     - +0.03
   * - ``rand_2k_b_10_taps_dd``
     - 1/4
     - -9.69, -9.66
     - 1.20, 1.19
     - 1.29
     - +0.01
   * - ``rand_2k_b_10_1d_taps_dd``
     - 1/4
     - -5.57, -5.57
     - 0.85, 0.85
     - 0.91
     - +0.01
   * - ``rand_2k_b_15``
     - 1/4
     - 2.69, 2.69
     - 1.92, 1.91
     - 2.11
     - +0.26
   * - ``rand_2k_b_15_1d``
     - 1/4
     - 13.11, 13.11
     - -3.95, -3.95
     - -3.79
     - +0.18
   * - ``rand_2k_b_15_taps_dd``
     - 1/4
     - -6.42, -6.42
     - 4.84, 4.84
     - 4.92
     - +0.11
   * - ``rand_2k_b_15_1d_taps_dd``
     - 1/4
     - -1.83, -1.83
     - 3.85, 3.86
     - 3.96
     - +0.11
   * - ``rand_8k_a_10``
     - 1/16
     - 0.31, 0.31
     - -1.00, -1.00
     - -1.18
     - +0.72

``rand_2k_a_30`` fails only the bound against ideal reception (13.08 dB
against 13.61 dB) and is a known failure. Its received carriers carry noise
3.3 to 3.9 dB over the AWGN up to tag 16, within the 4.5 dB that ideal
reception allows for its Doppler and the front end, and 4.9 to 10.5 dB on tags
17 to 20, after the window offset moved from 3 to 19 and then 32 samples
inside the 64-sample guard (``dv/py/record_limits.py``). The float model on
the same carriers reads what the RTL does, so we take the loss to be the
window placement's.

From 20 dB up the tap path reads 0.3 to 3.8 dB under the interpolated
estimate on ``rand_2k_a``. On the received carriers of
``rand_2k_a_20_taps_dd`` and ``rand_2k_a_30_taps_dd`` the float model with
the interpolated estimate alone reads 8.84 and 13.25 dB (``--caps 0 0``),
against 8.56 and 10.68 dB through the tap path in RTL and float model alike.
The loss therefore belongs to the specified search, because the twelve close
paths spread over shared taps, as for ``rand_2k_a_taps_dd`` above.
``--caps 0 0`` does not run on a one-dimensional tap record, whose first
interpolation is two-dimensional, so the one-dimensional runs were not split
in this way.
Fallback
~~~~~~~~

The runs of this section were recorded before the fallback existed, so they
ran with it off, as ``FALLBACK`` resets. On their received carriers we ran
the float model again with both levels set by the rule of the tap estimator
chapter, section "Choosing the level", at each run's SNR
(``python3 dv/py/top_float.py --fallback LEVEL LEVEL`` on the folder of
``make test-<name>`` at seed 1). Grid only is the same with ``DD_LEVEL`` at
0. The interpolated estimate alone is ``--caps 0 0`` on the same folder.

.. list-table:: Float output MER (dB) with the fallback off and on
   :header-rows: 1

   * - Test
     - SNR (dB)
     - Level
     - Off
     - On
     - Grid only
     - Interpolation alone
   * - ``float_2k_g8_echo_30_taps_dd``
     - 30.0
     - 421
     - 21.88
     - 23.89
     - 22.09
     - 23.89
   * - ``rand_2k_a_taps_dd``
     - 28.3
     - 441
     - 10.58
     - 12.84
     - 11.37
     - 12.84
   * - ``rand_2k_c_taps_dd``
     - 26.8
     - 465
     - 14.97
     - 16.23
     - 16.01
     - 16.23
   * - ``float_tap_echo_2k``
     - 25.0
     - 509
     - 19.26
     - 19.26
     - 19.26
     - 13.46
   * - ``float_2k_g8_echo_20_taps``
     - 20.0
     - 789
     - 14.87
     - 14.87
     - 14.87
     - 13.95

The three losses of the tap path go. With both levels set each of those runs
reads exactly its interpolated figure, because every search of it falls
back, and with the grid level alone only part of the loss goes. The two runs that the tap path wins keep their
figures because no search falls back. The RTL figures of these runs are
those of the table above, because the RTL ran them with the fallback off.
The other runs of ``FLOAT_TAP_TESTS``, ``float_occupancy_8k`` and the 10 dB
runs, where the level rises to about 4,500, have not been run again with the
rule, so the rule is not shown to leave the 10 dB gain of the tap path in
place.
