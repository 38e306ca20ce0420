Pilot store and time interpolation
==================================

Every branch has one ``vb_tint``. It keeps the pilots of the four newest
stored symbols on the third-carrier grid, fills in the grid positions between
scattered pilots by linear interpolation in time, and streams the grid of the
output symbol to ``vb_fint``. It also holds the three-symbol data delay that
feeds ``vb_eq``.

The method is the two-dimensional interpolation of "Joint Time and Frequency
Channel Estimation for DVB-T", chapter 3, section 3.1. Scattered pilots repeat
on the same carrier every four symbols, so a carrier ``k = 3g`` on grid
position ``g`` has a pilot in exactly one of any four consecutive symbols. When
that pilot arrives in symbol ``m`` we already hold the one from ``m - 4``, and
the three symbols between them get their pseudo-pilots at once. By the time
symbol ``n`` has been stored, the output symbol ``n - 3`` has a value at every
grid position.

Each carrier has a scattered pilot in every fourth symbol only, so time
interpolation follows a channel that changes slowly against that rate. A
response that repeats within fewer than eight symbols cannot be followed at
all. One source of such a change is the resampler in front, whose error at the
band edge depends on its fraction, and the fraction drifts with the sampling
offset.

All arithmetic is exact integer arithmetic on the carrier scale of the
interface specification (18-bit signed, 8,192 for a unit channel). Rounding is
round half up, which means add half an LSB and shift right arithmetically.

Pilot store
-----------

The store has four slots. A store job takes the next slot in turn, so the
slots always hold the four most recently stored symbols, whatever their tags.
This matters after a dropped window. The output symbol is the oldest symbol in
the data delay, which is always the fourth newest stored symbol, and a slot
chosen by tag would have been overwritten by the symbol after the drop.

Each slot has a descriptor register (present, tag, epoch, pilot phase, window
offset), taken from ``i_store_desc`` when the store job starts, and a RAM of
one entry per grid position. A slot entry is a valid bit and an 18-bit complex
value. A second RAM holds, per grid position, the latest scattered pilot with
the tag, epoch and window offset of its symbol.

.. list-table:: Pilot-store memories
   :header-rows: 1

   * - Memory
     - Organization
     - Notes
   * - Slot RAMs
     - 4 × 2,273 × 37 bits
     - One ``vb_ram_pool`` port per slot, so that one scattered pilot writes all four slots in one cycle
   * - Latest pilot
     - 2,273 × 70 bits
     - Two 35-bit halves in one ``vb_ram_pool``, cleared once after reset
   * - Descriptors
     - 4 registers
     - Reset to not present

In 2K mode only the first 569 entries are used. A slot entry is rewritten
before it is read in every case that the reader trusts, so the slot RAMs need
no clearing. The latest-pilot RAM does, because its valid bit decides whether a
partner exists. After reset ``vb_tint`` writes every entry invalid, one per
cycle, which takes 2,273 cycles. ``o_init_busy`` is high while it runs, the
pilot port is not ready, and no job may start.

The RAM enables, those of the data delay included, and ``o_pilot_ready`` are
not gated with the reset, which keeps the reset out of the paths into the
macros. In the first reset cycle an access that was due may still take place,
and a pilot may be taken. A read goes into a
pipeline stage that is reset at the same edge, and a write can only change
entries that are cleared after reset or rewritten before they are read, as
above. From the second reset cycle on, only the clear of entry 0 runs.

Storing a symbol
----------------

A store job starts with ``i_start_store`` and the descriptor of the symbol,
called ``m`` here. At the start we find the slots for which ``m`` is the
writer (below) and their tag distance. Pilots then arrive on the pilot port in
ascending grid order, as ``vb_pilot`` sends them. A pilot that is both
scattered and continual carries both flags. The job stays armed until the next
interpolation job starts, and pilots that arrive while it is not armed are
accepted and dropped, because the extraction pass of the data step sends them
again.

Every pilot is written into the slot of ``m`` as a valid entry, unchanged.

A scattered pilot ``v`` at ``g`` also reads the latest pilot ``L`` at ``g``
and replaces it with ``v`` and the tag, epoch and window offset of ``m``. The
older value is rotated into the window timing of ``m`` (see the rotation
below, with ``d = win(m) - win(L)``), giving ``u``. The partner exists when
``L`` is valid, has the epoch of ``m`` and has tag ``m - 4``.

The pilot of ``m`` is the next scattered pilot at ``g`` for every stored
symbol ``s`` that has a pilot phase other than that of ``m`` and after which
no symbol with the pilot phase of ``m`` was stored. We say that ``m`` is the
writer of ``s`` at ``g``. The store order decides, not the tags, so a symbol
whose next window with that phase was dropped still gets a writer. We walk
back from ``m`` through the slots in store order and stop at the first one
that is not present or has the pilot phase of ``m``. Each slot passed on the
way has ``m`` as its writer, and its entry at ``g`` is written as follows,
where ``j`` is the tag distance ``m - s`` (modulo 2^16).

.. list-table:: Pseudo-pilot of a symbol ``s`` whose writer is ``m``
   :header-rows: 1

   * - Condition, first match
     - Entry written
   * - ``j`` is 1, 2 or 3 and the partner exists
     - ``(j × u + (4 - j) × v + 2) >>> 2`` on each of I and Q, valid
   * - ``j`` is 1, 2 or 3 and ``s`` has the epoch of ``m``
     - ``v``, valid (the later pilot is the only one of its epoch)
   * - ``L`` is valid and ``s`` has the epoch of ``L``
     - ``u``, valid (the earlier pilot is the only one of its epoch)
   * - Otherwise
     - invalid

In steady state the slots passed are the neighbours ``m - 1`` to ``m - 3``,
and ``m - 4`` stops the walk. The third row with ``j`` above 3 arises only
across a gap in the tags (see Epochs below).

The interpolation weights are 3/4, 2/4 and 1/4 on the newer pilot for
``j = 1, 2, 3``. The result is a convex combination of two 18-bit values and
needs no saturation. For example ``u = 1000``, ``v = 1003`` gives 1002, 1002
(from 4,008 + 2) and 1001 (from 4,005 + 2) for ``j = 1, 2, 3``.

A continual pilot is written only into its own slot. A continual pilot is an
own pilot of every symbol, so no other symbol ever needs a pseudo-pilot at its
position, and skipping the writes to other slots keeps them from overwriting
their own continual pilots. The latest-pilot record is still updated when
a continual pilot is also scattered.

Every entry that the reader will use is therefore written in the store of its
own symbol (own pilots) or in the store of its writer. Pseudo-pilot entries are
kept in the writer's window timing.

The latest-pilot RAM is single-port and is read and written for every
scattered pilot, so the pilot port is not ready in the cycle after a scattered
pilot is accepted. Pilots lie at least three carriers apart and the extraction
pass sends one carrier per cycle, so this never slows it down.

Window timing
-------------

Stored values keep the timing of the window they were measured in. For a path
fixed in absolute time, a window that starts ``d`` samples later multiplies FFT
bin ``b`` by ``exp(+j 2π b d / N)`` relative to the earlier window, because the
forward transform has the kernel ``exp(-j 2π n k / N)``. A value measured in
window ``s`` is brought into the timing of window ``t`` by multiplying with
``exp(+j 2π b d / N)``, ``d = win(t) - win(s) mod N``. For example, a
one-sample later window turns bin 1,024 of an 8K symbol by +π/4.

The bin of grid position ``g`` is ``b = (3g - (K - 1)/2) mod N``. The rotation
angle index in units of 2π/8,192 is ``(b × d) mod 8192`` in 8K mode and
``4 × ((b × d) mod 2048)`` in 2K mode. The 13-bit product has a stage of its
own.

The rotator (``vb_rotate``, shared with ``vb_fint``) folds the angle into one
quadrant and reads sine and cosine from the quarter wave of 2,049 entries,
``round(2^14 × sin(2π i / 8192))``, generated by ``scripts/gen_sincos.py`` into
``vb_sine_pkg``. The quarter wave is kept as two tables of 1,025 entries, its
first octant and its last octant read backwards, which one index addresses
together. An angle past the octant swaps the two reads, so each rotator holds
half the table logic of two quarter-wave reads and the values are the same.
With ``c`` and ``s`` in Q1.14, the result is

* ``re' = sat((re × c - im × s + 2^13) >>> 14)``
* ``im' = sat((re × s + im × c + 2^13) >>> 14)``

where ``sat`` limits to ±131,071. A zero angle returns the input unchanged. The
rotator has five stages and never stalls.

Reading the output symbol
-------------------------

``i_start_interp`` starts the job for the output symbol, whose descriptor is on
``i_target_desc``. Its slot is found by tag (``o_target_missing`` is set if it
is not stored). The slots after it in store order, up to the newest, hold the
symbols stored after the target. For each offset ``r = 1, 2, 3`` we note the
first of them whose pilot phase is ``p + r mod 4``, the writer of the target at
the positions of that phase, and its window offset. The job first waits for the
store pipeline to drain, then walks ``g = 0`` to ``G - 1`` (``G`` = 569 or
2,273) and emits one ``grid_value_t`` per position in grid order.

A position is an own pilot when ``g mod 4`` equals the target's pilot phase
(scattered) or when ``3g`` is in the continual-pilot table. The table is
walked with a pointer and two prefetched entries, so neighbouring continual
pilots such as carriers 279 and 282 are both found. The value is chosen as
follows.

.. list-table:: Grid value of the target ``t`` at ``g``
   :header-rows: 1

   * - Case
     - Value
     - Rotation ``d``
   * - Own pilot (both modes)
     - slot entry, ``own_pilot`` and ``valid`` set
     - 0
   * - One-dimensional mode, not own
     - zero, ``valid`` clear
     - none
   * - Writer ``w`` of offset ``r = (g - p) mod 4`` stored
     - slot entry and its valid bit (zero if invalid)
     - ``win(t) - win(w)``
   * - No writer stored, latest pilot valid with the epoch of ``t``
     - latest pilot, valid
     - ``win(t) - win(L)``
   * - Otherwise
     - zero, ``valid`` clear
     - none

In steady state, in the job list of symbol ``n`` the target is ``n - 3``,
whose data ``vb_eq`` reads from the head slot of the data delay in the same
list. Its own pilots come from its own slot. A position whose writer is
``n - 2`` holds 3/4 of the pilot of ``n - 2`` and 1/4 of that of ``n - 6``,
one written by ``n - 1`` holds half of ``n - 1`` and half of ``n - 5``, and one
written by ``n`` holds 1/4 of ``n`` and 3/4 of ``n - 4``, all in the same
epoch.

Every value goes through the rotator, a zero angle included. The stream is
credit paced into a 16-entry FIFO because the RAM pipeline cannot stall, and it
keeps one value per cycle while ``i_grid_ready`` is high.

The job runs twice for an output symbol whose grid search commits a tap in
one-dimensional mode. The interpolation step runs it in two-dimensional mode,
because the search needs the third-carrier grid, and the one-dimensional
values step runs it again in one-dimensional mode, with the stream going to
``vb_tapest_pilot_ls`` instead of ``vb_fint`` (see the tap-estimator chapter).
``vb_seq`` chooses the mode of each job (``o_grid_est_mode``).

Epochs
------

Pilots of different epochs are never interpolated together, and a position
without a partner in its epoch takes the nearest pilot of the same epoch. An
epoch starts with the first kept symbol after lock and after a gap of more
than 8 windows in the first symbols of tracking (see the loops chapter, section
"Symbol numbering"). Windows that
the receiver drops itself and symbols lost or repeated upstream (slips) leave
gaps in the tags of one epoch and do not end it.

After lock, the first stored symbol ``e`` starts a new epoch. When ``e`` is
output (after ``e + 3`` is stored), every position that is not its own pilot
has its next scattered pilot in ``e + 1`` to ``e + 3``. Those pilots have no
partner, so they were written into the slot of ``e`` unchanged, in their own
timing, and the reader rotates them into the timing of ``e``. The same holds
for ``e + 1`` and ``e + 2``.

Holding a later pilot is exact only while the channel stays the same from
symbol to symbol. The extraction removes the common phase and the timing ramp
of ``vb_loops``, so a residual carrier or sampling offset does not make the
symbols of an epoch differ. A channel that really changes (an echo that turns
between symbols) still does, and the first symbol loses most because it holds
pilots up to three symbols away. Estimating those symbols from their own
scattered pilots alone, as the one-dimensional mode does, would follow such a
channel but reaches only ``N/64`` from ``τc``, so it fails for any echo later
than that (32 samples in 2K), which holding handles exactly. We keep holding.
``make test-py_epoch_start`` compares the two in floating point at 25 dB SNR.

.. list-table:: MER of the first four symbols of an epoch, floating point
   :header-rows: 1

   * - Channel
     - Holding
     - Own pilots
   * - 2K, -3 dB echo at 26 samples turning 10° per symbol
     - 9.4, 13.0, 16.8, 18.4 dB
     - 18.3 to 18.5 dB
   * - 2K, static -3.1 dB echo at 76 samples
     - 18.7 to 19.2 dB
     - 4.9 to 5.1 dB
   * - 8K, static -3 dB echo at 500 samples
     - 18.5 to 18.8 dB
     - -2.8 to -2.7 dB

Drops within an epoch
~~~~~~~~~~~~~~~~~~~~~

A dropped window needs no rule of its own. The partner must be exactly four
tags back, and where it is missing the writer table holds a single pilot of
the epoch, the later one for a tag distance of 1 to 3 and the earlier one
beyond that. A position without a stored writer reads the latest pilot. For
example, with tags 11 and 14 dropped, the output symbol 10 (phase 2) is read
once 12, 13 and 15 are stored. Its phase-0 positions hold half of 12 and half
of 8, and its phase-1 positions 1/4 of 13 and 3/4 of 9. Its phase-3 positions
hold the pilot of 7, because 15 is five tags away and 11 was dropped.

With every other window dropped the kept symbols carry two pilot phases only.
The other two are read from the latest-pilot RAM, from the last symbols of the
epoch that carried them, however long ago. That is exact on a static channel
and is why we keep the epoch. A symbol alone in its epoch would have only its
own pilots, so its grid response repeats every 12 carriers and every path
beyond ``N/24`` of the centre is seen at an alias. Held pilots cannot follow a
fading channel, though. ``make test-py_drop_epoch`` compares the two rules in
floating point at 30 dB SNR, with paths of 0.9 at the window start and 0.45
at the given delay, and about ten windows dropped over eight kept symbols
(tag steps of 1, 2 and 3). The MER counts the estimate error and the noise
enhancement against the true channel.

.. list-table:: Mean MER with drops, ``TAP_CAP`` 0, floating point
   :header-rows: 1

   * - Channel
     - Without drops
     - Drop starts an epoch
     - Drop keeps the epoch
   * - Static, echo at 155 samples
     - 24.7 dB
     - 1.7 dB
     - 24.4 dB
   * - Static, echo at 205 samples, every other window dropped
     - 19.4 dB
     - 2.2 dB
     - 19.4 dB
   * - Echo at 155 samples, both paths fading at 10 Hz
     - 27.1 dB
     - 9.4 dB
     - 20.9 dB
   * - Echo at 155 samples, both paths fading at 100 Hz
     - 23.1 dB
     - 3.3 dB
     - 1.4 dB

On the tap path the grid search then finds both paths of the static channel
and the output reads as without drops (27.8 dB at 155 and 217 samples). At
100 Hz neither rule is usable, because pilots two to eight symbols apart no
longer describe the same channel.

A slip in the middle of such drops keeps the epoch, and its tag step counts
the lost or repeated symbol as one more missing tag. With every other window
dropped, the kept symbols after a lost symbol carry the two pilot phases that
those before it did not, so an epoch started at the slip would have no whole
grid while the drops last. In ``make test-py_drop_epoch`` at 205 samples, 12
of 18 outputs after such a slip read under 15 dB (down to 3.5 dB at
``TAP_CAP`` 0 and -1.8 dB on the tap path, where the float check takes the
own-pilot interpolation instead of the held list) when it starts an epoch,
and every one reads as without drops (19.2 and 27.8 dB) when it keeps it.

New epochs
~~~~~~~~~~

After a gap that moves the tag from ``n`` to ``n + 9`` or more, the symbols
``n - 2`` to ``n`` of the old epoch are still to be output while the symbol
after the gap starts a new one. Where the writer of an old symbol is in the
new epoch, it writes the old-epoch pilot that it replaces in the latest-pilot
RAM, rotated into its own timing, into the slot of the old symbol (the third
row of the table above). For example, with the new epoch starting at
``n + 9``, ``n + 11`` is stored before ``n`` is output and has the phase of
``n - 1``. It is the writer of ``n`` at those positions, so it writes the
pilot of ``n - 1`` into the slot of ``n`` before it takes that pilot's
place. A position without a stored
writer is read from the latest pilot, which is still the old-epoch pilot. An
old-epoch symbol therefore keeps a pilot of its own epoch at every position
where that epoch has one, however many tags are missing.

Data delay
----------

The data delay has three slots of 6,817 × 36 bits in one ``vb_ram_pool``, and
a write job on one slot and a read job on another can run at the same time.
Where both jobs reach the same bank, which is possible only near a slot
boundary, the read waits while the write uses that bank.
A write job (``i_start_write``, ``i_wr_slot``) stores the next ``K`` carriers of
the data port in carrier order. A read job (``i_start_read``, ``i_rd_slot``)
sends ``K`` carriers in carrier order, one per cycle while ``i_rd_ready`` is
high, through a four-entry credit-paced FIFO. Carriers that arrive outside a
write job are accepted and dropped, because ``vb_pilot`` sends its data stream
in the pilot step too. A read and a write job on one slot at the same time are
an error, caught by an assertion.

Ports
-----

.. list-table:: ``vb_tint`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - Clock, synchronous active-low reset
   * - ``i_start_store``, ``i_store_desc``
     - in
     - Start of a store job and the stored symbol's descriptor
   * - ``i_pilot_valid``, ``o_pilot_ready``, ``i_pilot``
     - in, out, in
     - Pilot stream from ``vb_pilot`` (``grid_pilot_t``)
   * - ``o_store_idle``
     - out
     - No pilot in the store pipeline
   * - ``o_init_busy``
     - out
     - Latest-pilot clear after reset in progress
   * - ``i_start_interp``, ``i_target_desc``, ``i_est_mode``
     - in
     - Start of the grid job, output symbol's descriptor, estimation mode
   * - ``i_cp_table``, ``i_cp_count``
     - in
     - Continual-pilot carriers (ascending, on the grid) and their count
   * - ``o_interp_busy``, ``o_interp_done``
     - out
     - Job status, busy from the cycle after start to done
   * - ``o_target_missing``
     - out
     - The last job's target was not in the store
   * - ``o_grid_valid``, ``i_grid_ready``, ``o_grid``
     - out, in, out
     - Grid stream to ``vb_fint`` (``grid_value_t``)
   * - ``i_mode``
     - in
     - 2K or 8K for the data jobs
   * - ``i_start_write``, ``i_wr_slot``, ``o_write_busy``, ``o_write_done``
     - in, in, out, out
     - Data write job
   * - ``i_data_valid``, ``o_data_ready``, ``i_data``
     - in, out, in
     - Data carriers from ``vb_pilot``
   * - ``i_start_read``, ``i_rd_slot``, ``o_read_busy``, ``o_read_done``
     - in, in, out, out
     - Data read job
   * - ``o_rd_valid``, ``i_rd_ready``, ``o_rd_data``
     - out, in, out
     - Data carriers to ``vb_eq``

No stream port is ready or valid while ``i_rst_n`` is low. A store job may not
start while ``o_init_busy`` is high or while an interpolation job runs, and an
interpolation job may not start during the clear. Both are asserted.

Numeric summary
---------------

.. list-table:: Rounding and saturation points
   :header-rows: 1

   * - Point
     - Definition
   * - Rotation of the older pilot into the newer window
     - ``vb_rotate``, round half up, saturation to ±131,071
   * - Time interpolation
     - ``(j × u + (4 - j) × v + 2) >>> 2``, no saturation needed
   * - Rotation of a grid value into the target window
     - ``vb_rotate``, round half up, saturation to ±131,071
   * - Data delay
     - none, values are stored unchanged

Verification
------------

``make test-tint`` runs ``dv/unit/tint``. ``gen.py`` writes pilot stores,
interpolation jobs and data jobs, with the expected results from
``tint_model.py``, a model written from this document. The testbench drives
them with random gaps on every input stream and random stalls on every output
stream and compares every grid value and data carrier in order.

The 8K sequence has a static channel with window moves of +3, -2 and +700
samples, the first three symbols after lock, one-dimensional jobs, a dropped
window with a Doppler channel, two windows dropped in a row, and epochs two
symbols long, so that three epochs meet in the store. The 2K sequence has a
reset in the middle of a store job, a new epoch with a window move, a
one-dimensional job, and a data job started in the first cycle after a reset,
which reads back a slot written before it. On a static channel it then misses
two and then three tags in a row, each time with a new epoch after the gap,
and after the 2K slip run it keeps one epoch through gaps of one to three tags and a stretch with every other window dropped, with
window moves. In both segments ``gen.py`` also requires every grid value of
every output symbol to be valid, because every epoch there carries all four
pilot phases before its first symbol is output. Every row of the two tables above is reached. On
the static segments ``gen.py`` also checks every valid model value against the
true channel in the target's window timing within 4 LSB, which tests the sign
of the rotation independently of the model. With the sign reversed that check
fails by thousands of LSB.

Two slip runs, one in each mode, drive the unit in the order of the job list
of ``vb_seq``: store symbol ``n``, interpolate ``n - 3`` and read its data
slot, then write ``n`` into that slot, with the slots used as a ring of three.
Their channel turns by 9 degrees every symbol, and the window moves now and
then. From the fourth symbol of the epoch on, the testbench compares every grid
value and every data carrier that leaves with the true channel of the output
symbol in its own window, and allows 8% of its magnitude plus 4 LSB. Linear
interpolation of the turning channel stays within 5%, while a value or a data
slot that belongs to the symbol before or after is 15.7% away. The check is
made on the RTL output, apart from the model, so it also catches a slip that
this document and the model would share. Four slips were planted by hand in
copies and each made the check fail at the first checked symbol: the
interpolation weights swapped in RTL and model alike, the window rotation into
the target reversed in RTL and model alike, the grid job asked for the symbol
after the output symbol, and the data read from the slot of the symbol after
it.

Seed 1 checks 131,307 grid values and 107,376 data carriers in about 573,000
cycles, 86,364 of them against the true channel, where the largest error is
0.61 of the allowance. Seeds 2 and 3 pass as well.

At the top level, ``make test-epoch_drop_2k`` and
``make test-epoch_drop_2k_g16_2b`` move ``WIN_CTRL.BACKOFF`` from 16 to 50
while locked and hold the output until two and then three windows are dropped
in a row (2K 1/32 and 1/16, one flat path at 30 dB SNR). The drops keep the
epoch, so these tests bridge the gaps within one epoch. At the top level the
old-epoch rules above now arise only after a gap of more than 8 windows in
the first symbols of tracking. Every output
symbol must be bit-exact against the model, reach 26 dB against the sent
points, and have every grid value valid.

The pilot store is not tested in the first cycle after reset, because no job
may start during the clear. Wrapping of the 4-bit epoch and the 16-bit tag is
not exercised.
