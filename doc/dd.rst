Decision-directed pseudo-pilots (vb_dd)
=======================================

``vb_dd`` builds the full-density input of the decision-directed pass. While
``vb_eq`` runs its first pass over the output symbol with the first estimate
``H1``, it hands every active carrier to ``vb_dd`` together with the received
value, ``H1``, the hard decision and the reliability. ``vb_dd`` turns each
carrier into an LS value and writes the symbol into the other transform-memory
set, with zero in every guard bin, ready for the inverse transform of step
``IFFT_DD``. The method is the third step of the one-symbol estimator in
"Joint time and frequency channel estimation for DVB-T", chapter 4, which
uses some of the detected data as pseudo-pilots and estimates the channel
again. Here "some" means the data carriers whose reliability reaches
``DD_CTRL.REL_MIN``. The search on this image refines the grid estimate. It
covers ``SEARCH_WIN`` samples around τc and keeps the grid taps outside that
span. When the grid search fell back or committed nothing there is no grid
estimate to keep. A span narrower than the grid span is then not searched, and
the branch keeps the interpolated estimate. Either way a narrow span loses no
path that the first estimate holds (see the tap estimator chapter, section
"Grid taps kept by the full-density search").

The value written for each active carrier is:

.. list-table::
   :header-rows: 1

   * - Carrier
     - Value
   * - Scattered or continual pilot
     - The pilot's own LS value, ``y · s · 3/4``
   * - Data carrier with reliability at least ``DD_CTRL.REL_MIN``
     - ``y / x̂``, the received value over the decided point
   * - Data carrier with reliability below ``REL_MIN``
     - ``H1``
   * - TPS carrier
     - ``H1``, because its DBPSK value is not known at this point

One ``vb_dd`` serves every branch, like ``vb_eq``. The decision and the
reliability come from the combined carrier and are shared, while ``y`` and
``H1`` are per branch, so each branch gets its own LS values and its own
writes. All branches write in the same cycle.

In ``vb_top`` the carrier stream is the first-pass stream of ``vb_eq``
(``o_dec_*``), ``i_start`` is ``vb_seq``'s ``o_dd_start`` of step
``EQ_FIRST``, ``i_wr_set`` is ``o_tm_wr_set``, the settings are the shadowed
copies, and the sign reads use the last sign port of ``vb_regs``. ``vb_eq``
sends ``H1`` already on the carrier scale, so the pseudo-pilot image is on
the carrier scale whatever the exponent of ``H1`` was.

No divide is done on signals. The decided point is an odd multiple of the
constellation's base level, so ``1 / x̂`` is ``conj(x̂)`` times a constant that
depends only on the constellation and the point's energy, and that constant
comes from a 14-entry table.

Ports
-----

``NUM_BRANCHES`` (1 or 2) is the only parameter. ``[b]`` is one field per
branch.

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
   * - ``i_start[b]``
     - in
     - 1 per branch
     - One-cycle job start, all bits equal, only while ``o_busy`` is low
   * - ``i_mode``
     - in
     - ``fft_mode_e``
     - Mode of the output symbol, sampled at the start
   * - ``i_constellation``
     - in
     - 2
     - Shadowed ``CTRL.CONSTELLATION``, sampled at the start (3 is 64-QAM)
   * - ``i_rel_min``
     - in
     - 8
     - Shadowed ``DD_CTRL.REL_MIN``, sampled at the start
   * - ``i_wr_set[b]``
     - in
     - 1 per branch
     - Set to write (``vb_seq`` ``o_tm_wr_set``), sampled at the start
   * - ``o_busy``
     - out
     - 1
     - High from the cycle after the start through the cycle of ``o_done``
   * - ``o_done[b]``
     - out
     - 1 per branch
     - One-cycle pulse after the last write, all bits equal
   * - ``i_car_valid``, ``o_car_ready``
     - in, out
     - 1
     - Carrier stream handshake. ``o_car_ready`` depends on registers only
   * - ``i_car_carrier``
     - in
     - 13
     - Carrier index, 0 to K-1 in ascending order
   * - ``i_car_kind``
     - in
     - ``carrier_kind_e``
     - Data, scattered pilot, continual pilot or TPS
   * - ``i_car_last``
     - in
     - 1
     - Last active carrier of the symbol
   * - ``i_car_decision``
     - in
     - 2 × 12
     - Decided point on the output scale (``i`` low, ``q`` high), data
       carriers only
   * - ``i_car_rel``
     - in
     - 8
     - Reliability of the combined carrier, data carriers only
   * - ``i_car_y[b]``
     - in
     - ``cplx18_t``
     - Received carrier from the data delay, carrier scale
   * - ``i_car_h[b]``
     - in
     - ``cplx18_t``
     - ``H1`` at the carrier, as ``vb_eq`` read it
   * - ``o_sign_addr``
     - out
     - 8
     - Reference-sign word address, carrier index bits 12:5
   * - ``i_sign_word``
     - in
     - 32
     - Sign word, one cycle after its address
   * - ``i_port_busy[b]``
     - in
     - 1 per branch
     - ``vb_eq`` requests on the client port in this cycle
   * - ``o_tm_req[b]``
     - out
     - ``tm_req_t``
     - Client-port writes, never reads

The carrier stream carries every active carrier of the symbol once, in
carrier order, K = 6,817 carriers in 8K and 1,705 in 2K. ``i_car_decision``
and ``i_car_rel`` are ignored for a carrier that is not a data carrier.
Carriers offered before the start or after the K-th carrier of a job are not
taken. ``vb_dd`` never reads the transform memory, because in ``EQ_FIRST``
``vb_eq`` takes every response on the shared port as its own.

Arithmetic
----------

``y`` and ``H1`` are 18-bit signed on the carrier scale (8,192 is a unit
value). Rounding is round half up, ``(x + 2^(s-1)) >>> s``, and ``sat18``
limits a value to ±131,071. Both apply to the real and imaginary parts
separately.

Level indices
~~~~~~~~~~~~~

``vb_eq`` decides each component to ``L · a`` with ``a`` odd, where the base
level ``L`` is 362 for QPSK, 162 for 16-QAM and 79 for 64-QAM (486 = 3 · 162,
237, 395 and 553 are 3, 5 and 7 times 79). ``vb_dd`` recovers the signed index
``a`` of each component ``v`` of ``i_car_decision`` with the slicer's own
edges:

.. list-table::
   :header-rows: 1

   * - Constellation
     - ``|a|``
   * - QPSK
     - 1
   * - 16-QAM
     - 3 if ``|v| >= 324``, else 1
   * - 64-QAM (codes 2 and 3)
     - 7 if ``|v| >= 474``, 5 if ``|v| >= 316``, 3 if ``|v| >= 158``, else 1

``a`` is negative when ``v`` is negative, and zero counts as positive. For
the real part this gives ``a_re`` and for the imaginary part ``a_im``. A
decision that is not exactly ``L · a`` is an input error, which an assertion
reports. The arithmetic below still uses the index found by the edges.

Data carriers
~~~~~~~~~~~~~

With ``x̂ = L (a_re + j a_im)`` on the output scale (512 is a unit point), the
LS value on the carrier scale is ``512 y / x̂ = 512 y (a_re - j a_im) / (L e)``
with ``e = a_re² + a_im²``:

.. code-block:: text

   P_re = a_re * y_re + a_im * y_im                 22 bits signed
   P_im = a_re * y_im - a_im * y_re
   (m, s) = RECIP[constellation][{|a_re|, |a_im|}]
   H_re = sat18((P_re * m + 2^(s-1)) >>> s)         same for H_im from P_im

``P * m`` needs 39 bits. ``m`` is the 17-bit mantissa of ``512 / (L e)``, so
``m / 2^s`` is that value with ``2^16 <= m < 2^17``, and ``m`` is rounded half
up from the exact quotient. The entry depends only on the unordered pair
``{|a_re|, |a_im|}``:

.. list-table:: Reciprocal table ``RECIP``
   :header-rows: 1

   * - Constellation
     - ``{|a_re|, |a_im|}``
     - ``e``
     - ``s``
     - ``m``
   * - QPSK
     - {1, 1}
     - 2
     - 17
     - 92,692
   * - 16-QAM
     - {1, 1}
     - 2
     - 16
     - 103,563
   * - 16-QAM
     - {1, 3}
     - 10
     - 18
     - 82,850
   * - 16-QAM
     - {3, 3}
     - 18
     - 19
     - 92,056
   * - 64-QAM
     - {1, 1}
     - 2
     - 15
     - 106,185
   * - 64-QAM
     - {1, 3}
     - 10
     - 17
     - 84,948
   * - 64-QAM
     - {1, 5}
     - 26
     - 19
     - 130,689
   * - 64-QAM
     - {1, 7}
     - 50
     - 19
     - 67,958
   * - 64-QAM
     - {3, 3}
     - 18
     - 18
     - 94,387
   * - 64-QAM
     - {3, 5}
     - 34
     - 19
     - 99,939
   * - 64-QAM
     - {3, 7}
     - 58
     - 20
     - 117,170
   * - 64-QAM
     - {5, 5}
     - 50
     - 19
     - 67,958
   * - 64-QAM
     - {5, 7}
     - 74
     - 20
     - 91,836
   * - 64-QAM
     - {7, 7}
     - 98
     - 20
     - 69,345

For example, a 16-QAM decision ``(486, -162)`` gives ``a_re = 3``,
``a_im = -1``, ``e = 10``, ``s = 18`` and ``m = 82,850``. A received value
``y = (12000, -4000)`` gives ``P_re = 3 · 12000 + (-1)(-4000) = 40000``,
``P_im = 3 · (-4000) - (-1) · 12000 = 0`` and ``H = (12642, 0)``, against
12,641.98 for the exact quotient. The table's relative error is below
6 · 10^-6, about 0.05 LSB at a unit channel.

The entries are typed into ``rtl/dd/vb_dd_pkg.sv`` (``recip_entry``) from the
formula above. They are hand-entered constants, not generated, and the unit
test checks them through the reference model.

Pilots
~~~~~~

``s = 1 - 2 w_k`` is the reference sign of carrier ``k``, bit ``k mod 32`` of
sign word ``k / 32``:

.. code-block:: text

   H_re = sat18((3 * s * y_re + 2) >>> 2)           same for H_im

This is the pilot LS value of ``interface.rst``, so it equals the value that
``vb_pilot`` extracted for the same symbol, provided the data delay holds the
same ``y``.

Selection
~~~~~~~~~

A data carrier uses its LS value when ``i_car_rel >= REL_MIN``, so a
``REL_MIN`` of 0 uses every decision. Otherwise, and at TPS carriers, the value
is ``i_car_h`` unchanged.

Write order
-----------

Carrier ``k`` lies in bin ``(k - (K - 1) / 2) mod N``, and carrier 0 is lane 0
of group ``G0`` (1,196 in 8K, 299 in 2K). The carriers therefore fill groups
``G0``, ``G0 + 1`` and on, wrapping from the last group to group 0, in carrier
order. The last carrier is lane 0 of group ``G0 + (K - 1) / 4`` modulo the
group count (852 in 8K, 213 in 2K), and its lanes 1 to 3 are guard bins. The
remaining groups (853 to 1,195 in 8K, 214 to 298 in 2K) are guard groups.

A job writes every group of the mode exactly once (2,048 in 8K, 512 in 2K), in
the order ``(G0 + j) mod G`` for ``j = 0`` to ``G - 1``, so the guard groups
come last. Every guard bin is written as zero.

.. list-table:: Groups of one job
   :header-rows: 1

   * - Mode
     - Carrier groups
     - Guard groups
     - Writes
   * - 8K
     - 1,705
     - 343
     - 2,048
   * - 2K
     - 427
     - 85
     - 512

Sharing the client port
-----------------------

In ``EQ_FIRST`` ``vb_eq`` reads ``H1`` on the same client port. ``vb_dd``
writes only in a cycle in which no bit of ``i_port_busy`` is set, so the two
never request together. ``i_port_busy[b]`` must be ``vb_eq``'s request valid
of branch ``b`` in the same cycle. It drives one AND gate in front of the
request valid, which is the only path from ``vb_eq``'s state to the port
through ``vb_dd``. ``vb_eq`` fetches at most one group per four carriers in
steady state, so ``vb_dd`` waits a cycle now and then and never falls behind
for long.

Pipeline and timing
-------------------

A taken carrier goes through a fixed pipeline of seven registers: the input
register (the sign word is read in this cycle), level indices and table entry,
the small products ``P`` and the pilot triple, the two partial products of
``P * m`` and the pilot rounding, their sum with the rounding half, the shift,
saturation and selection, and the group register. A carrier in lane 3, or the
last carrier, pushes its group into a four-group write queue. After the last
carrier has pushed its group, the guard groups are pushed one per cycle while
the queue has room.

A carrier is taken only when the queue is sure to have room for every group
that the carriers in the pipeline will push, so the pipeline never stalls and
``o_car_ready`` depends on registers only. The queue head is written whenever
the port is free. It is kept in a register of its own, loaded with the entry
that becomes the head (or with the group pushed into it), so the request data
leave a register and only the valid bit depends on ``i_port_busy`` in the same
cycle. ``o_done`` follows one cycle after the last write.

With a carrier offered in every cycle from the cycle after the start, a job
takes about K plus the guard groups plus ten cycles from ``i_start`` to
``o_done`` inclusive. ``make test-dd`` prints the count of every job. At seed 1
its jobs with no gaps and the port busy only for eight cycles in every 400
took 7,177 cycles in 8K and 1,799 in 2K.

At the top level the pass is run by ``dd_echo_2k`` and ``dd_no_tap_2k``, where
the reference model checks the stream and every write of every job, and by
the occupancy tests of ``make long``. ``dd_span_2k``, ``dd_span_2k_2b`` and
``dd_span_g4_2k`` run it with a span that holds only part of the channel, and
every output must match its sent symbol at the MER bound. ``dd_span_fallback_2k``
and ``dd_span_fallback_2k_2b`` run the span of ``dd_span_g4_2k`` with every
grid search falling back, under the same bound.

In the system the carriers come at the rate of ``vb_eq``'s first pass
(about 6,866 cycles in 8K), and the guard groups then add about 350 cycles,
inside the 8,200 budgeted for step 8.

Assertions
----------

The unit checks with concurrent assertions that a start arrives only while
idle and with all bits equal, that every job makes exactly G writes and pulses
``o_done`` once, that writes follow the order above, that every guard bin is
written as zero, that no request is made while ``i_port_busy`` is set or
outside a job, that the carrier stream's index counts from 0 without gaps and
``i_car_last`` comes with carrier K-1, and that a data decision is a point of
the constellation.

Reset
-----

Reset ends a job at once with no ``o_done``. The write queue, the pipeline
valid bits and the job state are reset. The request valid is not gated with
the reset, to keep the reset out of the request path, so a write that is due
can still leave in the first reset cycle. ``vb_seq`` and ``vb_fft`` take their
reset at the same edge and the FFT's bank enables are reset there, so the
write reaches no bank, and the transform memory keeps nothing across a reset
anyway. From the second reset cycle on nothing is written. The next start may
come in the first cycle after reset.

Verification
------------

``make test-dd`` runs ``dv/unit/dd`` with two branches. ``gen.py`` writes the
jobs and ``check.py`` compares the testbench's dump with ``dd_model.py``, a
bit-exact model of this chapter. The testbench holds a behavioural transform
memory, drives the carrier stream with random gaps, raises ``i_port_busy`` in
the share of cycles that the job asks for plus eight cycles in every 400,
answers the sign reads from the sign table of the case one cycle after the
address, and resets the unit in the middle of a job where the job asks for
it, starting the next job in the first cycle after the reset. The job fields
other than ``i_start`` are random outside the start cycle. The testbench
itself checks that every group of the mode is written exactly once into the
job's set, that branches write in the same cycle, and that nothing is written
while the port is busy, after the first reset cycle or outside a job. A one-branch build runs
beside the two-branch build on branch 0 of the same stimulus and must match
it cycle by cycle. The testbench knows no expected values.

The files in the run folder are plain text, one value per field, decimal:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dd_signs.txt``
     - 214 lines, the sign words as unsigned integers
   * - ``dd_jobs.txt``
     - Per job a line ``job MODE CONST REL_MIN SET0 SET1 GAP BUSY RESET``,
       followed by K lines ``KIND DEC_I DEC_Q REL Y0_RE Y0_IM H0_RE H0_IM Y1_RE Y1_IM H1_RE
       H1_IM`` (kind 0 data, 1 scattered, 2 continual, 3 TPS)
   * - ``dd_out.txt``
     - Written by the testbench: per completed job a line ``job J CYCLES``,
       then per write ``BRANCH SET GROUP`` and eight values (lanes 0 to 3,
       real then imaginary)

In the job line, ``MODE`` is 0 for 2K and 1 for 8K, ``GAP`` is the percentage
of cycles in which the stream offers no carrier, and ``BUSY`` the percentage
of cycles with ``i_port_busy`` set. ``RESET`` is 0 for a normal job. Otherwise
the testbench resets the unit for three cycles once that many carriers have
been taken, and the job writes nothing to ``dd_out.txt``. The next job starts
in the first cycle after that reset.
