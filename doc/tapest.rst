Tap estimator (vb_tapest)
=========================

Every branch has one ``vb_tapest``. It works on the channel impulse response
(CIR) that the inverse transform leaves in the transform memory, finds the
significant taps one at a time, and builds a sparse tap vector whose forward
transform is the channel estimate. The method is the iterative joint time and
frequency estimation of "Joint time and frequency channel estimation for
DVB-T", chapter 3, sections 3.2.1 to 3.2.4: a tap search that combines first
differences with a falling threshold, a single-tap LS value per tap, an LSE
stop, subtraction in the time domain through a low-pass kernel instead of a
transform per iteration, and a final re-estimation of every tap with the
others removed.

``vb_seq`` starts the unit with one of four operations (``tap_op_e``):

.. list-table::
   :header-rows: 1

   * - Operation
     - Job
   * - ``TAP_OP_SEARCH_GRID``
     - Search the CIR of the third-carrier grid response, span N/3 around τc
   * - ``TAP_OP_SEARCH_FULL``
     - Search the CIR of the full-density decision-directed response, span
       ``SEARCH_WIN`` around τc, keeping the grid taps outside the span
   * - ``TAP_OP_VALUES``
     - Re-estimate every tap of the held list on the residual CIR
   * - ``TAP_OP_WRITE``
     - Write the held list as a sparse vector into every group of the other
       transform-memory set

All arithmetic is exact integer arithmetic on the 18-bit mantissas of the
transform memory. The block exponent of the CIR enters only where the
thresholds are compared (see `Thresholds`_), and the tap values sit at half the
scale of the CIR they were found in (see `Scale`_).
Rounding is round half up, ``(x + 2^(s-1)) >>> s``, and ``sat18`` limits a
value to ±131,071. Both apply to the real and imaginary parts separately.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - Clock, synchronous active-low reset
   * - ``i_start``
     - in
     - 1
     - One-cycle job start, only while ``o_busy`` is low
   * - ``i_op``
     - in
     - ``tap_op_e``
     - Operation of the job
   * - ``i_mode``
     - in
     - ``fft_mode_e``
     - 2K or 8K
   * - ``i_desc``
     - in
     - ``sym_desc_t``
     - Descriptor of the symbol whose estimate the job works on (see `Held
       list`_)
   * - ``i_tau_c``
     - in
     - 14, signed
     - Interpolation centre τc in samples
   * - ``i_est_mode``, ``i_tau_c_1d``
     - in
     - ``est_mode_e``, 14 signed
     - Estimation mode and unclamped centre τ1 as copied by ``vb_seq`` (see
       `Taps beyond the own-pilot reach`_)
   * - ``i_tap_cap``, ``i_iter_cap``
     - in
     - 6, 6
     - ``EST_CTRL.TAP_CAP`` and ``ITER_CAP`` as copied by ``vb_seq``
   * - ``i_search_win``
     - in
     - 14
     - ``EST_CTRL.SEARCH_WIN``
   * - ``i_exp``
     - in
     - 6, signed
     - Block exponent of the CIR in ``i_tm_rd_set``, as ``vb_fft`` reports it
       for the inverse transform
   * - ``i_thresh_start``, ``i_thresh_fall``, ``i_lse_thresh``
     - in
     - 16, 16, 32
     - ``TAP_THRESH.START``, ``FALL`` and ``LSE_THRESH``, used by
       ``TAP_OP_SEARCH_GRID``
   * - ``i_dd_thresh_start``, ``i_dd_thresh_fall``, ``i_dd_lse_thresh``
     - in
     - 16, 16, 32
     - ``DD_TAP_THRESH.START``, ``FALL`` and ``DD_LSE_THRESH``, used by
       ``TAP_OP_SEARCH_FULL``
   * - ``i_fallback_level``, ``i_dd_fallback_level``
     - in
     - 16, 16
     - ``FALLBACK.LEVEL`` and ``DD_LEVEL`` (see `Fallback to the interpolated
       estimate`_)
   * - ``i_kernel``
     - in
     - 33 × 18
     - Subtraction kernel table, word 16 is the centre
   * - ``i_gain``
     - in
     - 64 × 16
     - Inverse interpolator gain table (see `Gain correction`_)
   * - ``i_trial``, ``i_alias_from``
     - in
     - 1, 12
     - A ``TAP_OP_WRITE`` job writes the trial vector, and the span offset
       from which it moves taps (see `Tap vector`_)
   * - ``i_tm_rd_set``, ``i_tm_wr_set``
     - in
     - 1, 1
     - Set holding the CIR, set that ``TAP_OP_WRITE`` fills
   * - ``o_tm_req``, ``i_tm_rsp``
     - out, in
     - ``tm_req_t``, ``tm_rsp_t``
     - Transform-memory client port
   * - ``o_busy``, ``o_done``
     - out
     - 1, 1
     - Busy from the cycle after ``i_start`` through the one-cycle ``o_done``
   * - ``o_search_done``, ``o_search_grid``
     - out
     - 1, 1
     - Pulse with ``o_done`` of a search job, and whether that search was
       ``TAP_OP_SEARCH_GRID``
   * - ``o_search_taps``
     - out
     - 6
     - Taps committed by the last search job, 0 if it committed none. Valid
       from ``o_done`` until the next search starts.
   * - ``o_iterations``, ``o_stop``, ``o_lse``
     - out
     - 6, 2, 49
     - Iterations, stop reason and final LSE of the last search, valid like
       ``o_search_taps``
   * - ``o_search_fallback``
     - out
     - 1
     - The last search falls back to the interpolated estimate, valid like
       ``o_search_taps``
   * - ``i_clear``
     - in
     - 1
     - Empties the held list (see `Held list`_)
   * - ``o_tap_count``, ``o_tap_exp``
     - out
     - 6, 6 signed
     - Entries of the held tap list and the block exponent of the CIR they
       were found in
   * - ``i_tap_index``, ``o_tap_delay``, ``o_tap_value``
     - in, out, out
     - 5, 13, ``cplx18_t``
     - Read port of the held list, data registered one cycle after the index,
       the delay in the window of ``i_desc`` (see `Held list`_)
   * - ``o_iter_valid``, ``o_iter_commit``, ``o_iter_delay``, ``o_iter_value``, ``o_iter_lse``
     - out
     - 1, 1, 13, ``cplx18_t``, 49
     - One pulse per search iteration: the picked delay, whether it was
       committed, its LS value and the LSE after the iteration
   * - ``i_snap_req``
     - in
     - 1
     - Capture request, sampled when a ``TAP_OP_WRITE`` job starts
   * - ``o_snap_wr``, ``o_snap_index``, ``o_snap_delay``, ``o_snap_value``
     - out
     - 1, 5, 13, ``cplx18_t``
     - One write per tap of the list being written
   * - ``o_snap_done``, ``o_snap_count``, ``o_snap_exp``
     - out
     - 1, 6, 6 signed
     - Pulse after the last snapshot write, with the tap count and the
       exponent of the list's values, one above ``o_tap_exp``. Also an empty
       report (see `Tap vector`_)

Job parameters (``i_op`` to ``i_tm_wr_set``, and ``i_desc``) must be stable from ``i_start``
to ``o_done``. Cap and window values above their limits (32 taps, 48
iterations, N samples) act as the limit. ``i_kernel`` and ``i_gain`` are
tables that change only while the receiver is stopped.

Search
------

Span
~~~~

The search looks at ``L`` consecutive delays starting at ``S``, modulo N:

.. list-table::
   :header-rows: 1

   * - Operation
     - ``L``
     - ``S``
   * - ``TAP_OP_SEARCH_GRID``
     - 2,731 in 8K, 683 in 2K (N/3 rounded up)
     - ``(τc - (L >> 1)) mod N``
   * - ``TAP_OP_SEARCH_FULL``
     - ``min(SEARCH_WIN, N)``
     - ``(τc - (L >> 1)) mod N``

The span is centred on τc because the channel after window placement lies
around it. Delays below τc wrap to the end of the buffer, which is where a
pre-echo appears after the inverse transform. For example, in 8K with
τc = 48 the grid span runs from delay 6,875 through the end of the buffer and
on to delay 1,413, so a path 200 samples before the window start is
searched at delay 7,992.
We call ``i`` (0 to ``L - 1``) the span index of delay ``(S + i) mod N``.

Thresholds
~~~~~~~~~~

The inverse transform picks its block exponent ``e`` (``i_exp``) from the
data, so the same channel can leave mantissas twice as large in one symbol as
in the next. The thresholds are therefore set on the carrier scale, where the
CIR sample ``r`` is worth ``r · 2^e`` and a unit path reads 8,192 K at its
delay (K active carriers). ``START`` counts units of 2^8 on that scale and
``LSE_THRESH`` units of 2^32, so with ``e`` = 8 both reduce to plain mantissa
values. Each search turns them into mantissa limits with exact integer
arithmetic:

``M(T) = min(ceil(T · 2^(8 - e)), 2^18 - 1)``, the smallest measure ``m``
with ``m · 2^e >= T · 2^8``,

``Λ = min(ceil(LSE_THRESH · 2^(32 - 2e)), 2^49)``, the smallest LSE with
``LSE · 2^(2e) >= LSE_THRESH · 2^32``.

A value of 0 gives 0. The measure never exceeds 196,608, so a limit saturated
to 2^18 - 1 admits no candidate, and the LSE has 49 bits, so ``Λ`` = 2^49 stops
every search at its first check. For example, with ``START`` = 1,000 a search
at ``e`` = 9 needs ``m >= 500`` and one at ``e`` = 10 needs ``m >= 250``,
both 256,000 on the carrier scale. To admit paths down to 1% of a unit path
in 8K, firmware sets ``START`` = 0.01 · 8,192 · 6,817 / 2^8 = 2,181.

``TAP_OP_SEARCH_GRID`` takes ``TAP_THRESH`` and ``LSE_THRESH``, and
``TAP_OP_SEARCH_FULL`` takes ``DD_TAP_THRESH`` and ``DD_LSE_THRESH``. The
decision-directed response has a pseudo-pilot on every carrier and a noise
floor more than 10 dB under that of the grid response, so one threshold set
for both searches either commits noise in one or misses echoes in the other.

Magnitude and candidates
~~~~~~~~~~~~~~~~~~~~~~~~

For a residual sample ``r`` the magnitude measure is

``m(r) = max(|re r|, |im r|) + (min(|re r|, |im r|) >> 1)``

with exact absolute values (``|-131,072|`` is 131,072). It lies within -12%
and +12% of the true magnitude and needs no square root. ``m`` is 18 bits
unsigned.

With ``m_i`` the measure at span index ``i`` and ``m_-1`` and ``m_L`` the
measures at delays ``(S - 1) mod N`` and ``(S + L) mod N`` (outside the span,
read only as neighbours), the first difference is ``D_i = m_i - m_(i-1)``.
Delay ``i`` is a candidate when all of these hold:

* ``D_i > 0`` and ``D_(i+1) <= 0`` (a peak of the magnitude),
* ``m_i >= M(T)``, with ``T`` the current threshold,
* the delay has not been picked before in this search, committed or
  rejected.

A peak test alone misses the weaker of two taps one sample apart, because the
two give one peak. The iteration removes the stronger one through the kernel
and the weaker one then shows as a peak of its own.

The search picks the candidate with the largest ``m_i``. Among equal values
the one with the lowest span index wins. A picked delay enters the search's
history, whatever its outcome, and the scan skips every delay in the history.

Single-tap LS value
~~~~~~~~~~~~~~~~~~~

The kernel word ``κ_j`` (``j`` from -16 to 16, table word ``j + 16``) is
signed 18 bits with 2^16 for 1.0. It is the response of a unit tap seen
through the guard-band null, scaled by 1/N, so its centre ``κ_0`` is about
K/N (54,536 in 8K). The unit never divides by ``κ_0``. At the start of every
search and values job it forms the reciprocal

``RECIP = floor(2^33 / κ_0)`` if ``κ_0 >= 2^15``, otherwise 0,

by restoring division over 20 cycles (20 bits unsigned, about 157,500). The
LS value of a residual sample ``x`` is then

``LS(x) = sat18((x · RECIP + 2^17) >>> 18)``

and the search takes ``v = LS(r_d)`` at the picked delay ``d``.

The value is half the tap that the CIR sample represents. A full tap is the
CIR peak times N/K (1.2017 in 8K), so at full scale every peak above 109,070
would saturate, and the inverse transform leaves peaks up to 131,071. For
example, a single path of 8,800 on the carrier scale with ``e`` = 9 in 8K
peaks at 8,800 · 6,817 / 512 = 117,167 and gets ``v`` = 70,400, where the
full-scale value of 140,800 would be cut to 131,071 (0.62 dB low). The largest
peak gives about 78,800, which leaves 4.4 dB of headroom for the gain
correction and the one-dimensional values. A kernel with
``κ_0`` below 2^15 gives ``v = 0``, every pick is rejected and the search
commits nothing.

Kernel subtraction and energy change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The contribution of a tap ``v`` at offset ``j`` is

``s_j(v) = (v · κ_j + 2^14) >>> 15``

(a 36-bit product, 22 bits after the shift). The shift is one less than the
kernel's 2^16 scale because ``v`` is at half scale. Subtracting the picked tap gives
the new residual ``r'_(d+j) = sat18(r_(d+j) - s_j(v))`` at the 33 delays
``(d + j) mod N``. The energy change is

``ΔE = Σ (|r'_(d+j)|² - |r_(d+j)|²)``, ``|x|² = re² + im²``,

summed exactly (44 bits signed) over those of the 33 delays that lie in the
span. Delays outside the span are still updated if the tap is committed but
do not count, so the LSE stays the energy of the span.

Tail bound
~~~~~~~~~~

The kernel covers 33 delays, while the true response of a tap through the
guard-band null falls only as 1/D with the distance D. Every committed tap
therefore leaves tails in the residual, and without a check a low threshold
commits them as small ghost taps, which the chapter's section 3.2.1 calls fake
taps near the significant ones. With ``v`` at half scale the true tail never
exceeds ``|v| / D``, so we bound it by a shift. For the picked delay ``d`` and each tap ``(d_t, v_t)``
of the list once the search has committed its first tap (the search's own
commits and any grid taps it keeps, whose zero values add nothing),

``D_t = min((d - d_t) mod N, (d_t - d) mod N)``,
``b_t = m(v_t) >> floor(log2 D_t)`` if ``D_t > 16``, otherwise 0,

and ``B = Σ b_t`` (exact, 24 bits). ``m(v_t)`` is the magnitude measure of the
tap's value and the shift truncates. The pick may be committed only if
``m(r_d) > B``, where ``m(r_d)`` is the measure the scan picked it by. The
first pick of a search has ``B = 0``. The bound is summed one tap per cycle
while the kernel update reads its groups, so it costs no time.

The price is that a true echo below the bound of a stronger tap is not
found: relative to a unit tap, an echo 17 to 31 samples away must exceed
1/32 (-30 dB), one 32 to 63 samples away 1/64 (-36 dB), and so on by 6 dB per
octave of distance.

In a floating-point run of the search with one path at 25 dB and the LSE
threshold at 1.2 times the noise energy, the tap estimate was 2.2 dB worse
than the interpolated one without the bound and 30 dB better with it.

Commit or reject
~~~~~~~~~~~~~~~~

If ``ΔE < 0`` and ``m(r_d) > B`` the tap is committed: the 33 new residual samples are written
back into set ``i_tm_rd_set``, ``(d, v)`` is appended to the tap list and
``LSE = LSE + ΔE``. Otherwise the delay is rejected and nothing changes but
the history. The LSE therefore never rises. The first commit of a search
empties the held list before it appends, so a search that commits nothing
leaves the previous list in place, and ``vb_seq`` can rebuild H1 from it.
A full-density search that starts from the grid estimate keeps part of the
list at its first commit (see `Grid taps kept by the full-density search`_).

LSE
~~~

The first scan of a search sums ``E_0 = Σ |r_i|²`` over the span (49 bits
unsigned), and the LSE starts at ``E_0``. Because ``ΔE`` counts exactly the
change inside the span, the LSE is at every point the energy of the residual
in the span.

Iterations and stop rules
~~~~~~~~~~~~~~~~~~~~~~~~~

The threshold starts at ``T = START``. One iteration is a scan that finds a
candidate followed by its LS value, energy change and commit or reject. After
each iteration the threshold falls, ``T = (T · FALL) >> 16`` (32-bit product,
truncated), and the stop rules are checked in this order:

.. list-table::
   :header-rows: 1

   * - Code (``o_stop``)
     - Rule
   * - 1
     - The list holds ``TAP_CAP`` taps: those committed by this search and
       the grid taps it keeps
   * - 2
     - ``LSE < Λ``
   * - 3
     - The iteration count equals ``ITER_CAP``
   * - 0
     - A scan finds no candidate (checked when the scan ends, the scan does
       not count as an iteration)

The rules are not checked before the first iteration, so a search whose
``E_0`` is already below the LSE threshold still runs one iteration. A search
whose first scan finds no candidate reports ``E_0`` as its LSE. A search with
``TAP_CAP`` = 0, ``ITER_CAP`` = 0 or ``L`` = 0 does not scan. It reports code
1, 3 or 0 (in that order of precedence), no iteration and an LSE of 0. So does
a full-density search whose kept grid taps already fill ``TAP_CAP``, with code 1,
and a full-density search whose span is narrower than the grid span right
after a grid search that left no estimate, with code 0 (see `Grid taps kept by
the full-density search`_).

Note that the threshold falls only after an iteration. If every remaining
peak is below ``T``, the search stops with code 0 even though the LSE may
still be above its threshold, so firmware must set ``START`` at or below the
weakest tap it wants found and use ``FALL`` to let the early, strong taps go
first. Because the tails of committed taps stay in the residual (see `Tail
bound`_), the LSE of a search with strong taps does not fall to the noise
energy, and a search that should end on the LSE threshold needs it above the
tail energy (about 1.3% of the energy of the strongest tap). Otherwise it ends
on the iteration cap, with its tail picks rejected. ``LSE_THRESH`` = 0 never
stops the search, because the LSE is never negative. Each search has at most 48 iterations, so at most 48 delays in its
history and at most 32 committed taps.

``o_iter_valid`` pulses at the end of every iteration with the picked delay,
the commit flag, ``v`` and the LSE after the iteration. A rejected pick
repeats the previous LSE.

Grid taps kept by the full-density search
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The decision-directed pass refines the estimate that the grid search gave,
while ``SEARCH_WIN`` may be set narrower than the channel. So a
``TAP_OP_SEARCH_FULL`` job starts from the held list when that list is the
grid estimate of its symbol, which means that the last search job was a
``TAP_OP_SEARCH_GRID`` that committed at least one tap and did not fall back,
and that no reset or clear has emptied the list since. The taps of that list
whose span offset ``(d - S) mod N`` is ``L`` or more lie outside the span. The
search never looks at their delays, so it keeps them. We call their count
``k``.

* The search stops with code 1 when ``k`` plus its own commits reach
  ``TAP_CAP``, so the list never holds more than ``TAP_CAP`` taps. With ``k``
  at ``TAP_CAP`` it does not scan at all.
* Its first commit keeps the ``k`` taps at the front of the list, in list
  order and with zero values, and appends its own tap after them. The grid
  taps inside the span are dropped, because the search has looked at their
  delays on the better response.
* A search that commits nothing leaves the list unchanged, like any search.

A zero value marks a tap whose value on the full-density CIR is not known
yet. It adds nothing to the tail bound, which sums over the whole list. The
values job of the pass then estimates every tap with the others removed
(see `Re-estimation`_), so the kept taps get their values from the same CIR
as the rest, and the vector written afterwards holds every path of the grid
estimate.

For example, at 2K with a 1/4 guard a path at 16 and a -3 dB echo at 176 give
a grid centre of 188. With ``SEARCH_WIN`` = 300 the span runs from 38 to 337.
The grid list holds the path and the echo, so the search keeps the path with a
zero value, commits the echo again, and the values job estimates both. If
the path were dropped, the estimate would hold the echo alone.

A list that is not the grid estimate is never kept. A grid search that fell
back leaves the interpolated estimate in use, and one that committed nothing
leaves the list of an earlier symbol in place. When the last search job was
such a grid search, the full-density search does not scan if ``L`` is below
the grid span (683 samples in 2K, 2,731 in 8K). It commits nothing, so the
sequencer clears T2 and runs ``REINTERP_DD``, and the branch leaves with
``H_interp``. We skip the scan because the first commit would replace the
whole list, and every path outside the span would be lost. In the example
above, a symbol whose grid search falls back would otherwise leave with the
echo alone. With ``L`` at the grid span or more, the search sees every delay
that the grid search could see, and its first commit replaces the whole
list. A full-density search that follows no grid search (after a reset, or
after another full-density search) scans as usual, and this is how the unit
testbench runs its full-density cases.

History check
~~~~~~~~~~~~~

The history is a register file of 48 delays. Every scan beat compares the
group index of its four delays with all 48 entries, which takes 48 11-bit
comparators and an OR per lane, pipelined alongside the memory read. We chose
this over a flag per delay because a flag memory would need 8,192 bits (a
macro and a clear of 2,048 cycles per search) to hold at most 48 marks.

Re-estimation
-------------

``TAP_OP_VALUES`` visits every tap of the held list once, strongest first:
by the largest ``m(v)`` of the list values at the start of the job, and among
equal values the lower list index first. For tap ``(d, v)`` it reads the
residual around ``d``, adds the tap's own centre contribution back and takes
the LS value of the result:

``a = r_d + s_0(v)``, ``v' = LS(a)``.

It then replaces the tap's contribution in all 33 delays,

``r'_(d+j) = sat18(r_(d+j) + s_j(v) - s_j(v'))``,

writes them back into ``i_tm_rd_set`` whatever the energy does, and stores
``v'`` in the list. Later taps are therefore estimated with the new values of
the earlier ones removed. ``a`` is not saturated before the LS product. An
empty list ends the job at once. A grid tap kept by a full-density search has
``v`` = 0, so it gets ``v' = LS(r_d)`` and comes after every tap with a value.

The job works on the impulse response in both estimation modes. The
one-dimensional tap values of the architecture, single-tap LS on the output
symbol's own pilots, are not built in this unit yet.

Gain correction
~~~~~~~~~~~~~~~

The third-carrier grid response passes a path far from τc with less than unit
gain, so its CIR peak reads low. When the held list came from a
``TAP_OP_SEARCH_GRID``, ``TAP_OP_VALUES`` ends with a pass that divides each
tap by the interpolator's gain at its distance from τc, as a multiplication by
an inverse gain from the table ``i_gain`` (unsigned 16 bits, Q2.14, so 16,384
is 1.0):

``δ = (d - τc) mod N`` taken as a signed value of log2 N bits,
``k = min(|δ| >> G, 63)`` and ``f = |δ| mod 2^G`` with ``G`` = 5 in 8K and 3
in 2K,
``g = w_k + (((w_(k+1) - w_k) · f + 2^(G-1)) >> G)`` for ``k < 63`` and
``g = w_63`` otherwise,
``v = sat18((v · g + 2^13) >>> 14)``.

Word ``w_k`` is the inverse gain at distance ``k · 2^G``, and the pass
interpolates linearly between neighbouring words, because one word for a whole
bin of 32 samples in 8K leaves too much error in the corrected tap far from
τc. With the interpolation the error stays under -61 dB over the grid span
(``make test-py_tapest_gain``). The interpolated ``g`` always lies between the two
words, so it needs no saturation. For example, a tap 973 samples from τc in
8K has ``k`` = 30 and ``f`` = 13, and with the Lagrange table (words 20,687
and 21,278) it gets ``g`` = 20,687 + round(591 · 13 / 32) = 20,927.

The table depends only on the coefficient sets that ``vb_fint`` uses, and not
on the mode, because a bin covers N/256 samples in both sizes. Firmware
obtains it from ``scripts/gen_tapest_gain.py``, which takes the coefficient
table as loaded at 0x1C00 (cubic Lagrange when none is given), evaluates the
inner two-dimensional set for a path at the start of each bin, averages the
three phases and writes ``round(16,384 / g)``. A gain at or below 1/4 gives
65,535, which happens only past the span a grid search covers (words 44 and up
are never read). With the Lagrange rows word 0 is 16,384 and word 43 is 36,282
(a gain of 0.452). A list from ``TAP_OP_SEARCH_FULL`` is not corrected. The
flag stays with the list, so a second values job on the same list would
correct it again. The job list never runs one.

Tap vector
----------

``TAP_OP_WRITE`` writes every group of set ``i_tm_wr_set``, 0 to N/4 - 1 in
order, with the value of the list tap whose delay, taken in the window of
``i_desc`` (see `Held list`_), is ``4g + lane`` and zero elsewhere. It never reads. Delays in the list are distinct, because a search
never picks a delay twice. The forward transform then gives the channel
estimate at every carrier.

With ``i_trial`` high the job writes the trial vector of an alias trial
(see the loops chapter). It takes the grid span ``S`` (683 or 2,731) and its
start ``s = (τc - floor(S/2)) mod N`` as a grid search does, and every tap
whose span offset ``(d - s) mod N`` is at least ``i_alias_from`` is written
at index ``(d - S) mod N`` instead of ``d``, with its value unchanged. The
moved taps land before the span and the others inside it, so no two taps
share an index. The held list itself is not changed, and a trial write
presents no snapshot. The job takes as many cycles as an ordinary write
(2,055 in 8K and 519 in 2K, ``make test-tapest``).

If ``i_snap_req`` is high when an ordinary write starts, the job also presents every
list entry on the snapshot port in list order (``o_snap_wr`` with the index,
delay and value), then pulses ``o_snap_done`` with the count and the
exponent of the values, ``e + 1``. ``vb_regs`` rounds the values to 16 bits.

A grid search that commits nothing leaves no new list, and the job list then
writes no vector for it. So that a pending snapshot still completes, such a
search reports an empty list: if ``i_snap_req`` is high when a
``TAP_OP_SEARCH_GRID`` job starts and the search commits no tap, ``o_snap_done``
pulses with ``o_done`` and a count of 0. This covers a dead antenna and a
channel below the thresholds. A search with ``TAP_CAP`` = 0 is never started,
and ``vb_regs`` completes the request itself in that case.

Scale
~~~~~

A tap of real value h at delay d reads ``h · K`` in the CIR before block
scaling, so with ``κ`` scaled by 1/N and the half-scale ``RECIP`` the tap
value is ``h · N / 2`` times the CIR's block scale. The values therefore have
the exponent ``e + 1``, one above the CIR's exponent ``e`` (``o_tap_exp``),
and this is the exponent that the snapshot reports (``o_snap_exp``). On the
carrier scale a value ``v`` of a list found at ``e`` is the path gain
``h = v · 2^(e + 1) / (8,192 N)``. The forward transform of the vector
returns H on the scale of the estimate that went into the inverse transform,
times ``2^(e_inv + 1 + e_fwd) / N``, with ``e_inv`` and ``e_fwd`` the two
block exponents. ``vb_eq`` must apply that factor, which is a power of two.
The snapshot exponent is formed in 6 bits, which holds ``e + 1`` for every
exponent that ``vb_fft`` gives (-14 to +20).

A value can still saturate in two cases. The gain correction multiplies by up
to 4, so a tap saturates when the interpolator's gain at its distance from τc
is below 0.6 and its CIR peak is near full scale. This needs an echo far from
τc that is stronger than every path near it. A one-dimensional value
saturates when the tap on the symbol's own pilots exceeds the grid CIR's full
scale by the same 4.4 dB.

Held list
---------

The list holds up to 32 taps of a 13-bit delay and an 18-bit complex value.
Along with the taps it keeps the search operation that filled it, the
exponent of the CIR they were found in, and a tag of the symbol that was
searched: the tag, epoch, window offset, mode and guard of ``i_desc`` at the
first commit. The delays are indices of that symbol's inverse transform, so
they are in the timing of its window. ``o_tap_count`` and the read port show
the list at all times. The one-dimensional pilot job reads its delays and
writes its values, and the write job and the snapshot copy it. Window
placement does not read this list. ``vb_loops`` keeps its own, built from the
commits of each grid search (see the loops chapter, section "The tap list").

The first commit of a search replaces the list, except for the grid taps
that a full-density search keeps. A search that commits
nothing leaves it in place, which is how ``vb_seq`` rebuilds ``H1`` for the
same symbol after an empty decision-directed search. The list is emptied as
the placement list is:

.. list-table::
   :header-rows: 1

   * - Event
     - Effect on the list
   * - Reset
     - Emptied
   * - ``i_clear`` while no job runs
     - Emptied in the next cycle. With ``i_start`` in the same cycle the
       job sees the empty list.
   * - ``i_clear`` during a job
     - The job runs to its end on the list as it stands, and the list is
       emptied in the first idle cycle after it, whatever the job committed.
       The job's search results are still reported.

``vb_top`` drives ``i_clear`` with ``o_flush`` of the loops (every restart,
after a lock loss or an acquisition that gives up), with the stopped status
of ``vb_seq`` and while the tap cap that the job list uses is 0. A search
that is still running at a restart therefore leaves nothing behind, and a
list can never reach a symbol of an earlier acquisition or of the other mode.
For example, an 8K list holds delays up to 8,191. After a lock loss and
reacquisition in 2K, the flush has emptied it before the first 2K grid
search, so no 8K delay can be written into a 2K tap vector or the snapshot.

The delays stay in the timing of the searched symbol, whose window offset
``W`` the tag keeps. The read port, the tap vector and the snapshot show each
delay ``d`` in the window of the symbol in ``i_desc`` instead, at

``(d + W - W') mod N``, with ``W'`` the window offset of ``i_desc``.

For the searched symbol itself the shift is 0. It matters for an output
symbol without a whole grid, which reuses the list of an earlier symbol (see
the sequencer chapter, section "Whole grids"). A window move between the two
symbols then reaches the estimate once, through the window itself, and the
loops read each new list against its own window offset, so the move is never
counted a second time. The shift is in whole samples. The timing ramp of the
searched symbol's epoch is not carried over, so a list found late in a long
epoch at a large sampling offset sits off the later symbol by the drift that
the ramp removed (the loops chapter, section "Placement from the list", gives
it).

The assertion ``ap_list_own_symbol`` checks at the start of every values job
and every trial write on a list that is not empty that the list's tag, epoch,
window offset, mode and guard equal those of ``i_desc``, because both work on
the searched symbol's own impulse response or span. ``ap_list_same_mode``
checks at every write that mode and guard match.

Fallback to the interpolated estimate
-------------------------------------

The tap model assumes a few paths that lie apart by more than the kernel.
With many paths closer together than its 33 words, the search commits taps
between them, spends its iterations on their tails and ends with a tap
estimate that is worse than the interpolated estimate it replaces (by 5 to
11 dB in ``make test-py_float_dense``). Every search therefore ends with a
check of how much energy its taps left in the span, and a branch whose search
fails the check keeps the interpolated estimate for that symbol.

The check takes the level of the search's own field of the ``FALLBACK``
register, ``LEVEL`` for ``TAP_OP_SEARCH_GRID`` and ``DD_LEVEL`` for
``TAP_OP_SEARCH_FULL``, sampled when the job starts (``i_fallback_level`` and
``i_dd_fallback_level``). A level counts units of ``2^F`` on the carrier
scale, with ``F`` = 32 in 2K and 36 in 8K. A unit channel leaves
``2^26 · N · K`` of energy in the impulse response, which is 54,560 units in
2K and 54,536 in 8K, so a level of 546 is 1% of it in both sizes. The search turns
the level into a limit on its own LSE, as it does for ``LSE_THRESH``:

``Φ = min(ceil(LEVEL · 2^(F - 2e)), 2^49)``, and 0 for a level of 0.

The search falls back when all of these hold at its end:

* it committed at least one tap,
* it did not stop on the LSE threshold (code 0, 1 or 3),
* its level is not 0,
* its final LSE (``o_lse``) is at or above ``Φ``.

A one-dimensional search with a tap beyond the reach of the own-pilot
interpolation is the one exception (see `Taps beyond the own-pilot reach`_).
``o_search_fallback`` then goes high with ``o_done`` and stays valid like
``o_search_taps``. A search that ends on the LSE threshold has met the energy
that firmware asked for and never falls back, and a search that commits
nothing keeps the previous list as before. Code 0 counts as well as the caps,
because a search that runs out of candidates above its threshold with the
energy still high has failed in the same way. A ``Φ`` of 2^49 is never
reached, because the LSE has 49 bits.

The unit changes nothing else on a fallback. The search has already replaced
the held list with its commits, and ``o_search_taps``, the iteration record
and the LSE report the search as it ran. What the flag changes is the job
list of ``vb_seq``:

* A grid search that falls back clears T1 for the branch, so the branch runs
  no tap values, no alias trial, no tap write and no forward transform, and
  ``REINTERP`` rebuilds the interpolated estimate, as after a grid search
  that commits nothing. In two-dimensional mode that is ``H_interp`` of the
  third-carrier grid. In one-dimensional mode ``REINTERP`` runs in the copied
  mode, so the branch gets its own one-dimensional estimate and
  ``VALUES_1D`` does not run.
* With the decision-directed pass, ``EQ_FIRST`` then equalizes with the
  interpolated estimate. The full-density search runs only if ``SEARCH_WIN``
  covers the grid span (see `Grid taps kept by the full-density search`_). If
  it commits taps and does not fall back, ``H2`` comes from its list as
  before. Otherwise ``REINTERP_DD`` keeps the interpolated estimate.
* A full-density search that falls back clears both T1 and T2, and the
  branch runs ``REINTERP_DD``. It cannot go back to ``H1``, because its own
  first commit has replaced the grid list.

Window placement is not affected. The loops build their list from the
iteration record of every grid search, whether it falls back or not.

So that a pending snapshot does not describe taps that no estimate used, a
grid search that falls back under a snapshot request taken at its start
reports an empty list, exactly as one that commits nothing. A full-density
search that falls back leaves a snapshot already taken from ``WRITE_GRID``
in place. ``TAP_STAT`` adds the taps and iterations of both searches
whether they fell back or not, and ``CNT_FALLBACK`` counts the output
symbols on which at least one branch fell back (see the interface
specification).

Taps beyond the own-pilot reach
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In one-dimensional mode a fallback hands the branch to the own-pilot
interpolation of ``REINTERP`` or ``REINTERP_DD``. The scattered pilots of one
symbol lie 12 carriers apart, and the cubic filter on them holds a path well
only within N/64 of its centre (32 samples in 2K, 128 in 8K). Further out the
estimate degrades quickly, long before the grid's Nyquist limit of N/24 (see
the frequency interpolator chapter, section "Choosing the centre", for the
figures). A search that found a path out of that reach would lose it by
falling back, and the branch would leave with a wrong estimate, which costs
far more than the excess energy that made the search fail the check. So a
one-dimensional search does not fall back while one of its taps lies out of
that reach.

The search samples ``i_est_mode`` and ``i_tau_c_1d`` (τ1) when it starts. τ1
is the copy of the loops' unclamped centre that ``vb_seq`` took for the output
symbol, the centre that ``REINTERP`` and ``REINTERP_DD`` of the same symbol
take, so the grid search and the full-density search of a symbol test against
the same value. The grid centre ``i_tau_c`` only places the span and is not
used here, because at a 1/4 guard it can sit 172 samples (684 in 8K) after the
only path. Both searches work on an N-point inverse transform in the window
timing of the output symbol, so a delay ``d`` of either list and τ1 are samples
on one scale, and only their difference modulo N counts. A tap at ``d`` is out
of reach when

``δ = (d - τ1) mod N`` and ``R <= δ <= N - R``,

with ``R`` = N/64, which is 32 in 2K and 128 in 8K. This is a circular
distance ``min(δ, N - δ)`` of at least N/64. The taps tested are those of the
list that the search leaves: its own commits and, for a full-density search,
the grid taps that it keeps (see `Grid taps kept by the full-density
search`_), which the interpolation would lose in the same way.

A search that meets all four conditions of the check, runs in the copied
one-dimensional mode and has a tap out of reach does not fall back.
``o_search_fallback`` stays low, and the search counts everywhere as one that
did not fall back: its list is the grid estimate that a full-density search
starts from, no empty snapshot is reported, ``vb_seq`` keeps T1 or T2 and
``CNT_FALLBACK`` does not count it. In two-dimensional mode, and in
one-dimensional mode with every tap within reach (a dense cluster around the
centre, the case the check was made for), the four conditions decide alone.

For example, in 2K with τ1 = 40 a tap at 71 (``δ`` = 31) is within reach and
one at 72 (``δ`` = 32) is out of reach. With τ1 = 10 a pre-echo at 2,027
(``δ`` = 2,017) is within reach and one at 2,026 (``δ`` = 2,016) is out of
reach. With a main path at 0 and an echo 162 samples later the loops put τ1 at
the middle, 81, and both taps lie 81 samples from it. That is inside N/24, but
the own-pilot interpolation would leave such a symbol unusable, so a grid
search that would fall back keeps its taps and ``VALUES_1D`` gives them their
values on the symbol's own pilots.

Choosing the level
~~~~~~~~~~~~~~~~~~

The LSE at the end of a search is the noise that the grid response carries
in the span, plus the kernel tails of the committed taps, plus whatever the
taps did not model. The tails are about 0.7% of the channel energy for the
channels we ran (380 in level units), and the noise is about half the
carrier noise times the channel energy, ``0.5 · 54,560 / SNR`` in level units
with the SNR as a power ratio. The tap estimate loses to the interpolated one
when the unmodelled part is no longer small against that noise, so the level
has to follow the SNR. We use

``LEVEL = 380 + 40,920 · 10^(-SNR/10)``

for both fields, which allows the tails and 1.5 times the noise energy. It
gives 421 at 30 dB, 509 at 25 dB, 789 at 20 dB and 4,472 at 10 dB. No single
level serves the whole range. In the recorded runs of "Floating-point
comparison", section "Fallback", the grid searches end at 398 to 411 (25 dB)
and 684 to 727 (20 dB) where the tap estimate wins, and at 424 to 437
(30 dB) and 592 to 1,196 (27 to 28 dB) where it loses. So
``FALLBACK`` resets to 0, which keeps the rule off until firmware sets the
level from its noise estimate, and leaves the receiver as it was before the
rule existed. The 380 and the factor of 1.5 were fitted to those runs and
have not been tried on channels held out from them. The rule holds for the
grid level only. The decision-directed searches of those runs were checked
only where the tap path loses, and in ``fallback_none_2k`` (25 dB, a channel
that the tap path wins) every decision-directed search falls back at 509
while no grid search does.

Implementation
--------------

The scan requests one group per cycle through the client port, the groups
from ``(S - 1) mod N`` to ``(S + L) mod N``, and keeps a six-sample window
(last lane of the previous beat, four lanes, first lane of the next) to form
the first differences. Magnitudes, candidate flags, the best of four and the
comparison with the running best take one stage each, and the first scan adds
two squarers per lane for ``E_0``. The kernel update reads the nine groups
around ``d`` (always nine, because 33 delays starting at any lane fit in 36),
holds them in a 36-sample buffer, and runs one delay per cycle through two
kernel products, the subtraction and two squarers for ``ΔE``, each a pipeline
stage of its own. The LS product and the gain product have their own stages
as well. The picked delay's group is never in flight while its update is
written, because the scan has ended before the update starts.

.. list-table:: Memories and large register files
   :header-rows: 1

   * - Storage
     - Size
     - Kind
   * - Search history
     - 48 × 13 bits
     - flops
   * - Held tap list
     - 32 × 49 bits
     - flops
   * - Kernel-update buffer
     - 36 × 36 bits
     - flops

There is no RAM in the unit. The kernel (33 × 18 bits) and the gain table
(64 × 16 bits) are flops in ``vb_regs`` and come in as buses.

Timing
------

A scan takes one cycle per group read, ``ceil((q + L + 2) / 4)`` beats with
``q = ((S - 1) mod N) mod 4``, so 684 beats for the 8K grid span and 2,049 or
2,050 for a full 8K window. The kernel update, the decision and the write-back
add a fixed 93 cycles to a committed iteration and 77 to a rejected one. A
search that ends because a scan finds nothing spends one more scan.

A full-density search spends ``T + 2`` cycles before its first scan to find
the kept taps of a list of ``T`` taps, and one cycle when it does not start
from the grid estimate. If it keeps any, its first commit spends ``T + 1``
more cycles moving them. With ``T`` at most 32 that adds at most 67 cycles to
a symbol's job list, under 0.02% of the 8K 1/32 symbol period at 10 Msps. The
values job of the pass still sees at most ``TAP_CAP`` taps and the search at
most ``ITER_CAP`` iterations, so nothing else in the worst case grows.

.. list-table::
   :header-rows: 1

   * - Job (8K)
     - Cycles
     - Measured by
   * - Search iteration on the grid span, committed
     - 777
     - ``make test-tapest`` (``adjacent_8k`` less ``guard_end_8k``)
   * - Search iteration on a full 8,192-sample window, committed
     - 2,143
     - ``make test-tapest`` (``rewritten_vector_8k``, 12,811 cycles for six
       iterations)
   * - Search of 32 taps over a 2,400-sample window
     - 22,243
     - ``make test-tapest`` (``dense32_8k``)
   * - Re-estimation of 32 taps of a full-density list
     - 3,619
     - ``make test-tapest`` (``dense32_8k``)
   * - Tap vector
     - 2,055 (519 in 2K)
     - ``make test-tapest``

At the iteration cap of 48 an 8K grid search therefore takes at most about
37,300 cycles and a full-window search about 102,900. The re-estimation of
32 taps takes about 3,600 cycles against the 1,100 that the architecture's
symbol budget gives it, because each tap waits for a pick over the whole list
and a nine-group read and write.

Verification
------------

``make test-tapest`` runs ``dv/unit/tapest``. ``gen.py`` writes the cases and
the expected results of ``tapest_model.py``, a model written from this
chapter without the RTL. The testbench holds a behavioural transform memory
behind the client port with the read latency of ``vb_fft``, loads each case's
impulse response, runs the search, values and write jobs the case asks for, and
writes every iteration, the search results, every changed residual sample,
the held list after each job, the written vector and the snapshot. The unit is
not reset between cases, so the held list carries over as it does between
symbols. The testbench itself checks that the write job writes every group of
the other set exactly once and none of the CIR set, that no request leaves
outside a job or during reset, that ``o_busy`` falls with ``o_done``, and that
every search job and no other pulses ``o_search_done`` once, with its done. For
every case that starts with a reset it first cuts a search by reset part way
and then runs the case from the first cycle after the reset.

The cases cover two echoes one sample apart, a pre-echo that wraps to the end
of the buffer, an echo near the end of a 1/4 guard with gain correction, a
search of a written tap vector that rejects four picks, 32 taps at the tap
cap, close mixed-phase echoes with a strong path just outside the window that
forces a rejection, a deep fade that commits nothing and keeps the previous
list, a full-density search with a 300-sample span right after that fade,
which must not scan (``narrow_after_fade_2k``), full-scale samples whose values stay below saturation, a single path
whose CIR peak of 117,167 at ``e`` = 9 in 8K gets its exact half-scale value
70,400 (``full_scale_peak_8k``), a kernel centre of 2^15 with a -131,072 sample
that saturates the LS value and the residual next to it, stops by the
iteration cap and by the LSE
threshold, an LSE exactly at the threshold, zero caps and window, caps above
their limits, a negative τc, a values job far from τc that reaches the last
gain word and one between falling words, a kernel centre below and exactly at
2^15, two equal neighbours, a threshold that truncates onto a peak, a tap just
inside the window start, a -22 dB echo on both sides of an exponent step with
the same carrier-scale thresholds, exponents of -32 and 31, a full-density
search after a grid search that keeps two grid taps outside its span and
stops at the cap with its own (``keep_full_2k``), one whose kept taps fill
the cap so that it does not scan (``keep_cap_full_2k``), and both sizes. Every case also loads
the threshold set that its search does not take, with values that would
change its result, and a grid search that commits nothing under a snapshot
request checks the empty report. Two cases (``wrapped_pre_echo_8k`` and
``pre_echo_2k``) also write a trial vector after the ordinary one, with
``i_alias_from`` between the taps and, in the 2K case, a snapshot request
standing, and the testbench checks every group of that write too.
After the last case the testbench clears
the list while idle and checks that it is empty in the next cycle, then runs
that case's search again with a clear part way and checks that the search
commits taps and leaves no list. All cases run with one descriptor, because
they hand their lists on from case to case as one symbol would, except
``held_later_window_2k``. It writes the list of ``keep_full_2k`` for a
descriptor whose window offset is 70 samples later, as for an output symbol
without a whole grid, and checks the vector, the read port and the snapshot
at the shifted delays (the tap at 60 wraps to 2,038). Copies of the unit with
the shift left out of the vector, the read port or the snapshot, or with its
sign reversed (deliberate test bugs, not in the tree), each fail this case.

At the top level ``make test-tap_deep_fade_2k`` fades a 2K echo by 40 dB for
nine symbols with the tap search on. It checks that some grid search commits
nothing, that each such search is followed by the interpolation that
rebuilds the estimate and by no tap job, that every output matches the model
and that the symbols clear of the fade meet the MER bound. It runs with
``TAP_CAP`` 8, which cannot hold its two paths once they fall between
samples, so it misses the bound. It is listed in the README's known issues,
and its float figures are in "Floating-point comparison", section "Tap
path". ``make test-tap_deep_fade_taps32_2k``
runs the same signal with ``TAP_CAP`` 32 and ``ITER_CAP`` 48.
``make test-dd_span_2k`` runs three path groups at 2K 1/8 in 16-QAM (0, 30
to 60 samples at -3 dB and 100 to 120 samples at -6 dB), narrows
``SEARCH_WIN`` from 683 to 64 after lock and widens it again.
``make test-dd_span_g4_2k`` runs a -3 dB echo 145 to 198 samples late at 2K
1/4 with ``SEARCH_WIN`` 300, which holds the echo and not the main path, and
``dd_span_2k_2b`` is the two-branch form of the first. Their paths lie on
whole samples, so that ``TAP_CAP`` 8 holds every path of the grid estimate.
Each test needs at least four decision-directed searches whose span leaves
out a tap of the grid vector of the same symbol, and holds every output to
the model and to the MER bound against the sent symbols. At seed 1 the
outputs read 19.5 to 22.9 dB in ``dd_span_2k`` and 24.8 to 25.4 dB in
``dd_span_g4_2k``. ``make test-dd_span_fallback_2k`` runs the quarter-guard
signal of the second with the echo 160 samples late and ``FALLBACK.LEVEL`` 1
for the grid search, so that every grid search with taps falls back before a
decision-directed search with ``SEARCH_WIN`` 300. ``dd_span_fallback_2k_2b``
is its two-branch form. Both need at least four such searches and hold every
output to the model and to the MER bound. At seed 1 the outputs read 19.7 to
24.2 dB in ``dd_span_fallback_2k`` and 29.6 to 31.6 dB in
``dd_span_fallback_2k_2b``.
``make test-tap_window_move_2k`` checks that the move that the first list
causes reaches the later lists exactly once, ``make test-tap_mode_change``
(``make long``) reacquires in 2K after an 8K lock with the search on, and
``make test-tap_far_path_8k`` (``make long``) runs two paths each 1,024
samples from the centre at 8K 1/4 with the gain table loaded. Its echo,
exactly 2,048 samples late, looks like the guard of a 2K signal to the guard
correlator, so ``make test-tap_far_path_2040_8k`` (``make long``) also runs
the paths 2,040 samples apart with ``MARGIN`` 4. They then sit at 4 and 2,044,
both inside the guard, and the centre rule puts each 1,020 samples from the
centre at 1,024. At seed 1 that run finds both paths, with the gain
correction its taps carry the channel's power within 0.02 dB and read
3.00 dB apart, as the paths are, and the four symbols after the snapshot read 24.91 dB
or more against the transmitted points. The rule that a
rejected delay is never picked again is checked by ``ap_pick_new`` in every
unit and top-level run, and by the unit cases that reject picks
(``rewritten_vector_8k``, ``mixed_phase_2k`` and ``small_kernel_2k``).

One-dimensional tap values
--------------------------

In one-dimensional mode the grid search still finds the tap delays on the
third-carrier grid, because delays change slowly even when tap phases do not.
The values of those taps then come from the output symbol's own scattered and
continual pilots, which the two-dimensional grid does not represent once the
channel moves between symbols. ``vb_tapest_pilot_ls`` does this as a job of its
own, started by ``vb_seq`` in the ``VALUES_1D`` step in place of
``TAP_OP_VALUES``. It runs next to ``vb_tapest``, reads the delays of the held
list through its read port and writes the new values back through a value
port, so the list that ``TAP_OP_WRITE`` writes is the one-dimensional one. No
gain correction applies, because the values do not pass through the
interpolator.

The same job gives an output symbol without a whole grid its tap values, in
either estimation mode, from the list that an earlier symbol's search left
(see the sequencer chapter, section "Whole grids"). The read port then shows
the delays in that symbol's window (see `Held list`_), and the job runs 12
sweeps.

The method is single-tap LS with the other taps removed, as in "Joint time and
frequency channel estimation for DVB-T", sections 3.2.2 and 3.2.4, carried
out on the pilots instead of on the impulse response, and repeated over
several sweeps as section 3.2.4 allows. With unit-magnitude phasors the LS
value of one tap is the mean of the residual turned back by that tap's phasor,
so no matrix is formed. An echo beyond Tu/12 is then placed and valued at its
own delay. For example, at 8K the 1,000-sample echo of the ``echo_1000_8k``
case comes out within 5·10^-5 of its true value in a noiseless run. Its
alias on the twelve-carrier grid lies at 1,000 - 8,192 / 12 = 317.3. A tap
added next to it, at 317 or 318, takes much of the echo after one sweep (0.39
of a unit tap at 317, with the echo at 0.34 against its 0.6), and after six
sweeps it reads 0.006 at 317 and below 10^-4 at 318, with the echo within
0.004 of its value (``echo_alias_317_8k``, ``echo_alias_318_8k`` and
``echo_alias_317_8k_one_sweep``). The continual pilots, which lie off the
twelve-carrier grid, are what tell the two delays apart, so the sweeps
converge slowly next to an alias.

Pilots
~~~~~~

In the ``VALUES_1D`` step ``vb_tint`` runs an interpolation job in
one-dimensional mode, and its grid stream goes to this job instead of
``vb_fint``. Every grid value with ``own_pilot`` and ``valid`` set is a pilot
``p`` with the value ``P_p`` as stored (the LS value on the carrier scale, in
the symbol's own window timing) and the bin ``b_p = (3g - (K - 1)/2) mod N``.
Other values are ignored. At most 746 pilots are taken (569 scattered and 177
continual), in stream order, and ``M`` is their count.

Sweeps
~~~~~~

``S`` is ``i_sweeps`` (``DD_CTRL.SWEEPS``, or 12 on a symbol without a whole
grid) limited to 1 to 12 (0 acts as 1, larger values as
12). ``T`` is the list count. All values ``h_t`` start at zero, and the
residual ``E_p`` starts at ``P_p``. The job visits the taps in list order, which
is the order in which the search committed them, strongest first, ``S`` times
over. A visit of tap ``t`` with the correction ``(δ', d')`` of the previous
visit (zero before the first visit) does, for every pilot,

* ``u_p = rot(δ', -α(b_p, d'))`` and ``E_p = sat18(E_p - u_p)``,
* ``y_p = rot(E_p, +α(b_p, d_t))``,

and then

* ``A = Σ y_p`` (exact, 28 bits per part),
* ``δ = sat18((A · R + 2^19) >>> 20)`` with ``R = floor(2^20 / M)``,
* ``h_t = sat18(h_t + δ)``, and ``(δ, d_t)`` becomes the correction of the next
  visit.

``rot(x, a)`` is ``vb_rotate``, which turns ``x`` by ``exp(+j 2π a / 8192)``
with rounding half up and saturation to ±131,071. The angle
``α(b, d)`` is ``(b · d) mod 8192`` in 8K and ``4 · ((b · d) mod 2048)`` in 2K,
taken mod 8192 after negation, so ``rot(δ, -α)`` is ``δ`` times the tap's
phasor ``exp(-j 2π b d / N)`` and ``rot(E, +α)`` is the residual turned back.
The correction of the last visit is added to its tap but not removed from the
residual. ``R`` is formed by restoring division over 21 cycles after the load.

Value scale
~~~~~~~~~~~

The values ``h_t`` are on the carrier scale, while the list holds taps on the
scale of the grid CIR (see `Scale`_). A tap of ``h`` reads ``h · N / 2`` times
the CIR's block scale, so each value is written as ``v_t = h_t · 2^s`` with
``s = log2 N - e - 1``, where ``e`` is the block exponent of the CIR that the
list was found in (``o_tap_exp`` of ``vb_tapest``). Right after the grid
search that is the grid's inverse transform. A positive
``s`` shifts left and saturates (any nonzero value saturates from ``s = 18``
on), and a negative ``s`` shifts right with rounding half up. The entries are
written in list order, one per cycle, after the last visit. A job with ``M = 0``
or ``T = 0`` writes nothing and leaves the list as it was.

Implementation
~~~~~~~~~~~~~~

The pilots are held four to a row in a 187 × 196-bit two-port RAM (bin and
residual per lane). A visit reads every row once and writes it back with the
new residual, and both rotations of a lane run in the same pass, so a visit
costs one cycle per row plus the pipeline. The stages are the RAM read, the
two bin-times-delay products, the rotation of the correction (five stages),
the subtraction and write-back, the rotation of the residual (five stages), the
lane sum, the accumulator, the two partial products of ``A · R``, their sum,
and the shift. The next visit starts when its correction is known, so the
pipeline is not overlapped between visits.

.. list-table:: ``vb_tapest_pilot_ls`` ports besides clock and reset
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_start``, ``o_busy``, ``o_done``
     - in, out, out
     - Job start while idle, busy from the next cycle through the one-cycle done
   * - ``i_mode``, ``i_sweeps``, ``i_cir_exp``, ``i_tap_count``
     - in
     - 2K or 8K, sweeps (``o_values_sweeps`` of ``vb_seq``), exponent ``e``,
       list count, sampled at the start
   * - ``o_tap_index``, ``i_tap_delay``
     - out, in
     - List read port, data one cycle after the index
   * - ``i_grid_valid``, ``o_grid_ready``, ``i_grid``
     - in, out, in
     - Grid stream of the pilot store, ready only while pilots are loaded
   * - ``o_value_wr``, ``o_value_index``, ``o_value``
     - out
     - List value writes
   * - ``o_pilot_count``
     - out
     - ``M`` of the last job

Timing and sweep limit
~~~~~~~~~~~~~~~~~~~~~~

After the last grid value the job takes ``25 + S · T · (ceil(M/4) + 18) + T``
cycles, or 25 cycles when ``M`` or ``T`` is 0. The unit testbench checks this
count on every case. With the DVB-T continual pilots an 8K symbol has 701
pilots (176 rows), so one visit takes 194 cycles and a sweep of 32 taps 6,208
(``make test-pilot_ls``, ``dense32_8k_one_sweep``). At the largest pilot count,
746, a sweep of 32 taps takes 6,560 cycles. The pilot load adds the 2,273-cycle
grid job of ``vb_tint``.

The sweep limit comes from the 85% budget at 8K, 1/32 guard, 10 Msps, with 32
taps and one decision-directed pass (382,736 cycles). The other steps of the
one-dimensional job list take 277,010 cycles: the plan's figures, with the
measured figures of this chapter for both searches at the iteration cap and
for the decision-directed re-estimation. That leaves 105,726 cycles, of which
about 2,330 go to the pilot load, so at most 15 sweeps of 6,560 cycles fit. We
limit the job to 12 sweeps (81,050 cycles, 79.5% of the period in total) to
keep three sweeps in hand for the steps whose plan figures are not yet measured
at the top level. At one pilot per cycle 15 sweeps over 701 pilots would take
about 345,000 cycles on their own, 135% of the period with the other steps,
which is why a visit handles four pilots per cycle.

Verification
~~~~~~~~~~~~

``make test-pilot_ls`` runs ``dv/unit/pilot_ls``. ``gen.py`` builds grid
streams from channels with known taps and writes the expected list writes of
``pls_model.py``, a model written from this section. On the noiseless cases it
also checks the model's values against the true taps (within 0.002 to 0.01 of a
unit tap), which tests the phasor sign and the scale independently of the
model. The testbench drives each stream with random gaps, answers the list
read port like ``vb_tapest``, and compares the pilot count, every list write,
the untouched entries and the cycle count. Two jobs are cut by a reset part
way, and the next case starts in the first cycle after it.

The cases cover a 0 dB echo 1,000 samples late at 8K, a tap on either side of
its alias after one sweep and after six, a path of 8,800 on the carrier scale
at ``e`` = 9 whose value, 70,400, would saturate at full scale, 32 taps with
noise for one sweep and for twelve, sweeps above the limit and 0,
two taps one sample apart, full-scale pilots that saturate the residual and the
values, scale shifts to the right and into saturation, stray values and an own
pilot without a value, no pilots, an empty list, and scattered pilots only with
a pre-echo at the end of the buffer.

At the top level, ``make test-echo_1d_2k`` runs a -3 dB echo 250 samples late
at 2K 1/4 in one-dimensional mode. Its snapshot holds the echo at its own
delay, not at its 79-sample alias on the twelve-carrier grid, and 3.12 dB below
the main path against the channel's 3.00 dB. The test then checks the output
MER of six symbols against the transmitted points and its bound.

``float_2k_g8_highway_20_1d_taps`` (``make long``, one sweep, no
decision-directed pass) loses lock for a reason outside this job. Its channel
draw fades 6 to 9 dB below its mean power over the whole band for the length
of the signal, so the pilot quality of the tracked symbols reads 566 falling to
268, then 508 to 753 after the restart, against the ``LOCK_CTRL.THRESH`` of
1,024. Lock is never set, and the bad run ends in a restart. The pilot quality
is taken from the received carriers before any estimate. We also ran the same
signal with the tap search off (``float_2k_g8_highway_20_1d`` given the taps
run's channel draw), and it reads 568 falling to 263 and restarts at the same
point. These figures were printed by a temporary probe in the testbench,
which is not part of the project. Up to
the restart the job gives the float model's estimate to 0.04 dB (decision MER
of the received carriers over the estimate, 14.58 dB at tag 7 for both), and
six or twelve sweeps would add only 0.4 dB there, so one sweep does not
diverge on the fast paths. After the restart the testbench once read the
outputs as matching no sent symbol (-4.9 to -3.8 dB), because it looked for
each output's record only among the eight after the last one, while no
window is started during detection. With the whole signal searched they are
sent symbols 27 to 30 (best gain 0.95 to 1.00), but they read -0.09 to
1.03 dB against 7.49 to 9.92 dB before the restart, although the pilot
quality after the restart (485 to 766) is no lower than before it. The run
restarts again and runs out of signal with 8 symbols out, so the float
comparison is not reached, and the cause of the low MER is not found. An
earlier probe read the float model's estimators on the received carriers of
tag 19 at 0.6 to 6.2 dB, which would put the loss ahead of the estimate, but
which record that probe compared with is not known.
