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
       mode, ``NOISE_CTRL.AVG_SHIFT``, Doppler in Hz, ``EST_CTRL.TAP_CAP`` and
       ``CTRL.DD_ENABLE``
     - Test, after the tables are loaded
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
       reliability of this symbol uses, and the estimate that the equalizer
       read for every active carrier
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
``τc``, with the tap search off. It equalizes by division and saturates I
and Q at 2,047/512, as the output format does, because otherwise a carrier in
a deep fade would decide the float MER on its own.

Truth
~~~~~

The channel that a window saw is the recorded paths with their averaged
gains, turned by one timing and one complex gain, times a smooth correction
of degree 8 across the band. The three are fitted by weighted least squares
to the received carriers over every active carrier of the symbol, so they take
up the window position, the fractional sampling phase, the common phase and
the front end's response. The fit costs about 2 % of the noise in 2K. The
remaining noise, ``|y - H x|^2`` over data carriers, is printed as
``residual_db`` against the channel's AWGN. It reads about 0 dB without
Doppler and higher with it, because inter-carrier interference is noise to
both estimators. The testbench matches each output to the record that gives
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
error, so the noise estimate reads low when many decisions fail.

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
one SNR in dB, with ``_1d`` for one-dimensional estimation, for example
``float_2k_g8_echo_20``.

Random channels
~~~~~~~~~~~~~~~

``rand_2k_<name>`` and ``rand_any_<name>`` draw the transmitter and the
channel with ``randomize()``, on the test seed salted by the name, so every
name is a fixed seed. The transmitter draws the mode (2K only for
``rand_2k``), the guard interval and the constellation. The channel draws:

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
``make long`` a larger one (``FLOAT_LONG_TESTS``). The tap search and the
decision-directed pass are not part of either yet, because ``TAP_CAP`` must
stay 0 until the estimate of the tap path reaches the equalizer on the
carrier scale. The float model covers both. What is missing is the mapping
from ``TAP_THRESH`` and ``LSE_THRESH`` to the float thresholds, which needs
the thresholds on the carrier scale, so a record with ``TAP_CAP`` above 0 or
the pass enabled fails the comparison instead of being judged against the
interpolation path.
