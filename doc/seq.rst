Symbol sequencer (vb_seq)
=========================

``vb_seq`` decides what every unit does and when. It grants sample-buffer
halves to FFT windows, runs the job list of each captured symbol on every
branch in lockstep, owns the client port of each branch's transform memory,
keeps the order of the three-slot data delay, copies the shadowed estimation
registers, measures occupancy and carries out enable, stop and lock-loss
flush. It does no arithmetic on samples or carriers.

The unit is built from these modules. Step names, tap-estimator operations
and the client indices are in ``vb_seq_pkg``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``vb_seq``
     - Step engine, start pulses and job parameters, enable, stop and flush
   * - ``vb_seq_jobs``
     - Jobs of the current step that are not done yet, and draining
   * - ``vb_seq_halves``
     - Grants, drops and capture order of the sample-buffer halves
   * - ``vb_seq_delay``
     - Slot ring of the data delay and the output descriptor
   * - ``vb_seq_shadow``
     - Copies of the shadowed fields and of the interpolation centre
   * - ``vb_seq_exp``
     - Estimate exponent of every branch
   * - ``vb_seq_occ``
     - Occupancy
   * - ``vb_seq_tm_mux``
     - Client port of one branch's transform memory

Windows and halves
------------------

``vb_loops`` asserts ``i_win_start`` with ``i_win_desc`` on the ``i_valid``
cycle of the first sample of a window. While the receiver runs normally (not
stopped, no stop or flush pending, no discarded job draining), the window gets
the lower free half in the same cycle if no capture is open and a half is
free. ``o_cap_start`` and ``o_cap_half`` are combinational from registered
state, so they line up with that sample. Otherwise the window is dropped whole
and ``o_drop`` pulses in the next cycle, even if a half frees up before the
window would have ended. A window that arrives while the receiver does not run
normally is ignored and is not a drop.

A half is owned from its grant until the transform of step 13 has read it
(``i_fft_done`` of that job on every branch), or until the measurement ack if
the loops do not keep the symbol. The capture is complete when every branch
has pulsed ``i_cap_done``. Captured halves enter the job list in grant order.

``vb_loops`` sees the drop as a jump in the raw window count of the next
measured symbol, and the kept symbols on both sides stay in one epoch.
``o_drop`` itself only feeds the counter and the interrupt.

``o_fft_mode`` gives the size of every transform job and, because ``vb_fft``
samples it with ``o_cap_start``, the length of every capture. While a symbol
is held in a half or a job runs, it is the mode of the symbols in the list
(taken from the head descriptor when a symbol starts). While no half is owned
and no job runs, it is ``i_win_desc.mode``. ``vb_loops`` keeps that field at
the receiver mode, which changes only at a detection, so the first window
after reset, a stop or a flush is captured at its own length.
A window granted with another mode than ``o_fft_mode`` is reported by an
assertion. Note that the mode of the last symbol in the list is not good
enough here, because it is random after reset and stale after a mode change,
and a 2K window captured at 8K length spans 3.2 symbol periods and drops the
three windows that start during it.

Job list
--------

A symbol runs the steps below one at a time. Each step starts its units with
one-cycle pulses on the branches in its mask, holds the job parameters until
the step ends, and ends when every started unit has pulsed done (the slowest
branch decides). The next step is issued two cycles after the last done, one
cycle to decide it and one to register the start pulses. A branch outside the
mask is simply not started, and a step with an empty mask ends at once.

.. list-table:: Job list of one symbol
   :header-rows: 1

   * - Step
     - Starts
     - Mask
     - Memory owner
   * - ``FFT_FIRST`` (1)
     - ``o_fft_start``, sample half, forward
     - all
     - none
   * - ``MEAS`` (2)
     - ``o_pilot_meas_start``
     - all
     - pilot
   * - ``MEAS_ACK`` (2)
     - ``o_meas_valid`` to the loops, waits for ``i_meas_ack``
     - none
     - none
   * - ``EXT_PILOT`` (2)
     - ``o_pilot_ext_start`` (``o_pilot_ext_data`` = 0), ``o_tint_store_start``
     - all
     - pilot
   * - ``INTERP`` (3)
     - ``o_tint_interp_start``, ``o_fint_start``
     - all
     - fint
   * - ``IFFT_GRID`` (4)
     - ``o_fft_start``, inverse
     - all
     - none
   * - ``SEARCH_GRID`` (5)
     - ``o_tapest_start``, ``TAP_OP_SEARCH_GRID``
     - all
     - tapest
   * - ``VALUES_GRID`` (6)
     - ``o_tapest_start``, ``TAP_OP_VALUES``
     - T1, two-dimensional
     - tapest
   * - ``VALUES_1D`` (6)
     - ``o_tapest_start``, ``TAP_OP_VALUES`` with ``o_tapest_values_1d`` (starts
       ``vb_tapest_pilot_ls``), ``o_tint_interp_start`` (one-dimensional grid
       job to the pilot job)
     - T1, one-dimensional or without a whole grid
     - tapest
   * - ``TRIAL_WRITE`` (6)
     - ``o_tapest_start``, ``TAP_OP_WRITE`` with ``o_tapest_trial``
     - all, trial
     - tapest
   * - ``TRIAL_FFT`` (6)
     - ``o_fft_start``, forward
     - all, trial
     - none
   * - ``TRIAL_EQ`` (6)
     - ``o_eq_start`` (``o_eq_final`` = 0, ``o_eq_trial`` = 1), ``o_tint_read_start``
     - all, trial
     - eq
   * - ``WRITE_GRID`` (7)
     - ``o_tapest_start``, ``TAP_OP_WRITE``
     - T1
     - tapest
   * - ``FFT_H1`` (7)
     - ``o_fft_start``, forward
     - T1
     - none
   * - ``REINTERP`` (7)
     - ``o_tint_interp_start``, ``o_fint_start``
     - not T1
     - fint
   * - ``EQ_FIRST`` (8)
     - ``o_eq_start`` (``o_eq_final`` = 0), ``o_tint_read_start``, ``o_dd_start``
     - all
     - eq and dd
   * - ``IFFT_DD`` (9)
     - ``o_fft_start``, inverse
     - all
     - none
   * - ``SEARCH_DD`` (10)
     - ``o_tapest_start``, ``TAP_OP_SEARCH_FULL``
     - all
     - tapest
   * - ``VALUES_DD`` (11)
     - ``o_tapest_start``, ``TAP_OP_VALUES``
     - T2
     - tapest
   * - ``WRITE_DD`` (11)
     - ``o_tapest_start``, ``TAP_OP_WRITE``
     - T1 or T2
     - tapest
   * - ``FFT_H2`` (11)
     - ``o_fft_start``, forward
     - T1 or T2
     - none
   * - ``REINTERP_DD`` (11)
     - ``o_tint_interp_start``, ``o_fint_start``
     - neither
     - fint
   * - ``EQ_OUT`` (12)
     - ``o_eq_start`` (``o_eq_final`` = 1), ``o_tint_read_start``
     - all
     - eq
   * - ``FFT_SECOND`` (13)
     - ``o_fft_start``, sample half, forward
     - all
     - none
   * - ``EXT_DATA`` (13)
     - ``o_pilot_ext_start`` (``o_pilot_ext_data`` = 1), ``o_tint_write_start``
     - all
     - pilot

The numbers in brackets are the steps of the architecture's symbol table.
``EXT_PILOT`` also waits until ``i_tint_store_idle`` is high on every branch,
so the pilot store holds the new pilots before an interpolation job reads it.

The list branches in four places:

* After ``MEAS_ACK`` the symbol ends if ``i_meas_keep`` is 0. Its half is
  released and nothing of it is stored. The loops use this for
  measurement-only symbols and for the symbol at a lock loss.
* After ``EXT_PILOT`` steps 3 to 12 run only if the data delay holds three
  symbols. Otherwise the list goes on with ``FFT_SECOND``, which is how the
  delay fills after acquisition, a flush or a stop.
* After ``INTERP`` steps 4 to 11 are skipped while the copied tap cap is 0.
  When the output symbol's grid is not whole, only ``VALUES_1D``,
  ``WRITE_GRID`` and ``FFT_H1`` run, on the branches that hold a tap list,
  and the list goes on with ``EQ_OUT`` (see below).
* After ``REINTERP`` steps 8 to 11 are skipped while the copied
  decision-directed enable is 0. With the tap cap at 0 they are skipped anyway.
* After ``VALUES_GRID`` or ``VALUES_1D`` the three trial steps run when
  ``i_alias_armed`` is high, T1 is set on every branch and the grid is whole.
  Otherwise the list goes on with ``WRITE_GRID``.

In one-dimensional mode with the copied tap cap above 0 and a whole grid,
``INTERP`` runs ``vb_tint`` and ``vb_fint`` on the two-dimensional third-carrier grid
(``o_grid_est_mode``), so that the grid search sees echoes beyond Tu/12 at
their own delay, and ``VALUES_1D`` takes the place of ``VALUES_GRID``. Its
``vb_tint`` job runs in one-dimensional mode and its grid stream goes to the
pilot job instead of ``vb_fint``. The step ends when both jobs are done, and
it leaves the list exponent alone, because the pilot job writes its values on
the grid CIR's scale. ``REINTERP`` and ``REINTERP_DD`` run in the copied mode,
so a one-dimensional symbol whose searches commit nothing keeps its own
one-dimensional estimate.

``vb_tapest`` is not started in ``VALUES_1D``, but the step still drives
``o_tapest_op`` with ``TAP_OP_VALUES``. ``vb_loops`` sees the same start pulses
and takes any start with ``TAP_OP_SEARCH_GRID`` as a new grid search, which
empties its list. The step is issued two cycles after the search's done and
the loops finish a list three cycles after it, so a stale op would drop every
list. The window would then never be placed from the taps, and both centres
would stay at their values for no list (``BACKOFF`` in 2K with a 1/8
guard). In ``float_2k_g8_highway_20_1d_taps_dd`` (``make long``) the grid
centre now follows the lists (73 to 250 samples) instead of staying at 16, and
the run reads 11.94 dB against the float model's 11.70 dB on the same
carriers over tags 7 to 19. The assertion ``ap_values_1d_not_search`` in
``vb_seq`` fails in the ``seq`` unit test when the op is left stale.

T1 and T2 are per-branch flags taken from ``i_tapest_taps[b]`` and
``i_tapest_fallback[b]`` at the done of ``SEARCH_GRID`` and ``SEARCH_DD``: 1
when the search committed at least one tap and did not fall back (see the tap
estimator chapter, section "Fallback to the interpolated estimate"). On a
symbol without a whole grid, T1 is instead taken when ``INTERP`` ends, 1 for a
branch that holds a tap list (see `Whole grids`_). A
``SEARCH_DD`` that falls back also clears T1, because its commits have
replaced the grid list. A branch whose grid search committed nothing skips the tap values, the
tap write and the transform, and instead runs the interpolation again, so that
it keeps ``H_interp`` as its estimate. A branch whose full-density search
committed nothing skips the value step. If its grid search had taps, the write
and transform rebuild ``H1`` from the tap list that ``vb_tapest`` still holds
(a search that commits nothing must leave the previous list in place).
Otherwise it runs the interpolation again. Either way no branch is left with
the transform of an empty tap vector.

Whole grids
~~~~~~~~~~~

The grid search needs the third-carrier grid of the output symbol with all
four pilot phases filled from its own epoch. The pilot store fills a
position only from symbols of the target's epoch (see the pilot-store
chapter). A phase is filled when a symbol of the epoch that carries it was
stored before the output symbol, or when one is stored at most three tags
after it, because a later writer further away passes only the earlier pilot
of the epoch on. So the grid is whole when these stored symbols of the
output symbol's epoch carry all four pilot phases between them:

* the output symbol and every symbol of its epoch stored before it,
* the symbols of its epoch stored after it whose tag is at most 3 above its
  own.

Without drops this is the old count of four consecutive symbols. Under drops
an epoch fills its phases over several kept symbols. For example, an epoch
that starts at tag 20 (phase 0) with tags 22, 25 and 27 kept after it gives
phases 0, 2, 1 and 3. Tag 20 has no whole grid, because 27 is seven tags
away, while 22, 25 and 27 and every later symbol of the epoch have one. The
phases that no such symbol carries are sent invalid, and
``vb_fint`` fills them by holding the last valid point. A symbol alone in its
epoch then has only its own pilots, its grid response repeats every 12
carriers, and the impulse response shows every path again at multiples of
N/12. A grid search would commit those images, and the loops would put the
earliest of them at ``MARGIN`` and move the window off the channel.

We therefore run the grid search only on a whole grid. The held tap list of
the last search still describes the channel on the other symbols, until the
loops empty it (restart, stop, tap cap of 0). Only the tap values have to
follow the symbol, and its own pilots give them. So an output symbol on the
tap path without a whole grid runs these steps:

* ``INTERP`` on every branch, in one-dimensional mode around the unclamped
  centre, whatever the copied mode,
* ``VALUES_1D`` on the branches whose ``vb_tapest`` holds a list
  (``i_tapest_count[b]`` above 0 when ``INTERP`` ends) that did not come
  from a search that fell back, which takes the values of the held taps from
  the symbol's own pilots,
* ``WRITE_GRID`` and ``FFT_H1`` on the same branches,
* ``EQ_OUT``.

A branch without a list keeps the own-pilot interpolation of ``INTERP``, and
when no branch holds one the list goes from ``INTERP`` straight to
``EQ_OUT``. A search that falls back leaves its commits in the held list, but
it has judged them worse than the interpolated estimate, so ``vb_seq`` keeps a
flag per branch, taken at the done of every search that commits a tap, and
such a list is not used until a search commits again.

The grid job of ``VALUES_1D`` always runs in one-dimensional mode here, and ``o_values_sweeps`` asks ``vb_tapest_pilot_ls`` for 12 sweeps,
the most it runs, instead of ``DD_CTRL.SWEEPS``. No search runs on such a
symbol, so the time is there. The held delays are shown to the pilot job and
written into the vector in the window of the output symbol (see the tap
estimator chapter, section "Held list"), and the values are written on the
scale of the list, so the estimate exponent follows the rules below
unchanged.

Two taps close to N/12 apart (170.67 samples in 2K, 682.67 in 8K) look alike
on the scattered pilots, which lie 12 carriers apart. The pilot job forms no
matrix, so nothing becomes singular, but only the continual pilots and the
fraction of a sample by which whole delays miss N/12 tell the two taps
apart. The sweeps then converge slowly, and after one sweep a good part of
one tap can still sit on the other, which is why such a symbol takes every
sweep.

Neither the alias trial nor the decision-directed pass runs on such a
symbol. The trial judges the list of a search of the same symbol, and there
is none. The full-density search would replace the held list with taps found
on this symbol alone at its first commit, and with ``SEARCH_WIN`` narrower
than the channel it would drop the paths outside its span, because it keeps
grid taps only from a grid search of the same symbol. The symbols after it
without a whole grid would then lose those paths as well.

A channel whose paths all lie close to the centre is held by the own-pilot
interpolation as well, and there it can read better than the tap estimate,
which is only as good as on the whole grids around it. We do not choose
between the two and always take the held list. The own-pilot interpolation
holds a path well only within N/64 of its centre (see the frequency
interpolator chapter, section "Choosing the centre"), and the two paths of
``far_echo_drop_155_2k``, which the centre rule puts about 77 samples either
side of the centre, are not held by it.

The loops see no grid search, so their list, the window target and both
centres stay as the last searched symbol left them, and ``vb_tapest`` keeps
its held list, with the values of the last symbol that took them. The copied
tap cap itself is not changed, because the loops empty their list while it
is 0. With a copied tap cap of 0 the job list does not look at the grid, and
a symbol whose grid is not whole is interpolated from the filled grid in the
copied mode.

``vb_seq`` builds this from the descriptors of the stored symbols. It keeps
a 4-bit mask of the pilot phases that the current epoch has stored so far,
restarted by the first stored symbol of a new epoch, and for each of the four
newest stored symbols its tag, its pilot phase, a copy of the mask after it
was stored, and a link bit that is set when it has the epoch of the symbol
stored before it. All of them shift when ``EXT_PILOT`` ends and are cleared
at reset and at every discard. When ``INTERP`` is decided the output symbol is
the oldest of the four, and the grid is whole when its mask copy, together
with the phases of the newer symbols linked to it whose tag is at most 3
above its own, holds all four phases. An assertion checks that the oldest
entry is the output symbol. With every other window dropped in a long epoch
every kept symbol has a whole grid, and a new epoch under such drops has its
first whole grid once its mask is full.

Alias trial
~~~~~~~~~~~

The trial equalizes the output symbol with a second tap vector, in which the
tap estimators move the latest taps of the list back by the grid span (the
loops chapter gives the rule and ``i_alias_from``). ``TRIAL_WRITE`` writes that
vector, ``TRIAL_FFT`` transforms it, and ``TRIAL_EQ`` equalizes the output
symbol with it in a trial pass of ``vb_eq``, which sends no carriers. At the
end of ``TRIAL_EQ`` we keep the equalizer's decision error ``i_eq_dec_err`` as
the trial error. The list then goes on with ``WRITE_GRID`` and ``FFT_H1``,
which rebuild the estimate from the list as found, because the trial
transform used both transform-memory sets. The output symbol is therefore
equalized and sent with the list as found, whatever the trial shows.

The first equalization of that estimate gives the other error: ``EQ_FIRST``
when the copied decision-directed enable is 1, otherwise ``EQ_OUT``. When
that step ends, ``o_alias_done`` pulses for one cycle with
``o_alias_wins`` = 1 if the trial error is strictly smaller than the error of
the step just ended, so a tie keeps the list. A discard drops a pending trial
without a result.

``VALUES_GRID`` and ``VALUES_1D`` do not end while ``i_alias_pending`` is
high, so that the loops have checked the list before the choice above is
made. In one-dimensional mode the trial write takes the values that the
pilot job of ``VALUES_1D`` left in the held list, and the steps are the same.

.. list-table:: Length of the trial steps, from the job lengths of the unit tests
   :header-rows: 1

   * - Step
     - 8K cycles
     - 2K cycles
     - Job length measured by
   * - ``TRIAL_WRITE``
     - 2,057
     - 521
     - ``make test-tapest`` (2,055 and 519)
   * - ``TRIAL_FFT``
     - 14,438
     - 3,160
     - ``make test-fft`` (14,436 and 3,158)
   * - ``TRIAL_EQ``
     - 6,858
     - 1,746
     - ``make test-eq`` (first pass 6,856, trial pass 1,744)
   * - Total
     - 23,353
     - 5,427
     -

Each step adds the two cycles between a done and the next start. In 8K the
total is 5.2% of the 1/32 symbol period at 10 Msps, so the two-dimensional
peak of ``occupancy_8k`` would rise from 59.2% to about 64.4% on a symbol
that takes the trial. That test does not take it, because its 32 paths lie
within 256 samples, and the sum is worked out, not measured. In
one-dimensional mode the same 23,353 cycles would raise the peak of
``occupancy_8k_1d`` from 76.6% to about 81.8%, also worked out and not
measured.

Transform-memory sets
~~~~~~~~~~~~~~~~~~~~~

For each branch ``vb_seq`` keeps the set that holds the current contents
(``o_tm_rd_set``, also ``o_fft_src_set``). ``o_tm_wr_set`` is the other set. A
transform job sets it to the job's ``o_result_set`` at its done. A step that
writes a new estimate (``INTERP``, ``REINTERP``, ``REINTERP_DD``, ``TRIAL_WRITE``,
``WRITE_GRID``, ``WRITE_DD`` and the ``vb_dd`` part of ``EQ_FIRST``) writes the other set and
flips it for the branches in its mask when the step ends. ``vb_eq`` reads
``o_tm_rd_set`` as its ``i_h_set``.

Estimate exponent
~~~~~~~~~~~~~~~~~

``o_est_exp[b]`` is the exponent ``E`` of the estimate that branch ``b`` holds,
by the rule of the interface specification's estimate-scale section, and
``vb_eq`` reads it as its ``i_est_exp``. ``vb_seq_exp`` keeps three values per
branch, all 0 after reset:

* the CIR exponent, taken from ``i_fft_exp[b]`` at the done of an
  ``IFFT_GRID`` or ``IFFT_DD`` transform,
* the list exponent, which takes the CIR exponent plus one at the done of a
  ``SEARCH_GRID`` or ``SEARCH_DD`` job that committed at least one tap,
  because tap values are held at half the CIR scale (a search that commits
  nothing leaves the list and its exponent alone),
* the estimate exponent, set to the list exponent plus ``i_fft_exp[b]``
  minus log2 N at the done of a ``TRIAL_FFT``, ``FFT_H1`` or ``FFT_H2`` transform, and to 0
  when an ``INTERP``, ``REINTERP`` or ``REINTERP_DD`` step ends for the branch.

A done that arrives while a discarded job drains belongs to no step and is
ignored. For example, in 2K a grid inverse transform with exponent 8 and a
tap-vector transform with exponent 0 give ``E = 8 + 1 + 0 - 11 = -2``.

Client port ownership
---------------------

Each branch's transform memory has one client port. ``vb_seq`` registers the
owner of each step at issue and clears it when the step ends, and
``vb_seq_tm_mux`` forwards the owner's request in the same cycle (AND-OR
select of the owners, so the valid bit of a non-owner never passes). Each
request enters the select only with its own valid bit, because in
``EQ_FIRST`` two owners share the port and the idle one may leave its set,
group and write bit standing, which would otherwise turn a read of ``vb_eq``
into a write or move a write of ``vb_dd`` to another group. A client
therefore sees its read data exactly ``TM_RD_LAT`` cycles after its request.
The mux remembers which client made each forwarded read for ``TM_RD_LAT``
cycles and raises the response valid of that client only, so a client sees
responses to its own reads and nothing else. Read data goes to every client
unchanged. Frequency interpolation only writes and gets no response port. In
``EQ_FIRST`` both ``vb_eq`` and ``vb_dd`` own the port. They must not request
in the same cycle. Assertions catch a request outside the owner's step, two
requests in one cycle, and a response without a forwarded read.

Data delay and output order
---------------------------

The delay has three slots used as a ring. ``o_tint_rd_slot`` is the head,
the oldest stored symbol. ``o_tint_wr_slot`` is head plus count, modulo 3,
the slot that ``EXT_DATA`` fills. ``EQ_OUT`` always outputs the head, so the
output symbol is the oldest symbol in the delay. In steady state that is the
symbol captured three windows earlier. After a drop it is still the oldest
captured one, which keeps every captured symbol leaving exactly once. The head
moves on when ``EQ_OUT`` ends and ``o_out_symbol`` pulses. ``o_out_desc``
is copied from the head slot when ``EXT_PILOT`` of the current symbol ends.

Descriptors come from ``vb_loops`` twice. The window descriptor is stored with
the half at the grant, and ``i_meas_desc`` replaces it at a keeping ack,
before anything of the symbol is extracted. That is where the loops correct
the tag and pilot phase after a slip, set the epoch and fill in the frame fields. An
assertion checks that successive output tags rise by 1 to 32,768.

Shadow registers
----------------

When ``EXT_PILOT`` ends and an output symbol is due, ``vb_seq`` copies
estimation mode, decision-directed enable, constellation, tap cap, iteration
cap, search window, both thresholds and ``DD_CTRL`` from its inputs, if the
head descriptor has ``frame_sync`` clear or ``sym_in_frame`` equal to 0. The
copies are on the ``o_`` outputs from the next cycle until the next copy and
decide the branches of that symbol's list. ``o_dd_active`` is the copied enable
and a non-zero copied tap cap. After reset the copies are 2D, pass off, QPSK
and all caps and thresholds 0, until the first output symbol copies them.

The two interpolation centres from the loops (the grid centre ``i_tau_c``
and the unclamped centre ``i_tau_c_1d``) are copied at the same point for
every output symbol, whatever the frame fields say. They follow the channel
and the window rather than a register, and the loops hand them out in the
timing of the next interpolated symbol, so a copy held until the next frame
start would describe the wrong window. Each job then takes one of them on
``o_fint_tau_c``, set when its step is issued. An interpolation that becomes
the estimate takes the unclamped centre in both modes: ``INTERP`` while the
copied tap cap is 0 or the grid is not whole (it is then one-dimensional, see
`Whole grids`_), and ``REINTERP`` and ``REINTERP_DD`` always. Every other job
takes the grid centre, which is the ``INTERP`` of the third-carrier grid for
the search, the searches and the tap values. Both copies are 0 after reset.
The copy of the unclamped centre is also on ``o_tau_c_1d``, from the cycle
after the copy. The tap estimators take it at the start of each search, to
tell whether the interpolation of a fallback could hold the search's taps (see
the tap estimator chapter, section "Taps beyond the own-pilot reach").

Enable, stop and flush
----------------------

``o_stopped`` is high during and after reset. ``i_enable`` high while stopped
starts the receiver, and ``o_stopped`` falls in the next cycle.

``i_enable`` low while running, or an ``i_flush`` pulse from the loops, asks
for a discard. The request is registered, and in the next cycle no window is
granted any more and an open capture is abandoned with ``o_cap_abort``. The
discard itself happens in that cycle too, unless ``EQ_OUT`` is running, in
which case that symbol finishes first and the discard follows in the cycle
after its done. The discard cancels a step that was about to be issued, frees
both halves, empties the delay and the capture order and drops the pending
measurement ack. After a stop ``o_stopped`` rises in the next cycle, so with no
symbol on the output the receiver reports stopped three cycles after
``i_enable`` falls, whatever the samples do. After a flush the receiver goes
on. The request is latched, so ``i_enable`` returning high before the discard
still stops the receiver once, and it starts again in the next cycle.

The units' job contracts have no abort, so a job that was already started
keeps running. ``vb_seq`` keeps its pending flags and its client-port owner
until its done arrives and drops the result. While such a job drains, no
window is granted (windows are ignored, not dropped) and no step starts, so a
half cannot be captured while a discarded transform still reads it. In 8K the
longest job, the full-density search, drains for about 106,000 cycles. Tables
written by firmware while a job drains can only corrupt that discarded job.

An ack that arrives after a discard, when no ``MEAS_ACK`` step waits, is
ignored.

Occupancy
---------

Occupancy is counted in cycles from the cycle in which ``o_fft_start`` of
``FFT_FIRST`` is high to the cycle of the last done of ``EXT_DATA``, both
inclusive. It is measured only for symbols that run the whole list.
``o_occ_last`` shows the last value from the cycle after that done, and
``o_occ_peak`` the largest since reset or since ``i_occ_clear``. Both saturate
at 2^24 - 1. ``i_occ_clear`` clears the peak in the next cycle. If a symbol
ends in the same cycle, the peak takes its value.

The top-level tests ``occupancy_8k`` and ``occupancy_8k_1d`` measure the
requirement at 8K, 1/32 guard and 10 Msps, where 85% of the symbol period is
382,736 cycles (a peak of 382,737 would exceed it). They run 32 paths with
``TAP_CAP`` 32, ``ITER_CAP`` 48, the LSE stop off, a low start threshold and
the decision-directed pass, so every search runs to a cap, and the
one-dimensional run takes 12 sweeps. They take about 300 s of CPU time each
and run under ``make long``.

.. list-table:: Peak occupancy at seed 1
   :header-rows: 1

   * - Test
     - ``OCC_PEAK``
     - Share of the symbol period
   * - ``occupancy_8k`` (two-dimensional)
     - 266,528 cycles
     - 59.2%
   * - ``occupancy_8k_1d`` (one-dimensional, 12 sweeps)
     - 344,872 cycles
     - 76.6%

No window was dropped in either run. The one-dimensional list is longer by the
``VALUES_1D`` step, which takes ``25 + S·T·(ceil(M/4) + 18) + T`` cycles after
its 2,273-cycle grid job (see the tap-estimator chapter).

Ports
-----

.. list-table:: ``vb_seq`` ports (``[b]`` is one bit or field per branch)
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_enable``, ``o_stopped``, ``i_flush``
     - in, out, in
     - Enable level, stopped status, lock-loss flush pulse
   * - ``i_est_mode`` ... ``i_dd_ctrl``
     - in
     - Shadowed fields as written (``EST_CTRL``, thresholds, ``DD_CTRL``, mode bits)
   * - ``o_est_mode`` ... ``o_dd_ctrl``, ``o_dd_active``
     - out
     - Copied fields
   * - ``i_win_start``, ``i_win_desc``
     - in
     - Window start on its first sample, window descriptor
   * - ``o_cap_start``, ``o_cap_half``, ``o_cap_abort``, ``i_cap_done[b]``
     - out, out, out, in
     - Capture control of every ``vb_fft``
   * - ``o_drop``
     - out
     - One-cycle pulse per dropped window
   * - ``o_meas_valid``, ``o_meas_desc``
     - out
     - Measurement finished on every branch, descriptor of the symbol
   * - ``i_meas_ack``, ``i_meas_keep``, ``i_meas_desc``
     - in
     - Loops decision and final descriptor
   * - ``i_tau_c``, ``i_tau_c_1d``, ``o_fint_tau_c``
     - in, in, out
     - Grid and unclamped interpolation centres, copied for every output symbol, and the centre of the running job
   * - ``o_tau_c_1d``
     - out
     - Copy of the unclamped centre, to the tap estimators
   * - ``o_fft_start[b]``, ``o_fft_inverse``, ``o_fft_mode``, ``o_fft_src_sample``, ``o_fft_src_half``, ``o_fft_src_set[b]``
     - out
     - Transform job
   * - ``i_fft_done[b]``, ``i_fft_result_set[b]``
     - in
     - Transform done and result set
   * - ``i_pilot_tm_req[b]`` ... ``i_eq_tm_req[b]``, ``o_fft_tm_req[b]``
     - in, out
     - Client requests of the five clients, request to ``vb_fft``
   * - ``i_fft_tm_rsp[b]``, ``o_pilot_tm_rsp[b]``, ``o_tapest_tm_rsp[b]``, ``o_dd_tm_rsp[b]``, ``o_eq_tm_rsp[b]``
     - in, out
     - Response of ``vb_fft``, and the same response with its valid routed to the reading client
   * - ``o_tm_rd_set[b]``, ``o_tm_wr_set[b]``
     - out
     - Set to read and set to write for the client jobs
   * - ``i_fft_exp[b]``, ``o_est_exp[b]``
     - in, out
     - Block exponent of each transform, valid at its done, and the estimate
       exponent of the branch
   * - ``o_pilot_meas_start[b]``, ``i_pilot_meas_done[b]``
     - out, in
     - Measurement job
   * - ``o_pilot_ext_start[b]``, ``o_pilot_ext_data``, ``i_pilot_ext_done[b]``
     - out, out, in
     - Extraction job, 1 for the data pass of step 13
   * - ``o_tint_store_start[b]``, ``i_tint_store_idle[b]``
     - out, in
     - Pilot store job and store pipeline idle
   * - ``o_tint_interp_start[b]``, ``i_tint_interp_done[b]``
     - out, in
     - Grid job for the output symbol
   * - ``o_tint_write_start[b]``, ``i_tint_write_done[b]``, ``o_tint_wr_slot``
     - out, in, out
     - Data write job and its slot
   * - ``o_tint_read_start[b]``, ``i_tint_read_done[b]``, ``o_tint_rd_slot``
     - out, in, out
     - Data read job and its slot
   * - ``o_fint_start[b]``, ``i_fint_done[b]``
     - out, in
     - Frequency interpolation job
   * - ``o_tapest_start[b]``, ``o_tapest_op``, ``i_tapest_done[b]``, ``i_tapest_taps[b]``
     - out, out, in, in
     - Tap-estimator job, operation, done and committed tap count
   * - ``i_tapest_count[b]``
     - in
     - Entries of the held tap list (``o_tap_count`` of ``vb_tapest``)
   * - ``o_tapest_values_1d``, ``o_values_sweeps``
     - out
     - The tap job of the step is ``vb_tapest_pilot_ls``, and its sweep count
   * - ``o_dd_start[b]``, ``i_dd_done[b]``
     - out, in
     - Decision-directed job
   * - ``o_eq_start``, ``o_eq_final``, ``o_eq_trial``, ``i_eq_done``
     - out, out, out, in
     - Equalizer job, 1 for the output pass, 1 for the trial pass
   * - ``i_eq_dec_err``
     - in
     - Decision error of the last equalizer job (40 bits), valid at its done
   * - ``o_tapest_trial``
     - out
     - The tap-estimator write is the trial vector
   * - ``i_alias_pending``, ``i_alias_armed``
     - in
     - Loops still checking a list, list armed for an alias trial
   * - ``o_alias_done``, ``o_alias_wins``
     - out
     - Trial result pulse, and the trial error was smaller
   * - ``o_cur_desc``, ``o_out_desc``, ``o_out_symbol``
     - out
     - Descriptor of the symbol in the list, of the output symbol, output done
   * - ``i_occ_clear``, ``o_occ_last``, ``o_occ_peak``
     - in, out, out
     - Occupancy

Every start pulse is registered. Job parameters are registers that change only
when a step is issued, so they are stable from the start to the done.
``o_tint_wr_slot`` and ``o_tint_rd_slot`` change only when ``EQ_OUT`` or
``EXT_DATA`` ends.

Verification
------------

``make test-seq`` runs ``dv/unit/seq`` with two branches. Every unit is a
behavioural model that answers each start with done after a random latency,
and the clients drive random requests while their job runs. A window source
and a capture model per branch stand in for the loops and the FFT, and a loops
model acknowledges each measurement, discards some symbols, moves the tag
forward by 1 to 3 now and then, and sets frame fields in the second half of
the run. An independent model in the testbench, written from this document,
predicts every grant, drop, ignored window, released half, step, mask,
transform source set, data slot, output descriptor, shadow copy and occupancy
value, the centre of every interpolation, search and tap-value job, and the
estimate exponent of every branch at every equalizer start
(the transform model reports a random exponent from -14 to 20 with each done),
and the testbench compares the requests at each ``vb_fft`` port with
the owner's request of the same cycle. An idle client drives random set,
group, write bit and data beside its low valid bit. A memory model answers every forwarded
read ``TM_RD_LAT`` cycles later, and each client's response valid must equal
its own read of ``TM_RD_LAT`` cycles before. The capture model takes its
length from ``o_fft_mode`` at the grant (a quarter of it in 2K), and every
grant must carry the window's mode and every transform the mode of its symbol.
The run covers about 480 output symbols and 40 to 100 drops, a flush in
mid-symbol, both centres changed after every output symbol (about 150 copies
change them in mid-frame while frame fields are set, and 130 one-dimensional
and 135 two-dimensional interpolations take the unclamped centre), a flush during a 3,000-cycle tap job with windows arriving while
it drains, a stop with a symbol on the output, a stop with the signal gone and
a window open (stopped within four cycles, one capture abort), a stop during a
2,000-cycle tap job (stopped within four cycles, no step started until it
drains), a stop and restart with 2K windows and back to 8K, a reset in
mid-symbol, and ``i_enable`` set in the first cycle after reset. It runs in
a few seconds after a build of about a minute. CI uses seed 1, and seeds 2 to
13 were also run and pass.

Fourteen one-line faults were put into a copy of the RTL by hand. Twelve made
the test fail (grant half, step order, writer mask, shadow condition, capture
state, occupancy, slot head, store wait, write start, discard during an
output, grant while draining, owner released at the discard), and two
survive. Reading the output descriptor from the write slot instead of the
head is equivalent, because the two slots are the same whenever an output is
due. A mux that ignores the owner passes the same requests in this test,
because the client models never request outside their own step. A client that
does is reported by an assertion, which is not exercised here either.

The loops model of the testbench also arms about half of the grid searches
for an alias trial and holds its pending flag for 1 to 120 cycles after the
search starts, and the equalizer model reports a decision error from 0 to 3
with every done, so that ties and both outcomes are common. The independent
model predicts the trial steps, their masks and estimate exponents, and the
result of every trial, which must match ``o_alias_done`` and ``o_alias_wins``
in order, after ``VALUES_GRID`` and after ``VALUES_1D`` alike. At seed 1 the
run took 90 trials, 24 of them in one-dimensional mode, 37 of which moved
the list, and values steps were held by the pending flag for 7,328 cycles in
all (1,953 in one-dimensional mode). The test fails unless both modes take a
trial and both values steps are held. A fault planted in a copy that lets
``VALUES_GRID`` end while the flag is high made it fail.

The loops model gives every kept symbol an epoch, a new one at the first
kept symbol after a discard, at a slip and after more than 8 tags, while
shorter drops and measurement-only symbols keep it. The loops no longer start
an epoch at a slip, but the sequencer takes epochs as given, so these patterns
include every one that the loops make. The independent model decides from the
tags and epochs of the stored symbols whether the grid of each output symbol
is whole, and predicts the steps, grid mode and centre of the list from it.
At seed 1, 422 output symbols on the tap path had a whole grid and 20 did
not, and the test fails unless both occur. It also fails unless some grids
are whole across dropped windows (49 at seed 1) and some are not whole
although four stored symbols in a row share the epoch (8). Seeds 2 to 13
pass with 9 to 39 symbols without a whole grid. On the sequencer with the
earlier rule (four stored symbols in a row) the test fails at cycle 16,465,
where the grid jobs of an output symbol without a whole grid run in
two-dimensional mode.

The tap models also drive a held-list count per branch, drawn again at every
extraction start (0 for a third of the draws), and a fallback flag with one
search in six that commits taps. The independent model applies the T1 and T2
rules of the fallback, and takes T1 from the held count and the last
fallback when ``INTERP`` of a symbol without a whole grid ends. It predicts
the own-pilot values, write and transform steps with their masks, the
estimate exponent at ``EQ_OUT``, the one-dimensional grid mode and the 12
sweeps of that values step, and that no trial follows it. The test fails
unless some symbols without a whole grid take a held list and some do not,
unless, with two branches, some take it on one branch only, and unless a
search falls back. At seed 1, 17 of the 20 symbols without a whole grid took
a held list, 12 of them on one branch only, and 142 searches fell back.
Seeds 2 to 13 pass with 8 to 34 such symbols.

Seven faults were planted in copies of ``vb_seq`` for this rule (deliberate
test bugs, not in the tree): a held list taken after a fallback, a trial
after the own-pilot values, ``REINTERP`` after ``FFT_H1``, the copied sweep
count, the copied mode for the values grid job, T1 on every branch, and no
held-list steps at all. Each made the test fail.

Two further faults were planted in a copy for the centres: the centres copied
only with the shadowed fields, and every job given the grid centre. Each made
the test fail.

``make formal`` proves on ``formal/out_once`` the promises that the
equalizer's output-order proof takes from the sequencer. Every input of
``vb_seq`` is free there (windows, so that some are dropped, unit dones,
measurement decisions, stops and flushes), and the equalizer is modelled only
by its busy span, so that its done comes once per start. The harness numbers
the symbols as they enter the data delay. The properties are:

.. list-table::
   :header-rows: 1

   * - Property
     - Result
   * - The equalizer is never started while it is busy
     - Proved, unbounded
   * - A final pass starts only on the oldest symbol of the delay that has not
       been sent, after its descriptor was copied to ``o_out_desc``
     - Proved, unbounded
   * - No second final pass starts before that symbol has left the delay,
       and a symbol leaves only after its final pass started
     - Proved, unbounded
   * - ``o_out_desc`` stays unchanged from a final start until its done
     - Proved, unbounded

The engine is abc pdr. In ``make formal`` the proof took 40 s of wall time
and 22 s of process time on the shared 8-core machine at a load of about 25. That the delay slot read for a
symbol holds the descriptor written for it is left to this unit test, which
predicts every output descriptor. The same properties are concurrent
assertions at the end of ``vb_seq`` (``ap_eq_start_idle``,
``ap_final_oldest``, ``ap_final_once``, ``ap_out_after_final`` and
``ap_out_desc_held``) and pass in this test. A copy of ``vb_seq`` that runs
``EQ_OUT`` a second time (a deliberate test bug) makes ``ap_final_oldest``
fail here. The proof was not run on that copy, because its trace would be
about a hundred cycles long.

Not covered here: the timing of the real units and the occupancy target,
which needs the real units at 8K and is measured by the top-level test. The
``vb_eq`` and ``vb_dd`` interleaving on one client port in ``EQ_FIRST`` is
only modelled here (the models alternate cycles) and is run for real by the
top-level tests ``dd_echo_2k`` and ``dd_no_tap_2k``.
