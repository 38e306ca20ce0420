Pilot unit
==========

Every branch has one pilot unit, ``vb_pilot``. It reads the spectrum of the
newest symbol from its branch's transform memory twice. The measurement job
looks at the pilots and at the previous measured symbol and reports what the
loops need to know: which of the four scattered-pilot phases the symbol
carries, the integer carrier offset, the common phase error, the sampling
offset and the TPS bit. An extraction job then sends the LS value of every
pilot on the third-carrier grid to the pilot store of ``vb_tint``. A second
extraction, after the symbol has been transformed again, sends every active
carrier, normalized and derotated, to its data delay.

Every job walks the carriers in carrier order, one carrier per cycle, through
one fixed pipeline. The walk itself is done by ``vb_cmap``, a small carrier-map
walker that ``vb_eq`` and ``vb_dd`` use too. The pilot extraction walks only
the third-carrier grid, because no pilot lies off it. All arithmetic below is exact
integer arithmetic. Rounding is round half up (add half an LSB, then shift right
arithmetically) and saturation is symmetric to ±(2^17 - 1) = ±131,071 for
18-bit results, as in the interface specification. Every other rounding or
saturation point is named where it occurs.

The pilot structure follows the standard as summarized in "Joint Time and
Frequency Channel Estimation for DVB-T", chapter 2, section 2.2.3. Scattered
pilots sit on carriers with ``k mod 12 = 3p`` for pilot phase ``p``, continual
pilots and TPS carriers come from firmware tables, and pilots are sent at
amplitude 4/3 with the sign ``1 - 2 w_k``.

Carrier-map walker
------------------

``vb_cmap`` is started with a mode, a pilot phase and the two firmware tables.
It then presents carriers ``k = 0`` to ``K - 1`` (``K`` = 1,705 in 2K and 6,817
in 8K) on a valid/ready handshake, one per accepted beat and with no gap while
``i_ready`` stays high. The carrier's kind is decided in this order:

#. ``CARRIER_CP`` if ``k`` is a continual-pilot table entry,
#. ``CARRIER_TPS`` if ``k`` is a TPS table entry,
#. ``CARRIER_SP`` if ``k mod 12 = 3p``,
#. ``CARRIER_DATA`` otherwise.

A continual pilot on a scattered position is therefore ``CARRIER_CP`` with
``o_scattered`` set. ``o_scattered`` is set on every scattered position,
whatever the kind.

The tables are not searched. Each has a pointer to the next entry still ahead
of the walk. When the carrier counter equals the entry, the carrier takes that
kind and the pointer moves on. The entry after the pointer is selected from
the pointer register alone, so the table multiplexer does not sit behind the
compare. This only works on ascending tables, and the walker asserts that every
entry it passes is smaller than the next one. Only the first ``i_cp_count`` and
``i_tps_count`` entries are used. Entries at or above ``K`` are never reached,
which is how 2K mode uses the 8K tables unchanged. A pointer also moves on
when the walk steps over its entry without meeting it, which happens in a grid
walk.

With the parameter ``GRID_ONLY`` set, the walker presents only the carriers
with ``k mod 3 = 0`` (569 in 2K, 2,273 in 8K), still in order and with the same
outputs. TPS carriers are never on the grid, so a grid walk shows no
``CARRIER_TPS``.

.. list-table:: ``vb_cmap`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_start``
     - in
     - Starts a walk. Must not be asserted while ``o_busy`` is high.
   * - ``i_mode``, ``i_phase``
     - in
     - Mode and scattered-pilot phase, held for the walk
   * - ``i_cp_table``, ``i_cp_count``
     - in
     - Continual-pilot carriers (177 entries of 13 bits, ascending) and the
       number in use
   * - ``i_tps_table``, ``i_tps_count``
     - in
     - TPS carriers (68 entries of 13 bits, ascending) and the number in use
   * - ``o_busy``
     - out
     - High from the cycle after ``i_start`` until the last carrier is taken
   * - ``o_valid``, ``i_ready``
     - out, in
     - Handshake. The payload is stable while ``o_valid`` is high and
       ``i_ready`` is low.
   * - ``o_carrier``
     - out
     - Carrier index ``k``
   * - ``o_kind``, ``o_scattered``
     - out
     - Kind as above, and the scattered-position flag
   * - ``o_grid``, ``o_on_grid``
     - out
     - ``floor(k / 3)`` and ``k mod 3 = 0``
   * - ``o_bin``
     - out
     - FFT bin ``(k - (K - 1) / 2) mod N``
   * - ``o_last``
     - out
     - Set on carrier ``K - 1``

Jobs and ports
--------------

``vb_seq`` starts a job with a one-cycle pulse on ``i_start_meas`` or
``i_start_ext``. The job parameters must be valid with the pulse and held until
the job's done pulse. ``o_busy`` is high from the cycle after the start to the
done pulse inclusive. Measurement results are valid from ``o_meas_done`` until
the next measurement starts, and ``o_sat_count`` is valid from ``o_ext_done``
until the next extraction starts.

.. list-table:: ``vb_pilot`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_start_meas``, ``o_meas_done``
     - in, out
     - Measurement job
   * - ``i_start_ext``, ``o_ext_done``
     - in, out
     - Extraction job
   * - ``o_busy``
     - out
     - Job in progress
   * - ``i_set``
     - in
     - Transform-memory set holding the spectrum
   * - ``i_exp``
     - in
     - Block exponent of the spectrum (6-bit signed)
   * - ``i_ref_scale``
     - in
     - ``SCALE.REF_SCALE`` (6-bit signed)
   * - ``i_desc``
     - in
     - Symbol descriptor. The unit reads ``mode``, ``win_offset`` and
       ``pilot_phase``.
   * - ``i_ext_phase``
     - in
     - Scattered-pilot phase used by the extraction
   * - ``i_ext_data``
     - in
     - 0 for a pilot extraction, 1 for a data extraction
   * - ``i_cpe``
     - in
     - Common phase error removed by the extraction, 16 bits, 2π/2^16 per LSB
   * - ``i_ramp``
     - in
     - Timing ramp removed by the extraction, 28 bits, 2^-28 of a turn per carrier
   * - ``i_cp_table``, ``i_cp_count``, ``i_tps_table``, ``i_tps_count``
     - in
     - Firmware tables, passed to ``vb_cmap``
   * - ``o_sign_addr``, ``i_sign_word``
     - out, in
     - Reference-sign word ``k / 32``. The word must arrive one cycle after
       the address, and bit ``k mod 32`` is ``w_k``. The address is driven
       on every cycle and always lies within the table, also before the
       first walk after reset.
   * - ``o_tm_req``, ``i_tm_rsp``
     - out, in
     - Transform-memory client port, reads only. The response must arrive
       ``TM_RD_LAT`` (3) cycles after the request, and no response may come
       without a request (``vb_seq`` routes each response to its reader).
   * - ``o_phase_energy`` ... ``o_prev_valid``, ``o_coherent``
     - out
     - Measurement results, see below
   * - ``o_pilot_valid``, ``i_pilot_ready``, ``o_pilot``
     - out, in
     - Pilot stream (``grid_pilot_t``) towards ``vb_tint``
   * - ``o_data_valid``, ``i_data_ready``, ``o_data``
     - out, in
     - Carrier stream (``cplx18_t``) towards the data delay
   * - ``o_sat_count``
     - out
     - Saturated carriers of the last extraction (16 bits)

Spectrum reads
--------------

Carrier ``k`` sits in bin ``(k - c) mod N`` with ``c = (K - 1) / 2`` (852 in
2K, 3,408 in 8K). Both ``N - c`` and ``c`` are multiples of four, so the four
carriers ``4m`` to ``4m + 3`` share one group of the client port. We issue a
group read for the first carrier the walk takes from a group and keep the
response in a register for the others. The client port has no
backpressure, so the pipeline after the walker never stalls. Only the walker
waits. A sign-table read is issued for every carrier.

Normalization
-------------

The FFT mantissa ``m`` (18-bit signed, each of I and Q) is brought to the
carrier scale, where a unit-amplitude carrier through a unit channel reads
8,192. With ``s = i_exp + i_ref_scale`` clamped to the range -24 to 18,

.. code-block:: text

   y = sat( floor( (m * 2^(s + 24) + 2^23) / 2^24 ) )

The clamp does not change any result, because a shift beyond 18 saturates
every nonzero mantissa and a shift below -24 rounds every mantissa to zero. A
carrier counts as saturated when either part saturates.

Sine, cosine and rotation
-------------------------

Angles are 16 bits, 2π/2^16 per LSB. ``sincos(a)`` first rounds the angle to
13 bits, ``b = ((a + 4) mod 2^16) >> 3``, and splits ``b`` into a quadrant
``q = b >> 11``, a coarse index ``i = (b >> 6) mod 32`` and a fine index
``f = b mod 64``. The tables hold

.. code-block:: text

   CC[i] = floor(16384 cos(2π i / 128) + 0.5)    SC[i] = floor(16384 sin(2π i / 128) + 0.5)
   CF[f] = floor(16384 cos(2π f / 8192) + 0.5)   SF[f] = floor(16384 sin(2π f / 8192) + 0.5)

for ``i`` from 0 to 31 and ``f`` from 0 to 63. The coarse pair ``(c, s) =
(CC[i], SC[i])`` is turned by the quadrant, ``q`` times ``(c, s) -> (-s, c)``,
and then

.. code-block:: text

   cos = (c * CF[f] - s * SF[f] + 2^13) >> 14
   sin = (s * CF[f] + c * SF[f] + 2^13) >> 14

Both results are 16-bit signed (at most 16,384 in magnitude). The four tables
are slices of the rotators' quarter wave in ``vb_sine_pkg`` (CC[i] is entry
2048 - 64i, SC[i] entry 64i, CF[f] entry 2048 - f and SF[f] entry f),
generated by ``scripts/gen_sincos.py``.

``rot(v, a)`` multiplies an 18-bit complex value by ``cos + j sin`` of
``sincos(a)``:

.. code-block:: text

   re = sat( (v.re * cos - v.im * sin + 2^13) >> 14 )
   im = sat( (v.re * sin + v.im * cos + 2^13) >> 14 )

The saturation acts when a rotation turns a large value towards an axis. For
example (131,071, 131,071) turned by 45 degrees saturates the imaginary part.

Measurement job
---------------

The measurement job normalizes every carrier to ``y_k`` and forms six groups
of results. All accumulators start from zero at ``i_start_meas``.

Pilot-phase energy
~~~~~~~~~~~~~~~~~~

For every carrier with ``k mod 3 = 0`` we add

.. code-block:: text

   e_k = (y.re^2 + y.im^2 + 2^12) >> 13

to ``energy[(k mod 12) / 3]``. The class of the symbol's phase holds the
boosted scattered pilots, so its energy is about 16/9 of the others. Every
class also holds about a quarter of the continual pilots, and data otherwise.
``o_phase_best`` is the
class with the largest energy, the lowest index winning a tie, and
``o_phase_mismatch`` is set when it differs from ``i_desc.pilot_phase``. The
extraction does not look at either. It always uses ``i_ext_phase``, and
``vb_seq`` decides what to start it with. An energy sum stays below 2^32
because one class has at most 569 carriers and ``e_k`` is below 2^22.

Coherent pilot correlation
~~~~~~~~~~~~~~~~~~~~~~~~~~

The class energies follow the channel when an echo lies near a multiple of
N/12, because every carrier of one class then sees the same gain. We therefore
also correlate each grid carrier with the grid carrier 12 below it, both taken
with the reference sign of their own carrier. For every carrier with ``k mod 3
= 0`` and ``k >= 12`` (both carriers in the band) we form

.. code-block:: text

   g_k.re = (y_k.re * y_(k-12).re + y_k.im * y_(k-12).im + 2^12) >> 13
   g_k.im = (y_k.im * y_(k-12).re - y_k.re * y_(k-12).im + 2^12) >> 13
   f_k    = w_k xor w_(k-12)

and add ``g_k`` to ``coherent[(k mod 12) / 3]`` when ``f_k`` is 0, or subtract
it (each part) when ``f_k`` is 1. Here ``w_k`` is bit ``k mod 32`` of
reference-sign word ``k / 32``, the same table that the extraction uses, so
the sum is that of ``a_k conj(a_(k-12))`` with ``a_k = (1 - 2 w_k) y_k``.
Note that the sign is applied after the rounding. The sign words are read for
every carrier of the measurement walk, as for the extraction, so the walk and
its port timing do not change.

The class of the symbol's phase holds scattered pilots only, so its sum is
about 16/9 times the pilot energy times the channel's frequency correlation
over 12 carriers. That correlation is 1 for an echo at any multiple of N/12,
where the energies fail. The other classes hold data and continual pilots and
sum incoherently, smaller by about the square root of the pair count. A
common phase, a timing offset or a branch phase cancels in the product.
With an integer carrier offset the signs do not line up, and no class sums
coherently.

``|g_k|`` stays below 2^22 in each part and a class has at most 568 pairs
(142 in 2K), so the 33-bit signed accumulators cannot overflow.

Previous-symbol store
~~~~~~~~~~~~~~~~~~~~~

The differential results compare each symbol with the previous measured
symbol. We keep its normalized values ``y`` for every carrier in the set ``S``
of carriers that are TPS carriers or lie within 8 carriers of a continual
pilot below ``K``. With the standard tables ``S`` has 635 carriers in 2K and
2,537 in 8K, and any table the registers accept gives at most 177 × 17 + 68 =
3,077. Values are stored in walk order, so the address of a carrier is its
rank in ``S``. Because the tables and the mode are the same in both symbols,
the same address holds the same carrier in both. A second walker pointer,
trailing the carrier counter by 8, decides membership without a search.

The store is two banks of 3,077 × 36 bits in one ``vb_ram_pool``. A
measurement reads the previous symbol from one bank and writes the current
symbol into the other, and the banks swap when the measurement finishes.
Extraction never touches the store.

``o_prev_valid`` is set when a measurement has finished since reset and it
was in the same mode as this one. When it is low, the differential results
below are meaningless and must be ignored. Tables may only be rewritten while
the receiver is stopped, and the first measurement after a table change is
meaningless too, which the unit cannot see.

Window-move ramp and correlation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A window that starts ``d`` samples later turns carrier ``k`` by 2π ``(k - c) d
/ N``. We take ``d = (win_offset - prev_win_offset) mod 2^13``, where the
previous offset is the descriptor's ``win_offset`` at the last finished
measurement (0 after reset), and turn the stored value by the same ramp before
we compare. With ``u = 65536 / N``,

.. code-block:: text

   ramp_k = ((k - c) * ((d * u) mod 2^16)) mod 2^16
   p_k    = rot(prev_k, ramp_k)
   z_k.re = (y.re * p.re + y.im * p.im + 2^12) >> 13
   z_k.im = (y.im * p.re - y.re * p.im + 2^12) >> 13

so ``z_k`` is ``y_k conj(prev_k)`` with the ramp removed, on the carrier scale
(two unit pilots give about 14,564). ``z`` fits in 24 bits. In hardware the
ramp is an accumulator that starts at ``-c (d u) mod 2^16`` and adds ``d u``
per carrier.

Results
~~~~~~~

.. list-table:: Measurement results
   :header-rows: 1

   * - Port
     - Width
     - Definition
   * - ``o_phase_energy[p]``
     - 4 × 32 unsigned
     - Sum of ``e_k`` over ``k mod 3 = 0`` and ``(k mod 12) / 3 = p``
   * - ``o_phase_best``, ``o_phase_mismatch``
     - 2, 1
     - Largest energy class, and its difference from the descriptor
   * - ``o_coherent[p]``
     - 4 × 2 × 33 signed
     - Signed sum of ``g_k`` over ``k mod 3 = 0``, ``k >= 12`` and ``(k mod 12) / 3 = p``
   * - ``o_cpe_corr``
     - 2 × 32 signed
     - Sum of ``z_k`` over continual pilots
   * - ``o_slope_corr``
     - 2 × 32 signed
     - Upper band half times the conjugate of the lower half, see below
   * - ``o_tps_metric``
     - 32 signed
     - Sum of ``z_k.re`` over TPS carriers
   * - ``o_cfo_metric[j]``
     - 17 × 32 unsigned
     - ``|R_j.re| + |R_j.im|`` for the offset ``j - 8``
   * - ``o_quality``
     - 32 unsigned
     - ``|cpe.re| + |cpe.im|``
   * - ``o_power``
     - 32 unsigned
     - Sum of ``e_k`` over the continual pilots of this measurement, plus the
       same sum of the previous finished measurement (0 after reset)
   * - ``o_votes``
     - 8 unsigned
     - Continual pilots of this measurement that vote, see below
   * - ``o_pilots``
     - 8 unsigned
     - Continual pilots of this measurement
   * - ``o_prev_valid``
     - 1
     - The differential results are meaningful

The common phase error is the angle of ``o_cpe_corr``. The quality and the
power together give ``vb_loops`` a lock measure that does not depend on the
signal level. The power uses the same ``e_k`` as the phase energies, taken over
the carriers that feed ``o_cpe_corr``, and the previous symbol's sum is kept in
a register that is loaded when a measurement finishes, as the store's banks
swap. So when two consecutive symbols carry the same pilots at the same level
without noise, the quality is between half the power and 0.71 of it,
depending on the common phase. A unit channel gives a power of about 29,100
per continual pilot (14,564 in each symbol). Both results stay below 2^31,
because ``e_k`` and ``|z_k.re| + |z_k.im|`` stay below 2^23 and there are at
most 177 continual pilots.

Each continual pilot also votes on its own, so that ``vb_loops`` can tell a
set of pilots from one strong carrier (a tone) that makes both the quality and
the power. We turn ``z_k`` by the quadrant ``q`` of the common-phase sum of
the previous finished measurement and compare it with the energy of the pilot
in both symbols:

.. code-block:: text

   w_k   = z_k.re, z_k.im, -z_k.re or -z_k.im for q = 0, 1, 2 or 3
   e'_k  = (p.re^2 + p.im^2 + 2^12) >> 13
   vote  = 4 * w_k > e_k + e'_k

``q`` is 0 (or 2 when ``cpe.re`` is negative) if ``|cpe.re| >= |cpe.im|``,
else 1 (or 3 when ``cpe.im`` is negative), so the turned sum lies within 45
degrees of the real axis. It is taken from every finished measurement and is
0 after reset. A pilot with the same value in both symbols and a common phase
within 60 degrees of the quadrant's centre votes, while noise votes with a
probability of about 1/4. The counts are 8 bits because a table holds at
most 177 continual pilots.

For the sampling offset we sum ``z_k`` separately over the continual pilots
above and below the centre carrier (``k > c`` into ``U``, ``k < c`` into
``L``). A sampling offset turns ``z`` linearly with ``k``, so the angle of
``U conj(L)`` is the phase slope per carrier times the distance between the
centroids of the two halves. The common phase error cancels in the product.
With the standard tables and equal pilot powers that distance is 763 carriers
in 2K and 3,447 in 8K. To keep the product in 32 bits both halves are first
scaled by one shift,

.. code-block:: text

   t  = |U.re| | |U.im| | |L.re| | |L.im|       (bitwise or)
   sh = max(0, bitlength(t) - 15)
   u  = U >> sh,  l = L >> sh                   (each part, arithmetic shift)
   slope.re = (u.re * l.re + u.im * l.im + 1) >> 1
   slope.im = (u.im * l.re - u.re * l.im + 1) >> 1

The integer carrier offset is searched over ``j - 8`` for ``j`` from 0 to 16.
A spectrum moved up by ``s`` carriers puts both symbols' continual pilots at
``c + s``, where they correlate, while elsewhere data adds incoherently:

.. code-block:: text

   R_j = sum over continual pilots c < K with 0 <= c + (j - 8) < K of z_(c + j - 8)

Every carrier ``c + s`` is in ``S``, which is why ``S`` reaches 8 carriers
around each continual pilot. We do not hold the 17 windows separately. Each
``z_k`` is added to every ``R_j`` whose pilot ``k - (j - 8)`` is a continual
pilot, using a 17-bit line of continual-pilot flags that runs 8 carriers ahead
of ``z``. The search covers the specification's ±8 carrier range. The
accumulators cannot overflow, and no result here saturates.

Extraction job
--------------

An extraction normalizes each carrier it walks again (the same ``y_k``) and
removes the common phase error and the timing ramp of ``vb_loops``,

.. code-block:: text

   R_k = (-(i_cpe * 2^12) - (k - c) * i_ramp) mod 2^28
   x_k = rot(y_k, R_k >> 12)

so with ``i_ramp`` = 0 the angle is ``(-i_cpe) mod 2^16`` on every carrier.
The top 16 bits of ``R_k`` are taken without rounding. In hardware ``R_k`` is
an accumulator that starts at carrier 0 and steps by ``-i_ramp`` per carrier,
or by ``-3 i_ramp`` in the grid walk of a pilot extraction.

In a data extraction (``i_ext_data`` = 1) ``x_k`` of every active carrier goes
to the carrier stream in carrier order and the pilot stream stays idle. In a
pilot extraction the carrier stream stays idle, and every carrier on the
third-carrier grid that is a scattered pilot of phase ``i_ext_phase`` or a
continual pilot goes to the pilot stream, in carrier order, with ``grid = k /
3``, the two flags and the LS value

.. code-block:: text

   ls = (3 * x * (1 - 2 w_k) + 2) >> 2       (each part)

which cannot leave 18 bits because ``x`` is already saturated symmetrically.
``o_sat_count`` counts the carriers of the job whose normalization or
derotation saturated a part. A data extraction counts over every active
carrier, a pilot extraction over the grid carriers it walks, so only the data
extraction's count describes the whole symbol.

Carriers wait for the stream in a 16-entry FIFO, and the walker only issues a
carrier while fewer than 16 are issued and not yet taken, so the FIFO never
overflows and nothing before it stalls.

Pipeline and throughput
-----------------------

The job first spends four cycles preparing (the common-phase sine and cosine,
the ramp start), then walks one carrier per cycle. The normalized value is
ready six cycles after the walker issues a carrier, and the measurement
accumulators take it four cycles later. The measurement then needs four cycles
to finish its results. Every product of an 18-bit value is split over two
register stages (``vb_pilot_mult``), and the 16-bit products of the sine unit
and the slope take one stage each.

The step that measures a symbol and extracts its pilots therefore takes 9,128
cycles in 8K, within the 9,300 of the architecture's job list, and the data
extraction takes 6,834 of its 8,200.

.. list-table:: Job length at full rate (``make test-pilot``)
   :header-rows: 1

   * - Job
     - 2K cycles
     - 8K cycles
   * - Measurement, start pulse to done pulse
     - 1,726
     - 6,838
   * - Pilot extraction, start pulse to done pulse, stream always ready
     - 586
     - 2,290
   * - Data extraction, start pulse to done pulse, stream always ready
     - 1,722
     - 6,834

Verification
------------

``make test-cmap`` compares the walker with a direct computation of every
carrier's kind, grid position and bin, in 2K and 8K, for all four phases, with
the standard continual-pilot and TPS positions from
``dv/tests/cases/dvbt_positions.txt``. It also runs shortened tables, empty
tables, random ready patterns and a reset in the middle of a walk, for both
the full walk and the grid walk.

``make test-pilot`` builds spectra from known pilots, TPS and 64-QAM data
through random multipath, an echo at N/12, window moves, a common phase, integer carrier
offsets held over two symbols, levels that saturate or vanish and shortened
tables, and compares
every measurement result (the four coherent sums included) and every carrier and pilot of both streams with the
NumPy model ``dv/unit/pilot/pilot_model.py``, which follows this chapter.
Every symbol gets a measurement, a pilot extraction and a data extraction, and
the idle stream of each extraction is checked to stay silent. The
transform memory and sign table are testbench models with the port latencies
above. Output readiness is random per symbol. One reset falls in a
measurement and one in a data extraction, the unit must be idle in the first
cycle after each, and the next job starts in that cycle. The differential
results are compared only where the model says ``o_prev_valid`` is set, and
the votes only where it was also set for the measurement before, which gave
the quadrant. The power and the pilot count are compared after every
measurement, also the first after a reset or a mode change.

The unit test holds ``i_ramp`` at 0. A nonzero timing ramp is compared
only at the top level, where the model checks every extracted carrier
(``make test-acq_2k_g32`` and the other datapath tests).

Not covered yet: a table change between two measurements of one mode,
non-ascending tables (only the assertion checks them), the unit inside
``vb_seq``'s job list, and timing after placement. The unit has only been
synthesized on its own and timed without wires.
