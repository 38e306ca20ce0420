Frequency interpolation
=======================

Every branch has one ``vb_fint``. It takes the grid stream of the output
symbol from ``vb_tint`` and writes an estimate for every active carrier into
the transform memory, at the carrier's FFT bin, with zeros in the guard bins.
Between grid points it uses a four-tap filter with programmable real
coefficients, cubic Lagrange weights by default as in "Joint Time and Frequency
Channel Estimation for DVB-T", chapter 3, section 3.1. Own pilots of the symbol
are written unchanged.

A real interpolator on a grid of spacing ``S`` carriers passes delays within
±N/(2S) of zero. We therefore centre the interpolation on a delay ``τc``
(``i_tau_c``, samples, signed 13 bits) by rotating each grid value by
``exp(+j 2π b τc / N)`` before the filter and each output by
``exp(-j 2π b τc / N)`` after it, where ``b`` is the carrier's FFT bin. With the
forward transform kernel ``exp(-j 2π n k / N)``, a path at delay ``τ`` gives
``exp(-j 2π b τ / N)``, so after the first rotation it reaches the filter at
``τ - τc``. For example, with ``τc`` = 1,024 in 8K, a path at 2,000 samples is
seen by the filter at 976 samples, inside the ±1,365 that the third-carrier
grid represents.

All arithmetic is exact integer arithmetic on the 18-bit carrier scale. Rounding
is round half up (add half an LSB, shift right arithmetically).

Interpolation grid
------------------

In two-dimensional mode every grid position is a filter point, so point ``j``
is carrier ``3j``, the spacing is ``S = 3`` and there are ``P = G`` points
(2,273 in 8K, 569 in 2K). In one-dimensional mode only the scattered pilots of
the symbol are filter points. With pilot phase ``p`` (``i_pilot_phase``), point
``j`` is grid position ``4j + p``, carrier ``12j + 3p``, the spacing is
``S = 12`` and ``P = (K - 1)/12 + 1`` points for ``p = 0`` and
``(K - 1)/12`` otherwise. Other grid values (continual pilots and invalid
positions) are used only by the own-pilot bypass.

Carrier ``k`` lies in interval ``i = floor((k - 3p')/S)`` at phase
``φ = (k - 3p') mod S``, with ``p' = 0`` in two-dimensional mode and ``p' = p``
in one-dimensional mode. The interval picks the taps and the coefficient set.

.. list-table:: Taps and coefficients per interval
   :header-rows: 1

   * - Interval
     - Taps (points)
     - Coefficients
   * - ``i < 0`` (carriers before the first point)
     - ``j = 0``
     - hold, (1, 0, 0, 0)
   * - ``i = 0``
     - ``0, 1, 2, 3``
     - first-interval set, phase ``φ``
   * - ``1 ≤ i ≤ P - 3``
     - ``i - 1, i, i + 1, i + 2``
     - inner set, phase ``φ``
   * - ``i = P - 2``
     - ``P - 4`` to ``P - 1``
     - last-interval set, phase ``φ``
   * - ``i ≥ P - 1`` (the last point and carriers after it)
     - ``j = P - 1``
     - hold, (1, 0, 0, 0)

Hold is built into the RTL and needs no table entry. Because it holds the
centred value, the output beyond the last point keeps the phase slope of a
path at ``τc``. In one-dimensional mode up to 9 carriers at each band edge are
outside the pilot grid, depending on ``p``.

Coefficient table
-----------------

The table has 256 words, loaded by firmware through ``vb_regs``, and nothing
is hardwired. Each coefficient is signed 16-bit Q2.14 (16,384 is 1.0) in bits
15:0 of its word. Row ``r`` is words ``4r`` to ``4r + 3``, and word ``4r + t``
holds tap ``t``, which multiplies the ``t``-th point of the table above, lowest
point first. ``vb_fint`` reads one row per carrier on ``o_coef_addr`` (6 bits)
and takes ``i_coef_row`` (tap 3 in bits 63:48 down to tap 0 in bits 15:0) one
cycle later.

.. list-table:: Coefficient rows
   :header-rows: 1

   * - Rows
     - Words
     - Set
   * - 0 to 2
     - 0 to 11
     - Two-dimensional, first interval, phase 0 to 2
   * - 3 to 5
     - 12 to 23
     - Two-dimensional, inner, phase 0 to 2
   * - 6 to 8
     - 24 to 35
     - Two-dimensional, last interval, phase 0 to 2
   * - 9 to 20
     - 36 to 83
     - One-dimensional, first interval, phase 0 to 11
   * - 21 to 32
     - 84 to 131
     - One-dimensional, inner, phase 0 to 11
   * - 33 to 44
     - 132 to 179
     - One-dimensional, last interval, phase 0 to 11
   * - 45 to 63
     - 180 to 255
     - Reserved, never read

For cubic Lagrange interpolation at ``x = φ/S``, the inner set uses nodes
``-1, 0, 1, 2`` at ``x``, the first-interval set nodes ``0, 1, 2, 3`` at ``x``
and the last-interval set nodes ``0, 1, 2, 3`` at ``2 + x``. Row 4 (inner,
``φ = 1`` of 3) is then (-1,011, 12,136, 6,068, -809).

Centring
--------

The pre-rotation of grid position ``g`` uses the angle index
``(b × τc) mod 8192`` with ``b = (3g - (K - 1)/2) mod N``, and the
post-rotation of carrier ``k`` uses ``(-(k - (K - 1)/2) × τc) mod 8192``,
both in units of 2π/8,192 in 8K. In 2K mode the index is
``4 × (value mod 2048)``. Both are kept as accumulators, started from
``∓((K - 1)/2 × τc)`` and stepped by ``3τc`` per grid value and ``-τc`` per
carrier, which is exact. The rotations are the ``vb_rotate`` arithmetic
described in ``doc/tint.rst`` (Q1.14 table, round half up, saturation to
±131,071). With ``τc`` = 0 both rotations return their input.

Choosing the centre
~~~~~~~~~~~~~~~~~~~

The cubic filter follows a path well only close to the centre. In floating
point, one path ``N/16`` samples from ``τc`` (128 in 2K, 512 in 8K) is
interpolated with an error of -30.8 dB against its own power, and one path
``N/8`` away with -9.8 dB (``make test-fint`` prints both). Every path that
matters should therefore lie within ``N/16`` of ``τc``. The one-dimensional
grid is four times coarser, so there the reach is ``N/64`` (32 samples in 2K,
128 in 8K), and the tap estimator's fallback uses the same reach (see the tap
estimator chapter, section "Taps beyond the own-pilot reach").

We measured it in floating point with two paths of 0.83 and 0.56 placed
symmetrically about ``τc``, each symbol equalized with the one-dimensional
interpolation of its own pilots at 30 dB SNR. The MER is 24.2 dB with both
paths next to the centre. In 2K it falls to 21.3 dB at 31 samples either side
and 20.4 dB at 32, then by about 0.4 dB per sample, and reads 1.6 dB at 81
samples and 0.3 dB at 85, just inside N/24. 8K reads 22.6 dB at 127 samples
and 1.8 dB at 324 (``make test-py_own_pilot_reach``, which also prints the
noiseless figures). So within ``N/64`` a fallback to the own-pilot estimate
costs at most about 3 dB against paths at the centre, while at N/24 it loses
the symbol.

Without a tap list the loops set ``τc`` to the main path, which window
placement puts ``BACKOFF`` samples into the window. Echoes up to ``N/16`` after
it are then covered: the whole guard interval at 1/32 and 1/16, half of it at
1/8 and a quarter of it at 1/4. A later echo is followed poorly, and only a
centre between the paths or the tap estimator can do better. A centre in the middle of the guard
interval instead leaves the main path ``G/2`` off the centre, which at 1/4 is
``N/8`` and costs the main path -9.8 dB.

``vb_fint`` needs nothing extra for a centre that follows the channel.
``i_tau_c`` is sampled at ``i_start``, so it may change between jobs. Any value
works, because only ``b × τc`` modulo ``N`` enters the rotations, so ``vb_top``
may pass the loops' value modulo ``2^13``. A centre before the window start (a
pre-echo) is a negative value. The hold at the band edges of one-dimensional
mode keeps the phase slope of a path at ``τc``, which with the centre on the
main path is the slope of the main path.

Invalid grid points
-------------------

A filter point whose ``valid`` bit is clear takes the last valid filter point
before it, after pre-rotation. If no valid point has been seen yet in the job,
it takes zero. The value of an invalid grid position is never used. Positions
that are not filter points do not take part in the rule.

Own pilots
----------

When ``k = 3g`` and grid position ``g`` has ``own_pilot`` set, the carrier is
written with the grid value exactly as it arrived, without rotation or filter.
This holds in both modes and gives the one-LSB invariant of one-dimensional
mode exactly (zero LSB).

Filter arithmetic
-----------------

With tap values ``v_t`` (after pre-rotation and fill) and coefficients ``c_t``,
each of I and Q is

``y = sat((c_0 v_0 + c_1 v_1 + c_2 v_2 + c_3 v_3 + 2^13) >>> 14)``

where each product is 34 bits, the sum is kept in 36 bits without overflow and
``sat`` limits to ±131,071. The post-rotation of ``y`` is the last rounding and
saturation point.

.. list-table:: Rounding and saturation points
   :header-rows: 1

   * - Point
     - Definition
   * - Pre-rotation of each grid value
     - ``vb_rotate``, round half up, saturation to ±131,071
   * - Filter
     - sum of four products plus 2^13, ``>>> 14``, saturation to ±131,071
   * - Post-rotation
     - ``vb_rotate``, round half up, saturation to ±131,071
   * - Own pilots, guard bins
     - none (value unchanged, or zero)

Writing the transform memory
----------------------------

Carriers are produced one per cycle in carrier order and packed four to a beat.
Carrier ``k`` goes to bin ``(k - (K - 1)/2) mod N``. Because ``(K - 1)/2`` is a
multiple of four, carriers ``4m`` to ``4m + 3`` fill one aligned group, and the
three bins after carrier ``K - 1`` in its group are written as zero. The
remaining groups (343 in 8K, 85 in 2K) are guard groups, from group
``(4 ceil(K/4) - (K - 1)/2)/4`` on (853 in 8K, 214 in 2K). They are written
with zeros in the cycles with no carrier beat. Every group of the transform is
therefore written exactly once per job, in no particular order. Writes use the
set on ``i_tm_set`` and never read.

The grid stream is taken as long as the taps of the carrier being issued stay
within a 32-entry history, and a carrier is issued once its taps and its own
grid value are in. The job runs at one carrier per cycle in both modes, so the
grid stream is taken at about one value in three cycles. The measured job
takes 6,847 to 6,857 cycles in 8K and 1,735 to 1,739 cycles in 2K
(``make test-fint``, seed 1, with 15% gaps on the grid stream).

Ports
-----

.. list-table:: ``vb_fint`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - Clock, synchronous active-low reset
   * - ``i_start``
     - in
     - Start of a job, with the parameters below held until ``o_done``
   * - ``i_mode``, ``i_est_mode``, ``i_pilot_phase``
     - in
     - 2K or 8K, two- or one-dimensional grid, pilot phase of the symbol
   * - ``i_tau_c``
     - in
     - Centring delay in samples, signed 13 bits
   * - ``i_tm_set``
     - in
     - Transform-memory set written by the job
   * - ``o_busy``, ``o_done``
     - out
     - Busy from the cycle after start to done
   * - ``i_grid_valid``, ``o_grid_ready``, ``i_grid``
     - in, out, in
     - Grid stream from ``vb_tint`` in grid order
   * - ``o_coef_addr``, ``i_coef_row``
     - out, in
     - Coefficient row address and row, one cycle later
   * - ``o_tm_req``
     - out
     - Transform-memory writes, four bins per beat

Verification
------------

``make test-fint`` runs ``dv/unit/fint``. ``gen.py`` loads cubic Lagrange
coefficients computed in NumPy and writes 24 jobs with the expected memory
image from ``fint_model.py``, a model written from this document. The jobs
are two directed 8K two-dimensional jobs with one path at 2,000 samples and
``τc`` = 1,024 and 1,950, and six random jobs over both modes, both grids,
all four pilot phases, random ``τc``, invalid points at the band edge
and through the band, own pilots off the grid, and full-scale channels that
reach the saturation points. The testbench checks every bin of every job bit
for bit, that every group is written exactly once to the right set, and that
every own pilot leaves unchanged. It then resets the unit in the middle of a
job and reruns the job from the first cycle after reset.

Sixteen further jobs check the centring rule with noise, one per mode and
guard alone and one with an echo. They are two-dimensional, with ``τc`` on
the main path (0 to ``G/4`` samples into the window) and an echo at -6 dB
between ``G/8`` and the smaller of ``G`` and ``N/16`` after it. Every grid
value carries complex Gaussian noise of 9/16 of the data-carrier noise at
25 dB SNR, as an LS value of a boosted pilot would. ``check.py`` equalizes
QPSK carriers sent through the true channel with noise at 25 dB SNR by the
written estimate and requires an MER of at least 18 dB, 3 dB above the bound of
the top-level datapath tests. Seed 1 gives 23.4 to 23.6 dB for one path and
21.0 to 21.4 dB with the echo, where equalizing with the true channel gives
24.9 to 25.2 dB and 22.7 to 23.1 dB. The noise on the pseudo-pilots is taken
as that of one pilot, although time interpolation averages two, so these
figures are slightly pessimistic. Seeds 2 and 3 give 20.9 to 23.5 dB.

``check.py`` also compares the written image of the directed jobs with the true
channel. At every active carrier the error must stay within the error of the
same interpolation in floating point against the true channel plus 4 LSB, and
within 4 LSB of that floating-point interpolation. Seed 1 gives -11.1 dB
against the true channel at ``τc`` = 1,024, which is the cubic Lagrange error
for a path 976 samples off centre, and -79.8 dB at ``τc`` = 1,950. With the
centring sign reversed the first job reads +3.0 dB and the check fails.
