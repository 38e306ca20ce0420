Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and
reported the faults they could show. A second reading of the plan added the
cases marked R2. The cases marked R3 were found while the main path was
brought up at the top level, and by a second review, of the tap-estimator and
decision-directed chapters, by a reviewer who had only the requirements, the
plan and those chapters. The cases marked R4 were found when the tap
estimator, the decision-directed pass and window placement were brought up
at the top level, and by a review of the changed job list, memories, centre
rule and estimate scale by a reviewer who had only the requirements and the
plan. The cases marked R5-1 to R5-10 were found by a review of the alias trial,
again by a reviewer who had only the requirements and the plan, and R5-11
to R5-13 while the trial, the rise timing and the one-dimensional tap path
were brought up at the top level. The cases marked R6 were found while
restarts, lock against the input level and mode detection were worked on:
R6-R by probing restarts, R6-V by the restart and level tests, R6-M and R6-L
while the mode check and the lock ratio were built, R6-C by the occupancy and
float runs, and R6-S when the full one-branch build was synthesized and its
netlist was run from unknown state. R6-L5 to R6-L7 and the severity of R6-M2
come from a review of the lock ratio and the mode check by a reviewer who had
only the requirements, the plan and the changed chapters. The cases marked R7
were found while lock, noise, fallback, highway and placement work went on
and by reviews of the lock vote, the fallback and the placement search. The
cases marked R8 were found in the following landing: R8-A, R8-R, R8-S, R8-C
and R8-V by the alias, restart, synthesis, closure and verification work,
R8-M, R8-P, R8-H and R8-T on branches that were not merged, and R8-W by a
reviewer who had only the requirements, the plan and the chapters those
branches rewrote. The cases marked R9-D and R9-P were found by verification
at the ports of the block against the requirements and the interface
specification, R9-S by a check of the sign-off setup, and R9-W by a reviewer
who had only the requirements, the plan and the chapters that the R9 fixes
rewrote. The cases marked R10-D and R10-S are the remaining port-level
defects and sign-off misses of that verification, and R10-W were found by
two reviewers who had only the requirements, the plan and the chapters that
the R10 fixes rewrote. The cases marked R11-D are port-level defects that
those fixes left (dropped windows behind a far echo, false slips behind a
strong echo at N/12 at 10 dB SNR, and a step of the channel delay), and R11-W
were found by a reviewer who had only the requirements, the plan and the
chapters that the R11 fixes rewrote. The cases marked R12-D are what port-level
verification found next to the R11 fixes, and R12-W were found by a reviewer
who had only the requirements, the plan and the chapters that the R12 fixes
rewrote. Each row gives the failing case, its severity, the fix that
is now in the design or the specification, and the test or run that covers
it. A row whose covering test does not exist yet says so, and the case is in
the known-issues list of the README. A fix that reads "None yet" is open.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Output backpressure holds the output step past the start of window
       n+2 while both sample-buffer halves are owned. Capture overwrites
       symbol n before its second transform, or n+2 is processed from a
       partial window, and n leaves corrupted with no flag.
     - Serious
     - A half is granted when its window starts and held until the second
       transform of that symbol has read it. A window that finds no free half
       at its start is dropped whole.
     - ``seq`` unit test (grants and drops) and the top-level test
       ``backpressure_drop``, which fails for now (see the README's known
       issues).
   * - 2
     - With window n+2 dropped, outputting "the symbol captured three windows
       earlier" skips n-1, and the tags jump at the wrong place.
     - Serious
     - The output symbol is the oldest symbol in the data delay.
     - ``seq`` unit test (exactly-once order) and the top-level test
       ``backpressure_drop``.
   * - 3
     - A rejected tap candidate is picked again by every later scan until the
       iteration cap, so weaker taps are never found and the budget reaches
       93% of the symbol period.
     - Serious
     - Committed and rejected delays are skipped by the scan. The budget is
       taken at the iteration cap, and the registers limit the cap to 48.
     - ``tapest`` unit test (four rejections in one case, and a rejection
       forced by a path just outside the window) and the pick-again
       assertion of ``vb_tapest``. ``occupancy_8k`` and ``occupancy_8k_1d``
       (``make long``) run at the largest caps with the LSE stop off.
   * - 4
     - A one-sample window move adds a ramp of ±2.6 rad across the band. It
       was read as a 118 ppm sampling offset and corrected twice, so three
       output symbols were wrong after every move.
     - Serious
     - Stored values keep their own window timing and only the pilot store
       rotates pilots into the target timing. The measurement pass subtracts
       the known ramp. Tap delays are read against the tap list's own window
       offset.
     - ``tint`` unit test (rotation by window offset), ``pilot`` unit test
       (ramp removal), and ``tap_window_move_2k``, in which the move that the
       first tap list causes reaches the later lists and the search centre
       exactly once, every output matching the model.
   * - 5
     - In 8K with a 1/4 guard, an echo 1,500 samples late aliases on the
       third-carrier grid to a 1,231-sample pre-echo, and the window is moved
       out of the guard.
     - Serious
     - Frequency interpolation is centred on a delay chosen by the loops, each
       search covers only the span its input density represents, and the
       window is placed only from taps inside that span.
     - ``place_late_echo_8k`` (``make long``): the echo is found at its own
       delay, the window stays, 18.45 dB lowest after the snapshot at seed 1.
   * - 6
     - In one-dimensional mode a 0 dB echo at 1,000 samples aliases on the
       twelve-carrier grid, most first decisions are wrong, and the
       decision-directed pass reproduces the wrong estimate.
     - Serious
     - Tap delays come from the third-carrier grid response and tap values
       from single-tap LS on the output symbol's own pilots with the other
       taps removed.
     - ``pilot_ls`` unit test (a 0 dB echo 1,000 samples late at 8K valued
       within 0.002 of the true taps, and taps at its alias on either side)
       and the top-level test ``echo_1d_2k`` (a -3 dB echo beyond the
       twelve-carrier grid at 2K, held at its own delay in the snapshot,
       every output at the MER bound). Neither runs the decision-directed
       pass.
   * - 7
     - Frame sync arrives 17 to 85 symbols after TPS demodulation starts, and
       re-aligning the frame index at that moment breaks consecutive tags.
     - Serious
     - The symbol tag is a sequence number from acquisition. The index in
       frame and the frame counter are separate fields, valid only with the
       frame-sync flag.
     - ``loops`` unit test (frame sync) and the top-level test ``acq_2k``,
       which checks consecutive tags across the moment frame sync is found.
   * - 8
     - About three quarters of the continual pilots lie off the symbol's
       twelve-carrier grid and were interpolated, so the one-LSB invariant
       failed at them in one-dimensional mode.
     - Serious
     - Frequency interpolation passes the LS value through at every pilot of
       the symbol, and the pilot store keeps each symbol's own continual
       pilots until it is output.
     - ``fint`` unit test (pass-through at own pilots) and the top-level test
       ``est_1d_invariant``.
   * - 9
     - A noise-only diversity branch fills its search with false taps, a
       false pre-echo appears and the shared window moves out of the live
       branch's guard.
     - Serious
     - A branch below the lock-quality threshold is left out of the loops and
       of window placement, and discriminators are summed as complex
       correlations.
     - ``loops`` unit test (branch exclusion). Two-branch top-level test not
       yet written.
   * - 10
     - With the tap cap at 0 and the decision-directed pass on, or a search
       that commits nothing, the FFT of an empty tap vector gives H = 0 and
       every carrier saturates.
     - Serious
     - A search that commits nothing keeps the estimate it would have
       replaced, and the decision-directed pass needs a tap cap above 0.
     - ``tapest`` unit test (deep fade, no tap committed, previous list
       kept) and the ``seq`` unit test. The top-level case waits for the
       decision-directed pass. See also R2-4.
   * - 11
     - A table write accepted between clearing the enable bit and the stop can
       corrupt the symbol on the output.
     - Minor
     - Tables are accessible only once ``STATUS.STOPPED`` is set.
     - Top-level tests ``regs_tables`` and ``stop_running``.
   * - 12
     - Shifting one TPS bit per processed symbol misaligns the rest of the
       frame after a drop or slip.
     - Minor
     - Each bit is written at its symbol index with a valid mask.
     - ``loops`` unit test (TPS with a dropped symbol) and the top-level test
       ``slip_drop``.
   * - 13
     - The 64-point bank-conflict proof never sees the radix-2 pass, because
       64 is a power of four.
     - Minor
     - The proof also runs at 128 points.
     - ``make formal`` (``fft_banks``).
   * - 14
     - Reset cannot clear the table macros.
     - Minor
     - Reset leaves table contents unchanged and firmware reloads them after
       power-up.
     - Top-level tests ``regs_tables`` and ``regs_reset_traffic``.
   * - 15
     - Each transform reuses both memory sets, so the differential pilot
       metrics had no previous symbol to compare with.
     - Minor
     - A previous-symbol store of continual-pilot and TPS carriers.
     - ``pilot`` unit test.
   * - R2-1
     - In two-dimensional mode a path 1,024 samples from the centre delay
       turns 135° per grid step, cubic interpolation gives the carriers
       between grid points a gain of 0.62 and the CIR peak is 0.75 of the
       true tap. The float model shares the bias, so the 0.5 dB test cannot
       see it.
     - Serious
     - Each committed tap is divided by the interpolator's gain at its
       distance from the centre delay, from a small table loaded with the
       coefficient sets. MER is also checked against the true channel.
     - ``tap_far_path_2040_8k`` (``make long``): paths 2,040 samples apart
       at 8K 1/4, each 1,020 from the centre, carry the channel's power
       within 0.02 dB in the snapshot, and the output reads 24.91 dB or
       better against the true channel, bit-exact against the model. With
       the paths exactly 2,048 apart (``tap_far_path_8k``) the receiver
       acquires 2K first and the case is not reached.
   * - R2-2
     - The rotation that centres the interpolator had the wrong sign. With
       the FFT convention a path at delay τ gives e^(-j2πkτ/N), so rotating by
       e^(-j2πkτc/N) moved it to τ+τc. An echo at 2,000 samples with
       τc = 1,024 in 8K aliased and was wrong on two thirds of the carriers.
     - Serious
     - Grid values are rotated by e^(+j2πkτc/N) before the filter and by
       e^(-j2πkτc/N) after it.
     - ``fint`` unit test with a path at 2,000 samples and τc = 1,024,
       checked against the true channel.
   * - R2-3
     - A pre-echo 1,000 samples early looks on the third-carrier grid like a
       late echo at 1,746.7 samples. The window stays and the tap phase is
       wrong off the grid.
     - Serious
     - A list whose latest taps lie at least ``S - G`` after the rest is
       armed for an alias trial. The searched symbol is equalized once more
       with those taps moved ``S`` samples earlier, and when that gives the
       smaller decision error the list, the window target and the centre
       follow the moved taps (loops chapter, alias trial).
     - Top-level test ``alias_pre_echo_2k`` (pre-echo 250 samples early in
       2K 1/4, found at ``MARGIN``, 19.97 dB), the ``place``, ``seq``,
       ``tapest`` and ``eq`` unit tests, and ``alias_pre_echo_8k``, the case
       of this row, in ``make long`` (found at ``MARGIN``, 21.88 dB). Both
       compare every trial with the top-level model.
   * - R2-4
     - When a search commits no tap, the estimate to be kept (H_interp or H1)
       has already been overwritten by the IFFT passes, so the output symbol
       is equalized with an impulse response.
     - Serious
     - When nothing is committed, the kept estimate is rebuilt in the time of
       the skipped FFT: frequency interpolation runs again for H_interp, and
       the first pass's tap list, kept until the output step, is transformed
       again for H1.
     - ``seq`` unit test for the re-interpolation steps, and
       ``tap_deep_fade_taps32_2k``, whose grid searches in the fade commit
       nothing and are each followed by the interpolation that rebuilds the
       estimate, every output matching the model.
   * - R2-5
     - With no signal or no input there is no symbol boundary, so a stop
       requested by clearing the enable bit never completes and every table
       write fails.
     - Serious
     - With no symbol on the output the receiver stops at once and abandons
       any open window.
     - Top-level tests ``stop_no_signal`` and ``stop_no_signal_2b`` and the
       ``seq`` unit test.
   * - R2-6
     - After symbol 20 is lost, the TPS metric of symbol 21 is taken against
       symbol 19 and stored as valid. An inserted symbol looks like three
       lost symbols, and the tag or frame index moves the wrong way.
     - Serious
     - The first TPS bit after any gap is invalid. A slip never moves the tag
       backwards, and it clears frame sync until the sync word is found
       again.
     - ``loops`` unit test (TPS after a gap, slip handling) and the top-level
       tests ``slip_drop`` and ``slip_insert``.
   * - R3-1
     - With a sampling offset the fraction of the four-point Lagrange
       resampler drifts by ppm × (N + G) per symbol, and its band-edge
       response (up to 8.7 dB down at a fraction of 0.5) changes faster than
       the scattered pilots can follow. At 2K 1/32 and -86 ppm MER swings
       between 11.3 and 16.5 dB every 5 to 6 symbols.
     - Serious
     - An eight-tap cubic Farrow kernel designed for a flat band up to the
       DVB-T band edge. The part of its error that changes with the fraction
       is -36.7 dB rms.
     - ``ingress`` unit test (band-edge check against an ideal resampler at
       ±100 ppm), ``acq_2k_g32`` and ``acq_2k``.
   * - R3-2
     - A centre delay of back-off plus half the guard leaves a single path
       N/8 off centre at the 1/4 guard, and MER falls to about -1 dB.
     - Serious
     - Without a tap list the centre is the main path (``WIN_CTRL.BACKOFF``).
       Every path that matters must lie within N/16 of it.
     - ``fint`` unit test (MER jobs for every guard in 2K and 8K), ``acq_2k``
       and the ``path1_*`` and ``path2_*`` tests.
   * - R3-3
     - After reset or a mode change the capture length came from the mode of
       the last job descriptor. A 2K window captured at 8K length spans 3.2
       symbol periods, and the three windows that start during it are
       dropped.
     - Serious
     - The capture takes the mode of its own window while no half is held
       and no job runs. An assertion checks the mode at every grant.
     - ``seq`` unit test (mode at every grant, 2K and 8K phases) and
       ``acq_2k`` (no drop).
   * - R3-4
     - Every transform-memory response went to every client, each filtering
       by its own state. A ``vb_dd`` read answered while ``vb_eq`` has reads
       in flight would enter the equalizer's channel buffer.
     - Serious
     - ``vb_seq`` routes the response valid to the client that made the
       read.
     - ``seq`` unit test (every client response against its own reads).
   * - R3-5
     - An echo of 0.85 to 0.95 of the main path between G/4 and G/2 turns the
       guard-correlation peak into a plateau, the largest sample wanders
       across it, and 8K 1/8 is never detected. At 2K 1/32 an echo late in
       the guard adds about ±25 samples of edge jitter and an offset error
       above the limit.
     - Serious
     - Peak spacing uses the leading edge of the run of good samples that
       ends at the peak, the shortest guard has a tolerance of 3/8 of the
       guard, and the offset angle is summed over three peaks.
     - ``gisync_echo`` and ``gisync_echo_long``.
   * - R3-6
     - The 33-word subtraction kernel leaves tap tails that the search
       commits as ghost taps. A single path at 25 dB ends 2.2 dB worse than
       interpolation.
     - Serious
     - A pick is rejected unless it rises above a bound on the kernel tails
       of the taps already found.
     - ``tapest`` unit test (``tail_bound_*`` cases) and ``py_float_ghost_taps``.
   * - R3-7
     - On dense path clusters (channel-set entries ``random_d`` and
       ``random_e``) the tap model is 5 to 11 dB worse than the interpolated
       estimate it replaces. Paths one sample apart gain only about 0.5 dB
       after one re-estimation pass.
     - Serious
     - None yet. Keeping H_interp when the final LSE stays above a fraction
       of the starting energy, and more re-estimation passes, are proposed.
     - ``py_float_dense`` (a known failure).
   * - R3-8
     - The interpolator-gain table has 64 words, so in 8K each word covers 32
       samples. An echo 973 samples from the centre reaches only -27 dB of
       MSE under the noise, against -42 dB with the exact gain.
     - Minor
     - Words are the inverse gain at the start of each bin, and the gain
       pass interpolates linearly between neighbouring words. The float
       model does the same.
     - ``py_tapest_gain`` (corrected gain within -55 dB of unity over the
       grid span, -61.1 dB seen) and the ``tapest`` unit test (taps between
       rising and falling words and past the last word).
   * - R3-9
     - Tap-model estimates reach ``vb_eq`` on the mantissa scale of the
       inverse and forward transforms, while ``vb_eq`` reads H on the carrier
       scale. A single path of gain 0.3 in 8K gives an H1 at least 3.3 times
       too large.
     - Serious
     - ``vb_seq`` carries an estimate exponent per branch (``e_inv + e_fwd -
       log2 N`` for a tap-model estimate, 0 for an interpolated one) and
       ``vb_eq`` scales the estimate to the carrier scale before combining.
     - ``eq`` and ``seq`` unit tests, and ``tap_echo_2k``, whose model
       comparison covers the tap jobs, the transforms and the exponent.
   * - R3-10
     - ``vb_dd`` needs every active carrier with its kind, y and H1 in the
       first equalization, but ``vb_eq`` sends decisions of data carriers
       only. Wired as is, the step never ends and every later window is
       dropped.
     - Serious
     - The first pass of ``vb_eq`` sends every active carrier with its kind,
       decision, reliability, and y and scaled H1 of every branch, delayed
       beside its datapath. ``vb_dd`` is wired at the top. The port mux
       selects a request only with its own valid bit, because the idle one of
       the two owners left its fields standing.
     - ``eq`` and ``seq`` unit tests, ``dd_echo_2k`` and ``dd_no_tap_2k``
       (the model checks the stream and every write of ``vb_dd``).
   * - R3-11
     - In one-dimensional mode the grid search runs on the 1/12-density
       response while searching N/3. At 8K 1/8 a 0 dB echo 1,000 samples
       after the main path aliases and is committed at 333 samples, which
       undoes finding 6.
     - Serious
     - With the tap search on, the interpolation step of the
       one-dimensional mode runs on the two-dimensional third-carrier grid
       (``vb_seq`` grid mode). A search that commits nothing rebuilds the
       one-dimensional estimate.
     - ``echo_1d_2k`` (the snapshot holds the echo at its own delay, not the
       alias) and the ``seq`` unit test (grid mode of every interpolation
       job).
   * - R3-12
     - One-dimensional tap values on the output symbol's own pilots have no
       operation and no step, and 15 sweeps of 32 taps over about 700
       pilots at one product per cycle would take 135% of the symbol period.
     - Serious
     - ``vb_tapest_pilot_ls`` runs the sweeps at four pilots per cycle in a
       ``VALUES_1D`` step after the grid search, and ``SWEEPS`` is limited to
       12 (6,560 cycles a sweep of 32 taps at 746 pilots).
     - ``pilot_ls`` unit test (bit-exact, exact cycle counts), ``seq`` unit
       test, ``echo_1d_2k``, ``mode_change_1d`` (long run).
   * - R3-13
     - With the centre delay taken from the committed taps, an 8K 1/4 echo
       1,500 samples late aliases to a pre-echo 1,215 samples early, the
       centre follows the alias and the lock is stable, which undoes
       finding 5.
     - Serious
     - The centre is the middle of the tap list only where the grid span
       still covers a guard interval from the earliest tap, so a path inside
       the guard is always searched at its own delay and the window stays.
     - ``place_late_echo_8k`` (long run): both paths at their own delay and
       the centre at their middle. The centre rule is checked against the
       snapshot's list in every ``place_*`` test.
   * - R3-14
     - ``TAP_THRESH.START`` and ``LSE_THRESH`` act on CIR mantissas while
       the inverse transform's exponent changes from symbol to symbol, so a
       -22 dB echo is found on one side of an exponent step and lost on the
       other.
     - Serious
     - The thresholds are on the carrier scale. Each search turns them into
       mantissa limits with the inverse transform's exponent.
     - ``tapest`` and ``tapest_model`` unit tests (``exponent_step_*`` and
       ``exponent_min_2k``, ``exponent_max_2k``).
   * - R3-15
     - One set of thresholds serves the grid search and the
       decision-directed search, whose noise floors differ by more than
       10 dB, so the second search commits noise taps up to the cap.
     - Serious
     - ``DD_TAP_THRESH`` and ``DD_LSE_THRESH``, shadowed like the other
       estimation fields, serve the decision-directed search.
     - ``tapest`` unit test (every case loads the unused set with values that
       would change its result) and ``regs_reset`` (reset values and masks).
       Not yet run at the top level with the pass on.
   * - R3-16
     - The held tap list carries no tag, epoch, window offset or mode and
       survives flushes, lock loss and a tap cap of 0, while window
       placement is to read it. A stale 8K list read after reacquiring in
       2K gives a false pre-echo.
     - Serious
     - The list that placement reads carries the searched symbol's tag,
       epoch, window offset, mode and guard, and is emptied at every grid
       search, restart and stop and while the tap cap is 0. A search running
       at a restart is ignored. The estimator's own held list, which the
       snapshot and the tap vector read, carries the same tag and is emptied
       at every restart and stop and while the tap cap is 0. A clear during
       a job empties it when the job ends. It is written only for the symbol
       it was searched on, which an assertion checks. A search that commits
       nothing leaves it in place, because an empty decision-directed search
       rebuilds ``H1`` from the grid list of the same symbol.
     - ``place_*`` tests (list against the channel), the ``tapest`` unit
       test (a clear while idle and one during a search) and the assertion
       ``ap_list_own_symbol``, which held in every top-level tap test run
       with it. ``tap_mode_change`` (``make long``) reacquires in 2K after an
       8K lock with the search on. Its first run held every tap-list check
       but missed the MER bound, because its echo lay outside the 2K guard.
       With the echo drawn inside the 2K guard it passes at seed 1. The 2K
       snapshot after the restart holds eight taps from 13, the first 2K
       search is centred on ``BACKOFF``, the six 2K outputs read 15.34 to
       17.04 dB and all 20 outputs match the model.
   * - R3-17
     - With two branches, a branch that writes no tap vector (dead antenna,
       tap cap 0) leaves a requested snapshot pending for ever. Snapshot
       values are mantissas without their exponent, so two branches can
       seem 6 dB apart.
     - Minor
     - A grid search that commits nothing reports an empty list, a symbol
       that leaves with the tap cap at 0 completes the request with empty
       lists, and ``SNAP_INFO`` carries the exponent.
     - ``tapest`` unit test (``deep_fade_2k`` under a request). The tap cap 0
       path and the exponent field are not yet checked at the top level.
   * - R3-18
     - The pilot store takes 12 macros (plan 6), the data delay 12 (plan 10),
       the previous-symbol store 4 (plan 1 to 2), and the guard correlator
       20 two-port macros the plan does not list.
     - Minor
     - ``vb_ram_pool`` packs each memory end to end into shared banks: the
       pilot store takes 8 macros, the data delay 10 and the previous-symbol
       store 3. The architecture's memory section gives the reason for each
       remaining excess and for keeping the two-port guard lines.
     - ``make synth BLOCK=vb_tint`` and ``BLOCK=vb_pilot`` memory reports,
       ``tint`` and ``pilot`` unit tests.
   * - R3-19
     - Guard bins of the memory set that ``vb_dd`` writes keep the previous
       transform's data and reach the decision-directed inverse transform.
     - Serious
     - Every ``vb_dd`` job writes all guard groups as zero.
     - ``dd`` unit test (guard-zero assertion and the model compare).
   * - R3-20
     - With two branches both write jobs present their lists in the same
       cycles on one snapshot port, so one list is lost or mixed. A branch
       that has reported and then writes again in the decision-directed
       pass would overwrite the captured list.
     - Serious
     - One snapshot port per branch, and a per-branch mask so that a branch
       that has reported ignores its port until the swap.
     - ``snapshot_2b`` (both branches' lists of one tag, frozen until the
       next request).
   * - R3-21
     - The sequencer copies the interpolation centre in the same cycle as a
       new tap cap. With the centre chosen by the cap in use, the first grid
       search after the tap search is turned on runs around ``BACKOFF``, and
       in 8K with a 1/4 guard an echo 1,500 samples late enters the first
       list as a pre-echo at -1,215. The window moves 1,245 samples early
       and every later list confirms the alias.
     - Serious
     - The centre follows the tap rule when either the cap in use or the
       programmed ``TAP_CAP`` is above 0.
     - ``place_late_echo_8k`` (long run) and the ``place`` unit test.
   * - R4-1
     - 8K, a single path of 8,800 on the carrier scale, grid inverse
       transform with ``e`` = 9. The CIR peak is 117,167, and the tap value,
       the peak times N/K, is 140,800 in both estimation modes. ``sat18``
       cuts it to 131,071, 0.62 dB low, and every CIR peak from 109,071 to
       131,071 is cut by up to 1.6 dB.
     - Serious
     - Tap values are written at half the CIR scale (``RECIP`` =
       floor(2^33 / κ_0), kernel shares shifted by 15, tail bound shifted one
       less, ``s = log2 N - e - 1`` for one-dimensional values), and the
       list and snapshot exponents are one higher. The gain correction can
       still saturate a tap whose interpolator gain is below 0.6.
     - ``full_scale_peak_8k`` in the ``tapest`` and ``pilot_ls`` unit tests,
       the ``seq`` unit test (list exponent), and ``tap_echo_2k``,
       ``dd_echo_2k``, ``dd_no_tap_2k`` and ``dd_echo_2k_2b``, which compare
       the tap jobs and the estimate exponent with the model. Whether a
       top-level test reaches a CIR peak above 109,070 was not checked.
   * - R4-2
     - In 8K the twelve-carrier alias of a 1,000-sample echo lies at 317.3,
       while the one-dimensional values case placed its added tap at 333,
       where it reads zero whether or not the job separates aliases.
     - Minor
     - The case now adds the tap at 317 and at 318. After six sweeps it
       reads 0.006 and below 10^-4 of a unit tap, with the echo within
       0.004 of its 0.6, and after one sweep 0.39 at 317.
     - ``echo_alias_317_8k``, ``echo_alias_318_8k`` and
       ``echo_alias_317_8k_one_sweep`` in the ``pilot_ls`` unit test.
   * - R4-3
     - The transform-memory port is shared by ``vb_eq`` and ``vb_dd`` in
       ``EQ_FIRST``. The idle owner's set, group and write bits reached the
       port through the select, so an equalizer read became a write, or a
       ``vb_dd`` write landed in the wrong group.
     - Serious
     - Each request enters the select only with its own valid bit.
     - ``seq`` unit test (random fields on idle clients; it fails on the old
       select) and ``dd_echo_2k``.
   * - R4-4
     - 8K 1/32 from cold at -86.4 ppm. The acquisition sampling-offset
       estimate reads 11% low at the full offset, 9.5 ppm remains, and the PI
       loop takes hundreds of symbols to remove it. The first output symbols
       hold pilots whose timing has drifted, and the first one reaches 12.4
       dB (next 15.7 dB).
     - Serious
     - The extraction removes a timing ramp accumulated over the epoch from
       the slope angles, so every symbol of an epoch is turned back to its
       first symbol's timing, and the first loop update after the acquisition
       load integrates the whole error.
     - ``acq_8k`` (``make long``, every symbol 19.97 dB or better) and the
       ``loops`` unit test (common phase and ramp at every kept
       acknowledgement).
   * - R4-5
     - Loop integrators rounded to whole units leave a residual below about
       0.5 ppm for good, so the timing ramp would grow without limit.
     - Serious
     - The integrators keep 16 fraction bits.
     - ``loops`` unit test.
   * - R4-6
     - Two branches, one silent. Its noise sum decays towards 1, so it takes
       the whole combining weight and the live branch's carriers read 0 from
       about 160 symbols on.
     - Serious
     - A branch whose lock quality is below the threshold is left out of
       combining. When exactly one branch passes, it gets the whole weight
       and its own noise.
     - ``dead_branch_long_2b`` (``make long``) and ``dead_branch_2b``.
   * - R4-7
     - An echo inside the guard turns the guard correlation's peak into a
       plateau as long as the echo delay. The coarse timing follows the peak
       and opens the window up to the echo delay late. ``path2_8k_g32`` (-3
       dB echo 57 samples late) read 13.0 to 13.9 dB with the window 41
       samples after the main path, and a dense 1/32 channel moved its window
       every symbol.
     - Serious
     - Guards of 256 samples and more take the symbol start from the rise
       of the correlation (the first sample at 3/4 of the previous peak),
       averaged over blocks whose level is trusted, and never later than the
       peak of its block would place it. Tracking moves the schedule on the
       mean of four rises with a dead band of G/8 (G/32 for the first group
       after detection), and the window follows a move in one step. Guards
       of 64 and 128 samples keep the peak. A first attempt without the
       limit at the peak opened the window 12 samples into the next symbol
       in ``mrc_fade_2k_g8_2b`` and left ``backpressure_drop`` 25 to 30
       samples early with nothing to correct it.
     - ``path2_8k_g32`` (``make long``, 18.26 to 18.90 dB),
       ``backpressure_drop``, ``mrc_fade_2k_g8_2b``, ``rand_2k_b``,
       ``rand_2k_d`` (``make long``) and the ``gisync`` unit tests.
       ``rand_2k_e`` and ``rand_2k_g`` (1/16, timed from the peak) still
       miss their bound.
   * - R4-8
     - Two-dimensional mode, an echo that turns 10 degrees per symbol. The
       first output symbols of an epoch hold pilots of later symbols and read
       8.8 and 13.1 dB.
     - Minor
     - None. Estimating those symbols from their own pilots follows the turn
       but aliases any echo beyond N/64 of the centre (a static echo at 76
       samples in 2K falls from 18.7 to 5 dB), so holding is kept.
     - ``step_2k`` (a known failure) and ``py_epoch_start``.
   * - R4-9
     - Two-branch build from random initial state. The pilot unit takes the
       sign-table address from the carrier walker's presented carrier before
       the first walk, a register that was not reset, and reads the table out
       of range (address 219 of 214).
     - Serious
     - The presented carrier is reset, and an assertion checks its range.
     - ``mrc_2k_g8_2b``, ``path2_2k_g8_2b``, ``mrc_fade_2k_g8_2b`` and
       ``snapshot_2b`` at seeds 1 to 6.
   * - R4-10
     - ``LOCK_CTRL.THRESH`` reset to 0, so every tracked symbol counts as
       good. The receiver locks on a guard-repeated signal without pilots and
       never loses lock.
     - Serious
     - ``THRESH`` resets to 1,024, between the pilot quality at 10 dB SNR
       (2,412 to 2,954 in 2K) and without pilots (25 to 642).
     - ``no_pilots_reset`` and ``lock_snr10``. The 8K figures are not
       measured.
   * - R4-11
     - While locked, every silent window counted as a slip (4 during a
       10-window cut), because silent phase energies tie at phase 0, so the
       tag jumped and frame sync was lost.
     - Serious
     - No slip decision is taken on a symbol that no branch passes.
     - ``counters`` and the ``loops`` unit test.
   * - R4-12
     - The equalizer reads mode and pilot phase from the descriptor during
       the whole job, so a descriptor that changes in mid-job misclassifies
       carriers. The output-order proof found this as a counterexample.
     - Minor
     - The equalizer chapter requires the descriptor to stay unchanged from
       start to done, which ``vb_seq`` holds.
     - Assumption of the ``out_order`` proof.
   * - R4-13
     - One-dimensional mode, 8K, ``TAP_CAP`` 32. The job list of the
       sequencer chapter had no ``VALUES_1D`` step and no grid mode, so a
       model written from it values a 1,000-sample echo on the time-
       interpolated grid.
     - Serious
     - The chapter's job list has the ``VALUES_1D`` step and the grid mode of
       every interpolation job.
     - ``seq`` unit test and ``echo_1d_2k``.
   * - R4-14
     - 2K 1/4, ``BACKOFF`` 16, one-dimensional mode, ``TAP_CAP`` written from
       0 to 32 at symbol 10 of a frame. The clamped centre of the grid search
       (188) was used for the symbol's own-pilot interpolation, which passes
       only 85 samples either side, so the path at 16 aliased for the rest of
       the frame.
     - Serious
     - Placement gives a second, unclamped centre (``BACKOFF`` or the list
       middle) for one-dimensional interpolation, and ``vb_seq`` hands each
       interpolation job its centre.
     - ``place_centre_1d_2k`` (``make long``, lowest 22.9 dB) and the
       ``place`` and ``seq`` unit tests.
   * - R4-15
     - The sequencer chapter copied the centre with the shadowed settings at
       a frame start, while the loops chapter handed it to the next symbol,
       so two models written from them disagree for up to 57 symbols.
     - Minor
     - Both centres are copied at the end of every ``EXT_PILOT`` with an
       output due, whatever the frame fields.
     - ``seq`` unit test (frame fields set, centre changing in mid-frame).
   * - R4-16
     - The one-dimensional tap-value job holds its pilots in a 187 x 196-bit
       two-port RAM, which the memory tables did not count.
     - Minor
     - Counted by ``make synth`` in the architecture's memory table.
     - ``make synth``.
   * - R4-17
     - 85% of the 8K 1/32 symbol period at 10 Msps is 382,736.6 cycles, and
       the sequencer chapter gave the limit as 382,737, which a peak of
       85.0001% would meet.
     - Minor
     - The limit is 382,736 cycles, and the one-dimensional budget cites the
       ``VALUES_1D`` timing instead of a flat 48,000 cycles.
     - ``occupancy_8k`` and ``occupancy_8k_1d`` (``make long``).
   * - R4-18
     - 8K 1/4 with the centre at ``BACKOFF`` 16. An echo 1,516 samples late
       is seen at -1,215, which is 1,231 samples before the main path, and
       the loops chapter swapped the two figures.
     - Minor
     - Figures corrected.
     - Documentation only.
   * - R5-1
     - In one-dimensional mode the grid search has the same ambiguity, but
       the trial is not taken. Every scattered-pilot carrier and, by
       the grid rule, every pilot the values job reads is a multiple of 3, so
       a tap at τ and at τ + N/3 fits the symbol's own pilots equally well.
       A 0 dB pre-echo 984 samples early at 8K 1/4 is kept at its alias, with
       a 120° error on two carriers in three.
     - Serious
     - None yet. The trial vector would move the single-tap LS values in the
       same way after ``VALUES_1D``, and by the measured one-dimensional
       occupancy (344,872 cycles) plus 23,353 the budget still fits (81.8%).
     - Not covered.
   * - R5-2
     - The group taken for the trial was the latest tap and taps up to 3
       samples behind it. A stray tap 11 to 14 samples off the alias, or an
       alias committed as seven adjacent taps (seen in ``alias_pre_echo_2k``),
       leaves the list unarmed. A pre-echo cluster wider than the group is
       still missed.
     - Serious
     - The group takes taps up to 15 samples behind the latest, and taps of
       a branch below the lock threshold are left out. Clusters wider than
       15 samples are open.
     - ``place`` unit test (taps 15 and 16 behind, a cluster tap pushed out,
       a branch below threshold) and ``alias_pre_echo_2k``.
   * - R5-3
     - Two branches, one a dead antenna that commits nothing. The trial
       needs T1 on every branch, so the live branch keeps the aliased
       reading for as long as the antenna stays dead.
     - Moderate
     - None yet. Requiring T1 only on branches with ``i_branch_ok`` set
       would keep the two errors comparable, because an excluded branch
       already has zero weight in ``vb_eq``.
     - Not covered.
   * - R5-4
     - 8K 1/4, one path at 16, centre 700. A noise tap committed at 800 arms
       the list (784 >= 683). Both readings carry the same spurious tap, so
       the trial wins about half the time and moves the window 1,955 samples
       early for several symbols.
     - Moderate
     - None yet. Arming only when the group's largest value is within a set
       ratio of the strongest tap, and moving only on a clear margin on two
       armed symbols in a row, are proposed.
     - Not covered.
   * - R5-5
     - 8K 1/4, main path at 16 and a real -6 dB echo at 716. Every list is
       armed. One wrong win moves the window 2,039 samples early, after which
       the echo is seen at its alias at 24 and no later trial can undo it.
     - Moderate
     - None yet (same proposal as R5-4, and a symmetric trial of an earliest
       group at least ``S - G`` before the rest).
     - Not covered.
   * - R5-6
     - The pending flag was specified only for a list, so a model of a grid
       search that commits nothing on every branch could stall in
       ``VALUES_GRID``.
     - Moderate
     - The placement list is emptied when a search commits nothing, and an
       empty list is checked and never armed, so the flag falls.
     - ``place`` unit test (pending falls only once the list is checked) and
       ``tap_deep_fade_2k``, whose grid searches commit nothing.
   * - R5-7
     - The sequencer chapter gave the estimate exponent of a tap-vector
       transform as the CIR exponent plus the forward exponent minus log2 N,
       the interface chapter one more. Models written from the two differ by
       a factor of 2.
     - Minor
     - The list exponent is the CIR exponent plus one, because tap values are
       held at half the CIR scale. Both chapters now say so.
     - ``seq`` unit test and every top-level tap test against the model.
   * - R5-8
     - The trial's cycle count was not given, and the occupancy runs never
       take the trial, because at 1/32 arming needs a gap of 2,475 samples.
     - Minor
     - The step lengths are given in the sequencer chapter (8K 23,353 cycles,
       2K 5,427). A run that forces the trial in the occupancy test is open.
     - Worked out, not measured at the top level.
   * - R5-9
     - After a win ``TAU_C`` follows the moved list, while the snapshot shows
       the list as found. A check of ``TAU_C`` against the snapshot fails, and
       no register shows that a trial was taken or won.
     - Minor
     - None yet. The tests count trials through a probe.
     - Not covered.
   * - R5-10
     - Two branches. A noise-estimate clear between ``TRIAL_EQ`` and the
       first pass resets the combining weights, so the two decision errors are
       formed with different weights.
     - Minor
     - None yet.
     - Not covered.
   * - R5-11
     - One-dimensional mode with the tap search on. ``VALUES_1D`` started the
       pilot job with the tap-estimator op still at ``TAP_OP_SEARCH_GRID``.
       The loops took it for a new grid search one cycle before they
       finished the real one, so every list was dropped, the window was
       never placed from the taps and both centres stayed where they stand
       without a list.
     - Serious
     - ``VALUES_1D`` drives ``TAP_OP_VALUES``, and ``ap_values_1d_not_search``
       in ``vb_seq`` reports a stale op.
     - ``seq`` unit test (the assertion fails on a copy with the fault put
       back) and ``float_2k_g8_highway_20_1d_taps_dd`` (``make long``), whose
       grid centre now follows the lists.
   * - R5-12
     - 2K 1/8 at 60 ppm with a pre-echo. The sampling loop's first update
       after the load goes into the integrator whole and kept one symbol's
       slope noise (1.6 ppm against a scatter of 2.2 ppm). With an integral
       gain of 1/1,024 the timing ramp grew 0.0034 samples per symbol.
     - Serious
     - After the load the integral shift of update k is
       ``min(KI_SHIFT, floor(log2 k))``, so the integrator tracks the running
       mean of the measurements until it reaches its set gain.
     - ``loops`` unit test (fails on the old rule) and ``place_drift_2k``
       (``make long``, 0.045 samples over 169 extractions, which the old
       rule also meets at 0.284).
   * - R5-13
     - Placement read the tap list in the timing of the epoch's first
       symbol, so drift not taken up by window moves was missing from the
       window target.
     - Minor
     - The target takes the earliest tap plus ``-ramp N / 2^28`` of the
       searched symbol, rounded. The list and both centres keep the taps as
       found.
     - ``place`` unit test. No top-level test reaches half a sample of drift.
   * - R6-R1
     - A restart while the signal goes on, for example a fade in
       ``float_2k_g8_highway_20_1d_taps``. The outputs after the restart
       were read as matching no sent symbol (-4.9 to -3.8 dB). A temporary
       trace bound into ``vb_loops`` and ``vb_seq`` showed the second
       acquisition as a copy of the first (loads, pilot phase, epochs, steps
       and descriptors), with every job bit for bit as the model. No window is started
       while the guard correlator detects, so the tag stepped about ten
       records further than the outputs before it, and the testbench searched
       each output's record only among the eight after the last one.
     - Serious
     - The testbench searches the whole signal after any tag step other
       than one. The loops chapter now lists what a restart clears and what
       it keeps in every unit. No RTL change.
     - ``restart_fade_2k`` and ``restart_fade_1d_2k`` (a 9 dB fade of 20
       symbols with two restarts, plain record search). Before the change
       ``restart_fade_2k`` read its outputs after the restarts at -2.95 dB
       and ran out of signal, after it they read 22.92 dB or better.
       With the lock ratio of R6-L1 the 9 dB fade no longer drops lock, so
       both runs now end while waiting for the restart and are listed; the
       restart tests of R6-V cover the record search since.
   * - R6-R2
     - Outputs after a restart that are the right symbols at a low MER.
       In ``float_2k_g8_highway_20_1d_taps`` they are sent symbols 27 to 30
       (best gain 0.95 to 1.00) at -0.09 to 1.03 dB, against 7.49 to 9.92 dB
       before the restart on a channel whose pilot quality is no lower after
       it. In ``tap_far_path_8k`` the first two 8K outputs after the 2K
       acquisition are sent symbols 13 and 14 at -4.26 and 1.73 dB. The fade
       runs in CI, with signal back at full power after the restart, reach
       their bound.
     - Serious
     - None needed for the first run. With the lock ratio of R6-L1 it holds
       lock through its fade and no longer restarts, and it matches the float
       model (2.61 dB both). The second belongs to R6-M1 and R6-M4.
     - ``float_2k_g8_highway_20_1d_taps`` (``make long``, passes on the lock
       branch before the merge) and ``tap_far_path_8k`` (``make long``,
       listed under R6-M1 and R6-M4).
   * - R6-V1
     - After acquisition restarts without lock from a tracking run that has
       already sent outputs, the first outputs of the next acquisition match
       no sent symbol. In ``level_rise_2k`` (2K 1/32, 30 dB under the top
       level, ``LOCK_CTRL`` at reset) the first run sends four outputs at
       16.81 to 17.60 dB and restarts. Tags 19 to 22 of the second run and 33
       to 35 of the third read -2.16 to -2.79 dB with a best-fit gain of 0.006
       to 0.042, and tags 33 to 35 leave with lock set. Tag 36 on reads 16.48
       to 19.20 dB. The model follows every output bit for bit, so the fault
       lies in a decision taken from the RTL or in state that the model keeps
       as the RTL does. The same restart at the datapath tests' level, with
       four outputs before it, gives good outputs (``restart_no_lock_2k``,
       18.53 dB lowest), so the fault needs the low level. A symbol under
       ``THRESH`` is never counted as a slip, so a wrong pilot phase after
       the restart would stay until the level rises, but this was not
       checked.
     - Serious
     - None needed. The outputs are the right symbols, misread by the record
       search of R6-R1 (see R6-R4).
     - ``level_rise_2k``.
   * - R6-V2
     - Lock follows the input level. With ``LOCK_CTRL`` at reset, lock falls
       when the input is about 11 dB under the top level
       (``level_sweep_2k``), is not set 30 dB down although the outputs read
       16.8 dB or better (``level_rise_2k``), and a signal without pilots
       locks at the top level (``level_no_pilots_2k``), which lies 6 dB above
       the datapath tests' level.
     - Serious
     - The lock ratio of R6-L1, with the floor and margin of R6-L5 and
       R6-L6.
     - ``level_sweep_2k``, ``level_rise_2k`` and ``level_no_pilots_2k``.
       The 8K forms are in ``make long`` and were not run.
   * - R6-V3
     - A forced mode or guard only narrows the guard correlator's search, so
       forcing the wrong value gives no acquisition at all, never a false
       one (``lock_forced_wrong_guard_2k`` checks this). A false first
       acquisition of a DVB-T signal needs a signal that fools the
       correlator.
     - Minor
     - The ``false_acq`` tests put seven symbols of the other mode ahead of
       the signal.
     - ``restart_false_acq_2k`` and its ``make long`` forms.
   * - R6-V4
     - The specification does not say whether a restart clears the
       equalizer's noise estimates and the combining weights built from them
       (``i_noise_clear`` of ``vb_eq`` has no stated source), nor whether
       ``WINDOW`` restarts from 0. The restart tests judge the outputs and do
       not test either.
     - Minor
     - None yet. Open for the specification.
     - Not covered.
   * - R6-V5
     - After a cut and restart with ``TAP_CAP`` 8 the outputs read 13.00 to
       13.49 dB against 16.15 to 16.85 dB before the cut. The resampler phase
       after the cut is 0.615 of a sample, so each path spreads over several
       taps, as in ``tap_deep_fade_2k``. With ``TAP_CAP`` 32 the same test
       reads 19.52 dB or better after the restart.
     - Minor
     - The restart tests run the tap search with ``TAP_CAP`` 32.
     - ``restart_cut_taps_2k``. The cap of 8 is not judged after a restart.
   * - R6-V6
     - After the restart of ``restart_cut_1d_2k`` the window captured at
       cycles 926,969 to 947,440, between ``SFO`` and tracking, holds 2,049
       samples. The outputs are not affected at seed 1.
     - Minor
     - A testbench fault, see R6-R3.
     - ``restart_cut_1d_2k``.
   * - R6-M1
     - 8K 1/4 with a -3 dB echo exactly 2,048 samples after the main path.
       The echo correlates every sample at lag 2,048, so the 2K correlator
       reads a flat ratio of about 0.47 with no structure, and three of its
       edges fell one 2K 1/32 period apart. The receiver acquired 2K first,
       restarted and locked on 8K.
     - Serious
     - None yet. A trough test was built: a peak counted only when its block
       also held a sample with 2\|S\|/E under 1/16, and with the mean of
       R6-M2 removed first. It fixed this case in the ``gisync`` unit tests
       and ``tap_far_path_8k`` then locked on 8K at once, but it moved symbol
       starts later under strong echoes, and four top-level tests that had
       passed failed with it (``rand_2k_a``, ``rand_2k_b``,
       ``tap_window_move_2k`` and ``tap_reject_near_2k``), so it was
       withdrawn before the merge and is not in the repository.
     - ``tap_far_path_8k`` (``make long``, listed).
   * - R6-M2
     - With the trough test of R6-M1, a spur or a DC offset from about -12 dB
       against the signal correlates every sample at every lag and holds the
       ratio over 1/16, so no mode is detected, forced or not, and every
       restart hangs in detection again.
     - Serious
     - Withdrawn with R6-M1. On its branch the mean of S over the previous
       period of each hypothesis was removed before the good and trough
       tests, which fixed the spur and DC scenarios of the ``gisync`` unit
       tests but moved the starts late under echoes. The design without the
       trough test detects these spurs, because the plateau stays over 3/8.
     - None in the repository. The spur and DC scenarios ran only on the
       withdrawn design.
   * - R6-M3
     - A wrong mode that still reaches the loops is found only by lock loss
       in tracking, after carriers of the wrong mode have left. No pilot
       check stands between detection and tracking.
     - Minor
     - None yet. A check that the symbol which ends ``SFO`` passes
       ``LOCK_CTRL.THRESH`` before tracking starts was considered and not
       built.
     - Not covered.
   * - R6-M4
     - 8K 1/4 with a -3 dB echo exactly N/4 (2,048 samples) after the main
       path. The channel then repeats every 4 carriers, so each pilot-phase
       class (k mod 12 = 0, 3, 6, 9) sees its own gain over the whole band,
       up to 15.3 dB apart, against the 2.5 dB boost of the scattered
       pilots. The class of largest energy follows the channel. Worked out
       over every echo phase and pilot phase, the true phase wins in 47% of
       the cases.
     - Serious
     - None yet. Comparing each class with the carriers that share its
       k mod 4 but carry no scattered pilot (k mod 12 = 3p + 4 and 3p + 8)
       would cancel any channel that repeats every 4 carriers.
     - ``tap_far_path_8k`` (``make long``, listed): output tags jump by
       slips and the outputs match no sent symbol. The cause is worked out,
       not probed.
   * - R6-C1
     - 8K 1/32 at 25 dB SNR with the 32 paths of the occupancy runs, all
       within 128 samples, ``TAP_CAP`` 32, ``ITER_CAP`` 48 and the
       decision-directed pass. The tap estimate reads 4.33 dB of output MER,
       and the float model of the same search on the same received carriers
       4.31 dB, while the interpolated estimate alone would give 14.56 dB. A
       higher start threshold or no decision-directed pass leaves the float
       figure at 4.3 to 4.8 dB. This is the case of R3-7 at the top level.
     - Serious
     - None yet (see R3-7).
     - ``float_occupancy_8k`` (``make long``), which holds the RTL to the
       float model only.
   * - R6-L1
     - A 2K signal that fades by 6 to 9 dB for a whole run
       (``float_2k_g8_highway_20_1d_taps``). Pilot quality was compared
       with ``LOCK_CTRL.THRESH`` as an absolute number and read 268 to 753
       against 1,024, so every symbol was bad and lock was lost. Any input
       level 6 dB or more under the one the threshold was set for does the
       same.
     - Serious
     - A branch passes when its quality times 2^13 exceeds ``THRESH`` times
       the continual-pilot power of the symbol and the one before, so the
       decision does not depend on the level. ``THRESH`` resets to 2,560, a
       ratio of 0.625. A branch faded by 15 dB at 25 dB SNR now stays in
       ``BRANCH_OK``.
     - ``pilot`` and ``loops`` unit tests, ``lock_fade_frame_2k`` (``make
       long``), ``no_pilots_levels_2k``, ``mrc_fade_2k_g8_2b``, and
       ``float_2k_g8_highway_20_1d_taps`` (``make long``), which now holds
       lock. ``lock_level_sweep_2k`` holds lock from -30 dB to full scale
       but fails its MER check (R6-L3).
   * - R6-L2
     - A branch that carries only channel noise. A ratio to the branch's
       own power reads noise like data, 690 on average in 2K, at any level,
       so such a branch can pass and join the sums and the tap list for one
       symbol.
     - Minor
     - None. At the reset ``THRESH`` the chance is below 6 × 10^-5 per
       symbol in 2K and far lower in 8K, and a silent branch never passes
       because the compare is strict.
     - ``lock_loss_guard`` (noise read 40 to 1,440 at seeds 1 to 3) and
       ``dead_branch_2b`` (silent branch).
   * - R6-L3
     - The input level ramps by 1.5 dB per symbol. On the symbols where the
       ramp starts or ends, time interpolation over four symbols cannot follow
       the bend and the output reads 14.21 to 14.95 dB against 15 dB.
     - Minor
     - None yet. Lock is not affected.
     - ``lock_level_sweep_2k`` (listed as a known failure).
   * - R6-L4
     - The guard changes while the receiver tracks (``lock_loss_guard``, run
       with ``THRESH`` at 625 so that it kept tracking). Windows that keep
       the old timing catch part of the new signal's continual pilots and
       read up to 2,430, 0.95 of the reset ``THRESH``, so a symbol can pass
       now and then and hold off the lock loss.
     - Minor
     - None. Lock still falls when ``LOSS_SYMBOLS`` bad symbols run in a
       row. With ``THRESH`` at reset, lock fell 4.23 symbol periods after
       the cut at seeds 1 to 3.
     - ``lock_loss_guard``, ``lock_forced_wrong_guard_2k``.
   * - R6-L5
     - A tone on a continual pilot keeps the ratio up after the signal is
       lost. In 8K at integer offset 0 the DC bin is the continual pilot
       3408, and noise plus a DC offset within about 14 dB of the noise
       power passes every symbol, so lock never falls and the output stays
       marked as locked. In 2K a tone within about half a carrier of any of
       the 45 pilots does the same, and with two branches a dead branch
       carrying such a tone joins the sums.
     - Serious
     - A branch must also keep ``8 P >= A``, where ``A`` is the recent power
       of its passing symbols (``A = (A + P) >> 1`` on each of them, cleared
       by a restart). ``A`` does not follow a fall of more than 9 dB at
       once, so the branch stays bad until lock falls. This does not help
       when a gain control ahead of the receiver restores the level, when
       the tone stays within 9 dB of the lost signal, or when a branch
       carries the tone from the start of an acquisition. A per-pilot vote
       would cover those cases and was not built.
     - ``loops`` unit test (fails on the old RTL with the floor modelled).
       Replaying the floor on the probe's ``lock_metric.txt`` gives ``8 P``
       at least 3.29 times ``A`` in ``lock_level_sweep_2k``, 4.72 in
       ``mrc_fade_2k_g8_2b``, 7.52 in ``lock_snr10`` and 5.27 in
       ``highway_1d_8k`` (``make long``, run before the floor was added).
       No top-level test of a tone after signal loss was built.
   * - R6-L6
     - Deep fades now pass the ratio, and in 2K at 0 to 1 dB SNR the wrong
       pilot-phase class has the largest energy on 0.6 to 3 symbols in
       1,000. Each was taken as a slip, which moves the tag for good, clears
       frame sync and ends the epoch.
     - Serious
     - A mismatch is a slip only if the best class has at least 5/4 of the
       runner-up's energy. Otherwise the symbol is no slip and counts as
       bad. ``make test-py_phase_margin`` found 613 and 115 wrong best
       classes in 200,000 symbols at 0 and 1 dB, none of them by the
       margin, and a real slip clear on all 10,000 symbols at 10 dB.
     - ``loops`` unit test (plants three narrow wrong wins in tracking,
       fails on the old RTL) and ``py_phase_margin``. ``slip_drop`` and
       ``slip_insert`` still find their slips.
   * - R6-L7
     - High Doppler lowers the lock metric. Two equal paths at plus and
       minus ``f_d`` give about ``4,096 cos(2 pi f_d T_s)``, so in 8K 1/4
       the reset ``THRESH`` of 2,560 holds to about 125 Hz (about
       195 km/h at 690 MHz) and reads about 3,100 at 100 Hz.
     - Minor
     - None yet. ``highway_1d_8k`` (``make long``, seed 1, 8K 1/32, six
       Rayleigh paths at 100 Hz) read 3,803 to 4,231 on its tracked
       symbols, 1.49 times ``THRESH``. A lower 8K threshold (for example
       three quarters of ``THRESH``, 1,920, which a symbol without pilots
       passes with a probability below 10^-9 in 8K) would hold two such
       paths to about 150 Hz. It was not built.
     - ``highway_1d_8k`` (``make long``, listed as a known failure for its
       MER).
   * - R6-S1
     - Firmware cannot tell which release of the register map it drives.
       ``BUILD`` gives only the build parameters, so a driver written for a
       later map reads an older block without noticing.
     - Minor
     - ``VERSION`` at 0x0008 reads 0x0000_0100, major number 1 in 15:8 and
       minor number 0 in 7:0. A minor step only adds fields.
     - ``regs_reset`` (reset value, refused write, every ``pprot``), the
       ``refmodel`` unit test and ``make netlist``.
   * - R6-S2
     - The synthesized one-branch ``vb_top``, started from unknown state in
       Icarus, leaves reset with ``o_m_axis_tlast`` unknown, and it stays
       unknown until the first carrier is written into the output FIFO,
       because the flag is read from the FIFO storage, which has no reset.
       AXI4-Stream ignores it while ``tvalid`` is low, but an X check at the
       SoC level does not.
     - Minor
     - ``o_m_axis_tlast`` is gated with ``o_m_axis_tvalid`` in ``vb_top``.
     - ``make netlist`` on a netlist synthesized after the fix. The netlist
       of the last ``make synth`` predates it and shows the unknown flag.
   * - R6-R3
     - The 2,049th sample of R6-V6 came in cycle 947,440, the cycle of
       ``o_cap_done``, with 2,048 samples already collected. The resampler
       gives two samples in consecutive cycles when an input yields two
       outputs, and ``o_cap_done`` is registered one cycle after the last
       write, so the transform's probe took the sample after the window
       into it. The sample buffer writes exactly N samples
       from the start and ignores that one. Neither the restart nor a window
       move is involved.
     - Minor
     - The probe ends a capture at ``o_cap_done`` before it takes the
       samples of that cycle. The transform chapter now says that a sample
       can come in the cycle of ``o_cap_done`` and belongs to no window. No
       RTL change.
     - ``restart_cut_1d_2k`` passes (33 captures and 16 outputs, none
       differing from the model, MER after the restart 18.53 dB lowest).
   * - R6-R4
     - The outputs of R6-V1 that matched no sent symbol were misread by the
       testbench's record search, which R6-R1 fixed. With that search the
       outputs after the two restarts of ``level_rise_2k`` are sent symbols
       29 to 32 (tags 19 to 22) and 48 to 51 (tags 33 to 36) at 13.24 to
       18.75 dB. Their best-fit gain rises from 0.838 to 0.996 over the first
       four symbols of each run. The level rises 1 dB per symbol, and the
       first symbols of an epoch take pilots of later symbols in place of
       interpolated ones, which would put their estimate high by the rise
       (0.838 is 1.5 dB, the mean of 0 to 3 dB). This was worked out and not
       traced. No restart fault was found.
     - Minor
     - No RTL change. The test stays listed because lock follows the level
       (R6-V2).
     - ``level_rise_2k`` (listed, fails at the lock check only).
   * - R6-L8
     - The channel fades by 10 dB at once and holds the fade for a frame
       (``level_fade_frame_2k``). The power floor of R6-L5 passes a branch
       only while its pilot power stays within 9 dB of its recent power, so
       every faded symbol is bad and lock falls with the first of them.
     - Serious
     - None yet. A floor of 12 dB (``16 P >= A``) would keep a sudden 10 dB
       fade and still catch the loss of a signal at 25 dB SNR, but it was
       not built or run.
     - ``level_fade_frame_2k`` (listed). ``lock_fade_frame_2k`` (``make
       long``) fades by 1 dB per symbol and holds lock.
   * - R7-M1
     - R6-M4 probed. A NumPy model of one symbol behind a -3 dB echo
       exactly N/4 late (standard pilot positions, 64-QAM, 25 dB SNR), over
       72 echo phases, the four pilot phases and four symbols each, gives
       the sent class the largest energy on 515 of 1,152 symbols in 8K and
       512 of 1,152 in 2K (echo 512 samples late). The four class energies
       of one symbol lie up to 17.4 dB apart. The energies of the top-level
       run were not traced.
     - Serious
     - None in the design. A ratio rule was built and run: four reference
       sums, each the energy of the off-grid carriers with a class's k mod 4,
       and the phase taken from the largest class energy over its
       reference. It gave the sent phase on all 1,152 model symbols, and in
       ``tap_far_path_8k`` the first 8K outputs became the right symbols at a
       best gain of 1.05, but it was withdrawn because of R7-M2.
     - ``tap_far_path_8k`` (``make long``, listed).
   * - R7-M2
     - The ratio rule of R7-M1 in a flat 2K channel. Its reference carriers
       add their own data noise, so at 0 dB SNR a wrong class is best on
       3,953 of 200,000 symbols and wins by the quarter margin on 4 of them
       (a false slip), on 1 at 1 dB, and at 10 dB the sent class clears the
       margin on 9,981 of 10,000 symbols. The class energies alone give 613,
       0, 0 and 10,000, and ``py_phase_margin`` fails with the ratio.
     - Serious
     - The ratio rule is not in the design. A reference summed over two
       symbols still gave 3 false slips in 200,000 at 0 dB in a NumPy
       trial. Choosing by energy while the four references lie within a
       fixed ratio of each other, and by the ratio otherwise, would keep the
       flat-channel figures, but it was not built.
     - ``py_phase_margin`` (passes without the ratio).
   * - R7-M3
     - ``vb_pilot`` synthesized alone failed setup by 2.7 ps on the port path
       from ``i_desc.mode`` (bit 18 of the descriptor) through the mode's
       shift into the ramp start ``ramp_first_r``.
     - Minor
     - The mode is registered with the other job parameters at the start
       pulse, and the ramp start reads the register. The descriptor is held
       for the whole job, so the unit behaves the same cycle for cycle.
     - ``make test-pilot``, ``make synth BLOCK=vb_pilot``.
   * - R7-M4
     - ``tap_far_path_8k`` with the ratio rule of R7-M1. After the 2K detour
       of R6-M1 the receiver locks on 8K, and its first outputs (tags 16 and
       17) read -2.92 and -2.78 dB at the right gain. By the loops chapter's
       rule the search before the first list is centred at 700 (``BACKOFF``
       plus the guard less half the grid span, plus one) and spans about
       -665 to 2,065. The echo sits at 2,072 with ``MARGIN`` 24, 7 samples
       past that span, and aliases by N/3 to -659. The snapshot of tag 18
       holds the main path at 20 to 24 and the alias at -659 to -661, and
       the list check fails. This was read from the run and worked out from
       the rule, not traced in the loops.
     - Serious
     - None yet. The search before the first list would have to reach the
       end of a 1/4 guard after ``MARGIN``, or the alias trial would have
       to move a list whose earliest tap is an alias of a late echo.
     - ``tap_far_path_8k`` (``make long``, listed).
   * - R7-H1
     - One-dimensional mode, 2K 1/4, single path locked, then a -3 dB pre-echo
       400 samples ahead fades in over four symbols. The trial is not taken
       in one-dimensional mode, so the list keeps the pre-echo at its alias
       (taps at 306 to 310, main path at 25) and the window stays. Lock and
       frame sync hold while every later output reads -1.8 to -0.4 dB
       against the sent points (R5-1 after lock).
     - Serious
     - None yet (the proposal of R5-1).
     - ``alias_after_lock_1d_2k`` (listed, fails). The two-dimensional form
       ``alias_after_lock_2k`` passes.
   * - R7-H2
     - Two-dimensional mode, the same pre-echo coming in after lock. Until a
       trial moves the list, eight output symbols (tags 23 to 30) leave with
       lock set at 4.3 to 12.0 dB against the sent points, then one of 25
       trials moves the list and the output returns to 16.4 dB or better.
     - Moderate
     - None yet. No status bit marks the symbols that left before the move.
     - ``alias_after_lock_2k`` prints these symbols and does not judge them.
   * - R7-H3
     - When the pre-echo comes in, the snapshot holds each path one sample
       after its place with weaker taps beside it (-25 to -29 dB), and the
       earliest of those is the one placed at ``MARGIN``. We take it that
       the timing loop follows the channel's new centre by a fraction of a
       sample. This was worked out from the list and not traced.
     - Minor
     - None. The window keeps one sample more of margin.
     - ``alias_after_lock_2k`` accepts a path within one sample of its delay.
   * - R7-H4
     - One-dimensional mode with the tap search and one decision-directed
       pass, 2K 1/4, six Rayleigh paths at 100 Hz from a pre-echo 60 samples
       ahead to an echo 300 samples late, 25 dB SNR. Lock holds and the
       output matches the model and the float model, but 67 of 70 symbols
       miss the weighted MER bound from their own ICI and noise by up to
       4.5 dB. Only the first three symbols after lock (tags 4 to 6) reach
       it. The float model's own estimate error is 4.2 dB over the carrier
       noise on the same received carriers.
     - Serious
     - None yet. The loss belongs to the specified algorithm, not to the
       RTL, and its cause was not traced.
     - ``highway_echo_1d_2k`` (listed, fails).
   * - R7-H5
     - The channel of R7-H4 on two branches with independent fading. Lock
       holds and every output matches the model, but 66 of 70 symbols miss
       the combined bound by up to 9.3 dB, against 4.5 dB for one branch, and
       only tags 4, 5, 7 and 9 after lock reach it. The float model has one
       branch, so the loss was not split between estimation and combining.
     - Serious
     - None yet.
     - ``highway_echo_1d_2k_2b`` (``make long``, listed, fails).
   * - R7-N1
     - A 64-QAM symbol at 10 dB SNR has about three quarters of its decisions
       wrong, and a wrong decision takes the error to a nearer point than the
       one sent. The decision-error noise sum read 2.8 to 4.8 dB under the
       AWGN in the float runs (5.7 dB for the slicer alone, by integration),
       so every reliability read 6 to 10 LSB high where the decoder leans on
       it most.
     - Serious
     - The noise sum of every branch is multiplied, before smoothing, by a
       gain from a table indexed by the constellation and the MER ratio of
       the same pass (160 steps of 1/16 octave per constellation, written by
       ``scripts/gen_eq_tables.py`` from an exact Gaussian integration). The
       equalizer chapter, the top-level model, the float model and
       ``vb_eq_stats`` all apply it.
     - ``make test-eq`` (corrected sums equal to the model after every final
       pass, the table equal to the model's own integration) and
       ``noise_2k_64qam_10`` (estimate 0.16 dB over the AWGN, 0.09 dB over
       the noise at the decision).
   * - R7-N2
     - At 20 to 30 dB SNR the estimate read 0.1 to 2.2 dB over the AWGN. The
       cause is what the decisions see besides the AWGN: the channel
       estimate's own error and the receiver's residual impairments. With the
       interpolated estimate of one flat path the output points against the
       sent points show 1.2 to 1.5 dB more noise than the AWGN from 10 to
       25 dB and 2.3 dB at 30 dB. With the tap path they show 0.1 dB at 10
       and 15 dB, 0.8 dB at 20 dB and 4.4 dB at 30 dB, a residual near
       -26 dB of the signal whose source was not traced. Quantization (the
       output grid at -62 dB, the transform above 65 dB SQNR) and the
       equalizer's scale (levels rounded to better than -64 dB) are far
       below both.
     - Minor
     - Specified, not removed. The estimate is the noise at the decision,
       which the reliability must describe, and the equalizer chapter says
       so. The noise runs judge it against that noise as well as against the
       AWGN.
     - ``noise_2k_*_interp`` (within 1 dB of the noise at the decision).
       ``noise_2k_64qam_30``, ``noise_2k_qpsk_30`` and ``noise_2k_64qam_25``
       follow the noise at the decision within 0.22 dB but fail against the
       AWGN by 4.17, 4.13 and 1.71 dB and are listed.
   * - R7-N3
     - With two branches the MER that picks the correction measures the
       combined noise, which is below that of either branch, and in a
       frequency-selective channel it weighs carriers in fades more than the
       branch sums do. The gain is then only close to right.
     - Minor
     - None. One gain is applied to every branch, so the combining weights
       keep their ratio and only the combined noise term moves. The
       equalizer chapter states the limit.
     - Not covered for accuracy. Bit-exact only, in ``make test-eq`` (two
       two-branch passes near 10 dB), ``mrc_2k_g8_2b`` and
       ``dead_branch_2b``.
   * - R7-F1
     - Many paths closer together than the 33-word kernel (R6-C1, the dense
       cases of ``py_float_dense``) and a 30 dB echo between samples
       (``float_2k_g8_echo_30_taps_dd``): the tap estimate ends 1.1 to 11 dB
       worse than the interpolated estimate it replaces.
     - Serious
     - A search that commits taps, does not stop on its LSE threshold and
       leaves its LSE at or above the ``FALLBACK`` level of its kind keeps
       the branch on the interpolated estimate (tap estimator chapter,
       section "Fallback to the interpolated estimate"). With the level of
       the firmware rule the float model on the recorded carriers of
       ``float_2k_g8_echo_30_taps_dd``, ``rand_2k_a_taps_dd`` and
       ``rand_2k_c_taps_dd`` reads the interpolated figure.
     - Float figures in "Floating-point comparison", section "Fallback"
       (recorded before the rule, so RTL figures with the rule are not
       measured). ``fallback_2k`` and ``fallback_grid_2k`` pass, with the
       RTL bit-exact against the model and ``CNT_FALLBACK`` equal to its
       count. ``fallback_none_2k`` fails (R7-F3).
   * - R7-F2
     - A decision-directed search that falls back after a grid search that
       kept its taps. Its first commit has replaced the grid list, so the
       write and transform of ``H1`` would build the estimate from the wrong
       list.
     - Serious
     - The fallback of ``SEARCH_DD`` clears T1 as well as T2, and the branch
       runs ``REINTERP_DD``. The model reports any tap job after a fallback
       before the next search.
     - ``fallback_2k`` (both levels at 1).
   * - R7-F3
     - The LSE at the end of a search holds the noise of the span as well
       as the kernel tails, so a level that catches the 30 dB losses (424 to
       437) falls back on the 20 dB echo that the tap path wins (684 to
       727), and any fixed level costs one end of the 10 to 30 dB range.
       The level is also absolute on the carrier scale, so a stronger input
       than the runs' raises the LSE and can cause a fallback.
     - Serious
     - ``FALLBACK`` resets to 0 and firmware sets it from its noise estimate
       by the rule of the tap estimator chapter, whose constants were fitted
       to five recorded runs. A level taken relative to the span energy of
       the first scan would remove the dependence on the input level but
       was not built. ``random_e`` of ``py_float_dense`` ends at an LSE no
       higher than ``random_f``, which the tap path wins by 13 dB, so no
       level removes that loss.
     - Not covered at 10 dB or on held-out channels. ``fallback_none_2k``
       (listed) shows the rule too low for ``DD_LEVEL``: at 509 every
       decision-directed search of its 25 dB channel falls back and no grid
       search does. ``py_float_dense`` stays listed.
   * - R7-P1
     - A placement search on every output symbol at ``TAP_CAP`` 0 (the grid
       search giving the placement list while the interpolated estimate
       equalizes, with a placement floor and the interpolation around an
       estimate centre) was specified and built, and fixed ``tap_reject_2k``
       (15.53 to 16.05 dB, gain 1.00). At the tests' input rate of one sample
       per 10 cycles its job list for a 2K 1/4 symbol takes 31,578 cycles
       against a period of 25,600, so ``path1_2k_g4``, ``path1_2k_g8`` and
       the four ``path2_2k_*`` runs, which had passed, dropped a window.
     - Serious
     - Not in the design. The window still comes from coarse timing alone at
       ``TAP_CAP`` 0, and ``tap_reject_2k``, ``rand_2k_e`` and ``rand_2k_g``
       stay listed.
     - None (the change is not merged).
   * - R7-P2
     - Review of R7-P1, 8K 1/4 at ``TAP_CAP`` 0 with a -3 dB pre-echo 1,000
       samples early. The placement search sees the pre-echo at its alias
       (1,746.7), the list is armed but no trial runs at cap 0, and the
       estimate centre (889) interpolates the pre-echo at its alias, so every
       symbol would leave at -3 to 0 dB with lock set. Around ``BACKOFF`` the
       old estimate holds the pre-echo at its own delay.
     - Serious
     - R7-P1 is not merged. Before the placement search returns, the trial
       must run at cap 0 on an armed list, and the estimate centre must be
       taken from the earliest tap until the list has been tried.
     - None (worked out from the changed chapters).
   * - R7-P3
     - Review of R7-P1, one-dimensional mode at ``TAP_CAP`` 0, 8K 1/8, two
       paths at ±100 Hz. Linear time interpolation over four symbols leaves
       images at ±N/12 of each path, 6.5 dB under it, which pass the
       placement floor and pull the window 691 samples early and the
       own-pilot centre off both paths for good.
     - Serious
     - R7-P1 is not merged. A placement pick near ±k·N/12 of a stronger tap
       would have to be rejected, or one-dimensional mode keep the guard
       correlator's placement.
     - None (worked out from the changed chapters).
   * - R7-F4
     - Review of the fallback, one-dimensional mode with ``FALLBACK`` set.
       A grid search that falls back replaces the one-dimensional tap values
       with the own-pilot interpolation, which aliases any echo beyond N/12
       of its centre (``echo_1d_2k``'s echo 250 samples late behind a dense
       cluster would read about -3 dB).
     - Serious
     - A one-dimensional search with a tap N/24 or more from the unclamped
       centre does not fall back (R10-D1).
     - ``fallback_1d_echo_whole_2k``, ``fallback_1d_near_2k``
       (``fallback_1d_echo_2k`` listed, see R10-D1).
   * - R7-F5
     - Review of the fallback, an armed alias list with a search that falls
       back on one branch. The trial runs only with T1 set on every branch,
       and a fallback clears T1, so an aliased pre-echo is never tried while
       that branch keeps falling back, and the output stays near -3 to 0 dB
       with lock set.
     - Serious
     - None yet. The trial condition would have to be a committed tap, not
       T1. Off at reset, as in R7-F4.
     - None (worked out from the tap-estimator chapter).
   * - R7-F6
     - Review of the fallback. ``LEVEL`` and ``DD_LEVEL`` are absolute
       energies, so at a fixed SNR 1.1 dB more input makes every search of
       ``fallback_none_2k``'s channel fall back, and a full-window
       decision-directed search always leaves more noise than the documented
       ``DD_LEVEL`` rule allows, so every such search falls back and throws
       H1 away.
     - Moderate
     - None yet. A level relative to the first scan's energy, and a
       ``DD_LEVEL`` rule scaled by the window and the constellation, were
       proposed.
     - ``fallback_none_2k`` (listed, fails).
   * - R7-R1
     - The table of what a restart keeps in the loops chapter did not name
       the recent pilot power ``A`` of the lock floor, although the lock
       section and the RTL clear it at a restart and while stopped. A reader
       of the table alone would expect ``A`` to carry over and the first
       symbols after a lost signal to fail the floor.
     - Minor
     - The table names ``A`` among the cleared state. No RTL change.
     - The restart check of the top-level testbench (``lock floor power``
       in every restart test, ``lock_loss`` and ``lock_loss_guard``), and
       ``ap_clear_floor`` in ``vb_loops_meas``.
   * - R7-R2
     - Found by reading the RTL, not seen in a run. An alias result that
       arrives in the cycle of ``loops_clear`` (``i_alias_done`` with
       ``armed_r`` still set and ``i_alias_wins``) raises ``list_new_r`` in
       the cycle after the clear, and ``centre_valid_r`` a few cycles later,
       because neither term is gated by ``i_clear``. The new acquisition would
       then start with the centre of the old list moved by one span, where a
       cold start has no centre. The sequencer suppresses the result only
       once ``flush_pend_r`` is set, one cycle after the pulse, so the window
       is the single cycle of the restart.
     - Minor
     - None yet. Gating the alias term of ``list_new_r`` and the list update
       with ``!i_clear`` would remove it. The RTL was not changed.
     - The restart check reports ``centre valid before the first list``
       when it happens. No test aims an alias result at a restart, so the
       case is not covered.
   * - R7-L1
     - The channel fades by 10 dB at once and holds the fade for a frame
       (``level_fade_frame_2k``, R6-L8). With the floor at ``8 P >= A`` every
       faded symbol was bad and lock fell with the first of them.
     - Serious
     - The floor is ``16 P >= A`` (12 dB). The faded symbols read ``P`` of
       about 0.51 × 10^6 against 5.23 × 10^6 before the fade, a fall of
       10.1 dB, and pass. When the signal of ``restart_fade_2k`` (25 dB SNR)
       is lost, ``P`` falls from about 1.27 × 10^6 to about 2,000, or 28 dB,
       so the floor still catches the loss as well as the ratio does.
     - ``level_fade_frame_2k`` (passes at seed 1, taken off the known
       failures) and the ``loops`` unit test, which now draws falls of about
       6 to 18 dB, so the old floor fails it.
   * - R7-L2
     - A tone on a continual pilot holds lock after the signal is lost when a
       gain control restores the level or the tone is there from the start
       (R6-L5). In ``level_tone_cut_2k`` the tone and noise that replace the
       signal read a lock metric of 3,549 to 4,705 with ``P`` above its
       level before the cut, and in ``level_tone_start_2k`` the tracked
       symbols read 2,897 to 3,908 at a steady ``P``, so ratio and floor pass
       every symbol.
     - Serious
     - A vote of the continual pilots. ``vb_pilot`` counts the pilots whose
       product with the previous symbol, turned by the quadrant of the last
       common phase, has four times its real part above the pilot's energy
       in both symbols, and a branch must have ``16 V >= VOTE * N`` with
       ``LOCK_VOTE.VOTE`` at 7 after reset. Noise votes with a probability
       of about 1/4, the pilots of a signal at 10 dB SNR over two paths with
       about 0.8 to 0.94.
     - ``level_tone_cut_2k`` (lock falls 8.23 symbol periods after the cut and
       does not come back) and ``level_tone_start_2k`` (never locks), both in
       CI, and the ``loops`` and ``pilot`` unit tests. That the old RTL holds
       lock in both runs was read from their metric files, not run.
   * - R7-L3
     - ``restart_fade_2k`` and ``restart_fade_1d_2k`` faded a locked signal
       by 9 dB for 20 symbols and waited for the restart that the absolute
       pilot quality once gave. Lock is now meant to hold through a fade of
       10 dB held for a frame, so the restart never came and both ran out of
       signal. The premise of the tests, not the design, was wrong.
     - Minor
     - The tests take the signal away for the same 20 symbols while its noise
       goes on, which is a true loss of the signal. Lock falls, the receiver
       restarts and locks again once the signal is back. The bound on the
       outputs (15 dB, bit-exact against the model) is unchanged.
     - ``restart_fade_2k`` (7 outputs judged before the restart and 8 after,
       22.97 dB lowest, seed 1) and ``restart_fade_1d_2k`` (22.55 dB lowest),
       both taken off the known failures.
   * - R7-L4
     - The reach of the reset ``THRESH`` under Doppler (R6-L7) was worked
       out and never run, and the vote adds a second limit. Worked out for
       two equal paths at ±``f_d`` in 8K 1/4 at 20 dB SNR, 64% of the pilots
       vote at 100 Hz with the common phase on a quadrant's centre (53% at
       45 degrees from it) against the 44% that ``VOTE`` 7 needs, and 50% and
       39% at 150 Hz, where the ratio fails first.
     - Minor
     - None yet. ``level_doppler_100_8k`` and ``level_doppler_150_8k``
       (``make long``) send two equal paths 64 samples apart with one
       Doppler tone each at +``f_d`` and -``f_d``, one-dimensional mode, and
       require lock to be set and held, no drop, tags by one and every
       output bit-exact. The lowest lock metric is read from their metric
       files.
     - Not covered: ``level_doppler_100_8k`` was started and stopped
       unfinished on a loaded machine, and ``level_doppler_150_8k`` was not
       run.
   * - R7-L5
     - No 8K signal without pilots had been run, so the figure of 350 for the
       mean metric in 8K came from the formula alone.
     - Minor
     - None needed by reasoning, since the vote only makes a pass harder.
     - ``level_no_pilots_8k`` (``make long``) was run on the design before
       the vote and the 12 dB floor and stopped at its wall-clock limit of
       3,600 s after 51 of its 80 input symbols (levels 0 and -10 dB and
       part of -20 dB). Up to there tracking was reached three times and
       lock was never set, but the run is not finished and its metric file
       was not written.
   * - R8-S1
     - ``vb_regs`` built its coefficient replicas (4,096 bits per branch) and
       snapshot lists (2,880 bits per branch) in flops, because both are under
       the wrappers' 4,096-bit limit. With the write decode and the read-back
       multiplexer they took 36,458 of the unit's 69,061 cells in the full
       build of 082a251, and the worst setup path of that build ended in a
       coefficient flop.
     - Minor
     - ``vb_ram_1r1w`` has a write mask and a ``FLOP_BITS`` parameter. The
       coefficients are one 64 × 64 register file per branch, a row of four
       taps per word with one tap written through the mask, and each
       snapshot list is one register file. ``make synth BLOCK=vb_regs``:
       69,250 to 32,934 cells, 10,329 to 5,713 µm², setup +126.8 to
       +241.6 ps.
     - ``make test-regs_tables``, ``test-regs_tables_2b``,
       ``test-regs_reset``, ``test-regs_stat``, ``test-snapshot_2b``,
       ``test-tap_echo_2k`` and ``test-acq_2k_g32`` pass (seed 1, bit-exact
       where the test compares with the model). ``regs_tables``,
       ``tap_echo_2k`` and ``snapshot_2b`` also pass, with the same figures,
       on the top-level testbench built by hand with ``VB_MACROS`` and the
       macro models of ``dv/netlist`` in place of the array models, which no
       make target builds.
   * - R8-S2
     - Fast-corner hold before placement fails by 30.0 ps on port paths into
       macros, which are timed against an ideal clock and a 20 ps input
       delay. The register files of R8-S1 take ``i_paddr`` and ``i_pwdata``
       straight to their pins and raise the count in ``vb_regs`` from 80 to
       206 endpoints.
     - Minor
     - None. The layout's hold repair buffers such paths in ``vb_seq`` and
       ``vb_dd``.
     - Not covered: ``vb_regs`` has not been laid out.
   * - R8-S3
     - In ``vb_tapest_update`` the own contribution of the previous value
       (``u_own_re``, ``u_own_im``) is formed once per job, before the
       sweep multiplies the same value by every kernel word in ``u_add_re``
       and ``u_add_im``. Found by reading the RTL.
     - Minor
     - None yet. Sharing would save two multipliers (5,038 cells in the full
       build of 082a251).
     - Not covered.
   * - R8-S4
     - The side and output FIFOs of ``vb_eq`` and the hold buffer are
       show-ahead FIFOs in flops, 26,484 cells and 5,047 flops in the full
       build of 082a251, 29% of the unit.
     - Minor
     - None yet. A register file per FIFO needs a prefetch stage ahead of the
       show-ahead output.
     - Not covered.
   * - R8-S5
     - ``vb_loops`` drives ``o_win_start`` from ``i_valid`` and
       ``i_disarm`` through logic only (``vb_loops_window``). Laid out
       alone, that port-to-port path keeps 20% of the period after the
       port budget, and the hold buffers that the fast-corner repair puts on
       ``i_valid`` for its flop endpoints use up the rest. After clock-tree
       synthesis of ``make pnr BLOCK=vb_loops``, slow-corner setup misses by
       13.2 ps on that one endpoint with parasitics estimated from placement
       (the flow's own clock-tree report gives +3.6 ps). In the full block
       the path runs between units and has no port budget.
     - Minor
     - None yet. A registered ``o_win_start`` (one cycle later, which the
       window capture would have to allow for) or a port budget for this
       path that matches the full block would remove it.
     - Not covered: the layout had not finished routing at the time of
       writing, so the routed figure is missing.
   * - R8-A1
     - One-dimensional mode, 2K 1/4, a -3 dB pre-echo 400 samples ahead
       fading in after lock (R5-1, R7-H1). The grid search sees it at its
       alias, 283 samples after the main path, and without a trial the list
       kept it there while every output read about -1 dB with lock set.
     - Serious
     - The sequencer takes the trial after ``VALUES_1D`` as after
       ``VALUES_GRID``, and ``VALUES_1D`` waits for the pending flag. The
       trial vector is written from the one-dimensional values in the held
       list, and the comparison is the decision error, as in two-dimensional
       mode. The top-level model now also checks that no armed
       one-dimensional list is written without a trial.
     - ``alias_after_lock_1d_2k`` (27 trial results, one moved the list,
       22.39 dB lowest after the snapshot, all 46 outputs bit-exact, seed 1),
       taken off the known failures. ``alias_late_echo_1d_2k`` (a real echo
       400 samples late, 22 trials, none moved the list, 22.03 dB lowest).
       ``seq`` unit test (61 of 104 trials in one-dimensional mode).
   * - R8-A2
     - A rule for one-dimensional mode that compares the two readings on the
       residual of the symbol's own pilots. Every own pilot lies on a
       carrier whose index from the centre is a multiple of 3, where a path
       at τ and one at τ + N/3 give the same phase, so both readings fit the
       own pilots equally. Their residuals differ only through the third of
       a sample by which ``S`` rounds N/3, and the rule could not tell a
       pre-echo from its alias.
     - Serious
     - Not built. The trial compares the decision error on the data
       carriers in both modes, and the loops chapter gives the reason.
     - Worked out, not run.
   * - R8-A3
     - The pre-echo of R8-A1 in one-dimensional mode. Until the trial moves
       the list, tags 24 to 29 leave with lock set at 5.5 to 12.7 dB against
       the sent points (R7-H2 in one-dimensional mode).
     - Moderate
     - None yet. No status bit marks these symbols.
     - ``alias_after_lock_1d_2k`` prints these symbols and does not judge
       them.
   * - R8-A4
     - No register showed that a trial was taken or won (part of R5-9).
     - Minor
     - ``CNT_ALIAS`` counts trial results and ``CNT_ALIAS_WIN`` the results
       in which the trial vector had the smaller decision error. ``TAU_C``
       after a won trial still follows the moved list while the snapshot
       shows the list as found, which stays open.
     - ``alias_after_lock_2k`` (25 and 1), ``alias_after_lock_1d_2k`` (27
       and 1), ``alias_late_echo_2k`` (22 and 0), ``alias_late_echo_1d_2k``
       (22 and 0) and ``alias_pre_echo_400_2k`` (13 and 1) compare both with
       the results that the sequencer reported and with the model's own
       decisions.
   * - R8-A5
     - In one-dimensional mode a symbol that takes the trial adds 23,353
       cycles in 8K, so the one-dimensional peak of ``occupancy_8k_1d``
       (76.6%) would rise to about 81.8% of the 1/32 symbol period. The
       occupancy runs never take a trial (R5-8).
     - Minor
     - None needed by the figure, which stays under 85%.
     - Worked out, not measured.
   * - R8-A6
     - The proposal for R5-5 to take a move back when a later trial loses.
       After a correct move (the pre-echo of R8-A1 at ``MARGIN``, the main
       path 400 samples later) every later list is armed again, because the
       main path lies more than ``S - G`` after the pre-echo, and every one
       of those trials loses by design (25 and 27 results with one win in
       the two tests of R8-A1). The rule would undo every correct move.
     - Serious
     - Not built. Undoing a wrong move needs a trial of the other
       direction, with the earliest group moved ``S`` later, as R5-5
       proposes. R5-4 and R5-5 stay open.
     - Worked out from the trial counts, not run.
   * - R8-V1
     - 2K or 8K 1/8 at 25 dB SNR, one branch, a main path and an echo 171
       (2K) or 683 (8K) samples later, close to N/12. Pilot class ``p``
       (``k mod 12 = 3p``) then sees a channel gain near
       ``1 + a^2 + 2a cos(theta - p pi/2)`` over most of the band, with
       ``theta`` the echo phase at carrier 0, so a wrong class can hold more
       energy than the boosted pilots of the sent one. Over 24 echo phases in
       steps of 15 degrees, the four pilot phases and eight symbols each, a
       wrong class energy beats the runner-up by the slip margin on 189,
       165, 113 and 93 of 768 2K symbols at -3, -6, -8 and -10 dB (205, 164,
       104 and 87 in 8K), and on up to half the symbols of one echo phase.
       Every such symbol is a false slip: the tag jumps, the epoch ends and
       the wrong carriers are taken as pilots while lock stays set. Dividing
       each class by the off-grid carriers of its own ``k mod 4`` (the
       remedy of R6-M4) does not help here, because those carriers lie 4 and
       8 carriers off the class, where the echo has turned by 120 and 240
       degrees. The division then widens the spread of the class gains, and
       with the divisor rule that switches to the mean while the references
       lie within 3/2 the 2K figures rise to 389, 350, 308 and 249 of 768.
     - Serious
     - Mended by the coherent pilot correlation (R10-D2).
     - ``make test-py_phase_echo_n12`` (listed) gives the figures above.
       ``phase_echo_n12_2k`` (CI, listed) sends the -3 dB echo at 210
       degrees, where half the symbols slip in both modes, and judges it as
       the path tests do. It fails: lock is set and held, ``CNT_SLIP`` reads
       12 after 12 outputs, the tags step by 1, 3 and 4, and the outputs read
       -8.0 to 5.1 dB against their best sent symbols (seed 1). With the
       divisor rule merged it fails the same way, without lock.
       ``phase_echo_n12_8k`` (``make long``, listed) sends the 683-sample
       echo and fails with or without the divisor rule: no poll saw lock
       set, ``CNT_SLIP`` reads 11 after 12 outputs, and the outputs read
       -10.6 to 2.8 dB.
   * - R8-R1
     - The alias result of R7-R2 in the cycle of a restart, aimed at it in
       the placement unit test. With an armed list, ``i_alias_done`` and
       ``i_alias_wins`` in the cycle of ``i_clear`` raised ``list_new_r``
       after the clear, made the centre valid without a list and moved the
       earliest tap from 16 to -984, one span earlier. A list that finished
       in the three cycles before a clear could also make the centre valid
       after it, because the steps from a new list to a valid centre were
       not cleared.
     - Minor
     - The alias term of ``list_new_r`` and of the list update is gated
       with ``!i_clear``, and the clear empties the centre steps. The loops
       chapter says so.
     - ``place`` unit test (a winning result in the cycle of a restart gives
       no offer, no centre and no move). It fails on the RTL before the
       change and passes after it. No top-level test aims a result at a
       restart, because the trial's timing there follows from the channel.
   * - R8-R2
     - ``restart_false_acq_taps_2k`` sends seven 8K 1/32 symbols at
       -97.6 ppm ahead of its 2K signal, and no false acquisition took
       place: the 8K signal was never detected and the receiver acquired
       the 2K signal only. A trace of the 8K 1/32 hypothesis showed its
       block peaks at 2\|S\|/E of 0.35 to 0.40 against the good level of
       3/8, so only two peaks in seven were good. The sampling offset moves
       the delayed copy by 8,192 × 97.6 × 10^-6 = 0.80 samples over the 8K
       lag, and for a signal that fills 83% of the band that caps the
       correlation near 0.4 without any noise. Every 8K acquisition near
       ±100 ppm was at risk, although the specification asks for 8K
       acquisition from cold anywhere within ±100 ppm. The test was right,
       the RTL was not.
     - Serious
     - An 8K hypothesis takes a sample as good at ``16 * mag >= 2 * E``
       (2\|S\|/E of 1/4), and 2K stays at 3/8. Noise alone reaches 1/4 over
       the 256 samples of the shortest 8K guard about once in 10^7 samples.
       The front-end chapter gives the rule and its reason.
     - ``restart_false_acq_taps_2k`` (``make long``) now detects 8K at
       29,577 samples, takes the false 8K acquisition, restarts and locks on
       2K, with its 6 outputs after the restart at 19.80 dB lowest, bit-exact
       (seed 1), and is taken off the known failures. With the new level
       ``restart_false_acq_2k`` (18.45 dB lowest), ``lock_forced_8k``
       (18.24 dB lowest) and the four ``gisync`` unit tests pass. The unit
       tests have no sampling offset, and the 8K runs of ``make long`` were
       not repeated with the new level.
   * - R8-R3
     - ``restart_false_acq_1d_taps_2k`` (one-dimensional, tap search on, a
       -3 dB echo 1 sample late, +93.8 ppm) reads two of its six outputs
       after the restart at 14.80 and 14.87 dB against 15 dB, 14.80 to
       16.38 dB in all, every one bit-exact against the model and with a
       best-fit gain of 1.011 to 1.032 at -1.9 to -2.6 degrees. The other
       one-dimensional restart runs with the tap search read 16.29 to
       16.60 dB lowest, and those without it 17.95 to 18.53 dB, so the tap
       search costs about 2 dB in one-dimensional mode on these channels.
       The restart itself is not involved: the cleared state matches a cold
       start in every restart run.
     - Moderate
     - None yet. The cause was not found. The test loads ``LSE_THRESH`` 0
       with ``START`` falling 48 times, so every search runs to the tap cap
       of 32 and commits noise taps (seen in R8-R4), which the
       one-dimensional estimate then fits to 142 pilots. Whether that
       accounts for the loss was not run.
     - ``restart_false_acq_1d_taps_2k`` (``make long``, listed, fails).
   * - R8-R4
     - ``restart_branch_fade_taps_2k_2b`` reads sent symbols 21 to 25 at
       12.60 to 14.01 dB and symbol 31 at 12.46 dB, all bit-exact. A trace
       of every placement list shows two faults. While branch 1 is at full
       power and fading (sent symbols 13 to 20) its search commits 17 to 22
       taps, among them taps at -150 and 363 that are not paths (its paths
       lie within 0 to 128 samples), because ``LSE_THRESH`` is 0 and the
       threshold falls into the noise. The branch still passes the lock
       threshold, so the merged list's earliest tap is -150 and the window
       moves about 170 samples earlier. That is past the room that the
       guard of 256 samples leaves for the 104-sample echo of branch 0, so
       sent symbols 21 to 25 carry interference from the previous symbol.
       After branch 1 is left out, the window comes back (branch 0's
       earliest tap reads 117, 53, then 16), then moves early again by 64,
       66 and 45 samples over three symbols with no early tap in any list
       (earliest 80, 146, 191), which gives symbol 31, and comes back. That
       second swing was not traced. The drift term of the target, taken
       from the timing ramp of the searched symbol, is a candidate, since
       a window move shows up in that ramp.
     - Serious
     - None yet. The window should not follow a tap that lies near the noise
       of its search, and a window move must not be counted again through
       the ramp. Neither was built. The MER bound is not eased, because
       neither fault comes from the fade itself.
     - ``restart_branch_fade_taps_2k_2b`` (``make long``, listed, fails).
   * - R8-R5
     - The restart check compared a cleared field with its cold value only
       after the clear, so a clear that never acted was not seen whenever
       the stale value already equalled the cold one (a window offset of 0,
       a tap count of 0). The data-delay descriptors, the pilot-store valid
       bits and the snapshot state were not compared, and each probe
       repeated the compare-and-report line for every field.
     - Minor
     - Each probe lists its cleared fields once, in a function called with
       the stale values at the clear and compared after it. The end of a
       run reports how many cleared fields held a stale value other than
       the cold one at least once, and names the others (19 of 47 in
       ``restart_cut_2k``, the tap and alias fields among them, because
       that test runs without the tap search). A new probe checks that the
       data delay hands each descriptor to the output pass in the order
       written since the last clear, with tag and epoch, so no slot of an
       earlier acquisition is read. The pilot-store valid bits and the
       snapshot state are still not compared.
     - ``restart_cut_2k`` (64 data-delay comparisons), ``restart_cut_taps_2k``
       (68, and 40 of 47 cleared fields exercised, the window offset at
       arming and the tap list among them), ``restart_false_acq_2k`` and
       ``restart_false_acq_taps_2k`` pass with the new check, with no
       difference. The other restart runs were not repeated with it. The
       planted faults on restart clears M59 (sampling-loop gear, by an RTL
       assertion), M60 (noise average), M62 (sequencer issue) and M63
       (tap-estimator clear pending) are killed by ``restart_cut_2k`` or
       ``restart_cut_taps_2k``, the last three by this check. M61 (the
       guard correlator's sample pass left running) survived, so the check
       now also compares each correlator's sample pass and fill count after
       a restart, and kills it (``restart_cut_2k`` still passes, 30 of 49
       cleared fields exercised).
   * - R8-C1
     - Nine planted faults were drawn on a branch with line ranges aimed at
       the continual-pilot vote, the lock floor, the fallback rule and the
       noise correction. Eight were killed (``level_tone_cut_2k``,
       ``level_fade_frame_2k``, ``level_tone_start_2k``, ``fallback_2k``,
       ``fallback_grid_2k``, ``noise_2k_64qam_10``). The one that cuts the
       quadrant-1 vote value of ``vb_pilot_meas`` to 23 bits survives
       ``level_tone_start_2k``. The imaginary part of the pilot correlation is
       a difference of two products of 18-bit values, shifted down by 13 with
       rounding, so it stays within ±(2^22 - 16), and the top bit of the
       24-bit ``z_im_r`` always equals its sign. The cut is therefore the
       identity and no test can kill it.
     - Minor
     - None yet. Both waivers of the planted-fault table are used, so the
       nine rows were not added to ``dv/mutants/table.tsv`` in this landing.
       They join it with an equivalence proof once the waiver count allows
       it, or with a design that needs no 24th bit there. ``z_im_r`` could be
       narrowed to 23 bits (``z_re_r`` cannot, because it reaches 2^22 when
       both values sit at the negative corner), but this was not done.
     - Worked out by hand, not proved with eqy. The vote, the lock floor,
       the fallback and the noise correction have no row in the table.
   * - R8-M1
     - A pilot-phase rule built on a branch for the echo exactly N/4 late
       (R6-M4, R7-M1, R7-M2): while the four off-grid references lie within
       3/2 of each other every class is divided by their mean, otherwise
       each class by its own reference. It gave the sent class on all 1,152
       echo symbols at -3 and -16 dB in 2K and 8K and no slip by the margin
       in flat 2K at 0 and 1 dB SNR (``py_phase_margin`` passed on the
       branch).
     - Serious
     - Not merged. Behind an echo near N/12 (R8-V1) the references move
       against the class gains, and a wrong class wins by the margin on 389
       of 768 symbols at -3 dB in 2K against 189 with the class energies
       alone. A rule that divides each class by its own energy in the three
       previous symbols was proposed by the review (R8-W5).
     - ``py_phase_echo_n12`` (listed) on the branch. ``tap_far_path_8k``
       (``make long``, listed).
   * - R8-M2
     - R7-M4. Before the first list the grid search ends at ``BACKOFF + G +
       1`` and a late echo past it is seen ``S`` earlier. On a branch the
       first centre was raised by ``G/32`` (764 in 8K 1/4, 204 in 2K 1/4).
       With it and R8-M1 ``tap_far_path_8k`` locked on 8K after the 2K detour
       with both paths at their own delays (13.4 to 17.4 dB), and still
       failed its list check because its snapshot wait counts the 2K
       outputs.
     - Serious
     - Not merged. A pre-echo 618 to 681 samples early in 8K (154 to 169 in
       2K) is then first seen at its alias (R8-W8), and the branch rewrote
       the grid-centre rule in a way that conflicts with the placement search
       (R8-W4).
     - ``tap_far_path_8k`` (``make long``, listed).
   * - R8-M3
     - On the same branch, ``tap_far_path_8k`` with a longer signal at seed
       2: the guard correlator holds the echo, the main path lies about
       2,032 samples before ``BACKOFF`` and is seen at its alias near 699, so
       the first list reads the pre-echo as a late echo. Lock is set and
       every output reads -2.85 to -3.39 dB. The alias trial arms only when
       ``g - r >= S - G`` (683 in 8K 1/4), and paths exactly ``G`` apart
       leave 682.67 before rounding.
     - Serious
     - None yet. The arming would need a tolerance of a sample or two, or the
       first search a wider span. This is data corruption with lock set.
     - Not covered on this tree (the test ``tap_far_path_detour_8k`` is on
       the branch).
   * - R8-P1
     - A placement search at ``TAP_CAP`` 0 (R7-P1) rebuilt on a branch with a
       per-symbol budget (run only where ``age + B + (P >> k) <= 2P``), the
       alias trial at cap 0 before the estimate centre follows a list, and
       the guard correlator's placement kept in one-dimensional mode
       (R7-P2, R7-P3). The six ``path*_2k`` runs pass again, but at the tests'
       input rate of one sample per 10 cycles no 2K symbol with ``ITER_CAP``
       48 affords the search, so ``rand_2k_e`` and ``rand_2k_g`` keep their
       losses. ``place_search_2k`` places every symbol at one sample per 20
       cycles (5,628 cycles each, 23.27 dB lowest).
     - Serious
     - Not merged. A symbol that takes the trial at cap 0 is equalized from
       its placement list as found, at most eight taps, so in
       ``alias_place_2k`` the output fell from 26.7 to 27.3 dB to 16.1 to 16.8
       dB once a pre-echo arrived at the reset cap. The review found more
       faults at cap 0 (R8-W1 to R8-W3, R8-W9, R8-W11), and the branch
       conflicts with the one-dimensional trial in the sequencer and loops.
     - ``tap_reject_2k``, ``rand_2k_e`` and ``rand_2k_g`` (listed).
   * - R8-H1
     - R7-H4 traced in the float model on the recorded carriers of
       ``highway_echo_1d_2k``. The timing loop leaves every path about 0.15
       samples off the sample grid, each path then needs several integer
       taps, and the 33-word kernel leaves their 1/D tails in the residual.
       With the paths moved onto whole samples the same algorithm reads 7.90
       dB under the noise and meets every bound. The same sinc sidelobes under
       a ``START`` of 3% of a unit path are the residual near -26 dB of R7-N2
       (``noise_2k_64qam_30``).
     - Serious
     - Built on a branch and not merged: a 129-word kernel and ``START`` set
       from the noise estimate took ``highway_echo_1d_2k`` from 67 to 2
       symbols under their bound (by 0.04 dB at most) and the noise estimate
       at 30 dB from 4.17 to 1.13 dB over the noise, but it fails
       ``py_float_model`` (arithmetic loss 0.68 dB on ``guard_end_8k``
       against 0.5 dB), and its occupancy (worked out at 83.7% for
       ``occupancy_8k_1d``) and synthesis were not measured.
     - ``highway_echo_1d_2k`` and ``noise_2k_64qam_30`` (listed).
   * - R8-W1
     - Review of R8-P1: in one-dimensional mode at ``TAP_CAP`` 0 the
       sequencer and loops chapters of the branch disagreed on the estimate
       that equalizes (the two-dimensional grid or the own-pilot centre).
     - Serious
     - R8-P1 is not merged. A rebuild must state it once.
     - None (worked out from the changed chapters).
   * - R8-W2
     - Review of R8-P1: in one-dimensional mode at cap 0 a list made in
       two-dimensional mode is never emptied, so the window and own-pilot
       centre stay on it after the path it came from is gone (2K 1/4, an
       echo 250 samples after a lost main path read at its alias).
     - Serious
     - R8-P1 is not merged. The list would have to be emptied while the
       copied cap is 0 in one-dimensional mode.
     - None (worked out from the changed chapters).
   * - R8-W3
     - Review of R8-P1: a channel that arms every list is equalized from
       at most eight placement taps at cap 0 (8K 1/4, twelve cluster paths
       and an echo 1,600 samples late: MER about 8.8 dB). Seen in a run as
       R8-P1.
     - Serious
     - R8-P1 is not merged. The trial would decide only, and ``REINTERP``
       equalize the output.
     - ``alias_place_2k`` on the branch.
   * - R8-W4
     - Review: the branches of R8-M2 and R8-P1 rewrite the grid centre
       before a list differently, and merged as written either brings back
       the alias that R8-M2 removes.
     - Serious
     - Neither is merged. One rule with no cap condition is proposed.
     - None.
   * - R8-W5
     - Review of R8-M1: behind an echo near N/12 the per-class references
       anti-correlate with the class gains. Confirmed and found on this tree
       too (R8-V1).
     - Serious
     - R8-M1 is not merged. The review proposes dividing each class by its
       own energy in the three previous symbols, in which the sent class
       carried no scattered pilots.
     - ``py_phase_echo_n12``, ``phase_echo_n12_2k`` (listed).
   * - R8-W6
     - Review: the alias trial needs T1 on every branch, so a dead branch or
       one whose search falls back blocks it for good (R5-3, R7-F5), in both
       modes now that the trial runs in one-dimensional mode.
     - Serious
     - None yet. T1 would be required only on the branches that formed the
       list.
     - None.
   * - R8-W7
     - Review: a pre-echo transmitter with two paths about 10 samples apart
       gives an aliased cluster wider than the 15 samples the trial groups,
       so the list is not armed and the pre-echo stays at its alias with lock
       set (2K 1/4, paths at -400 and -390).
     - Serious
     - None yet. The group would be formed after the largest gap between
       sorted taps instead of a fixed width. The loops chapter states the
       15-sample limit.
     - None.
   * - R8-W8
     - Review of R8-M2: the wider first span sends pre-echoes 618 to 681
       samples early (8K) to the trial.
     - Moderate
     - R8-M2 is not merged.
     - None.
   * - R8-W9
     - Review of R8-P1: its bound assertions include ``EQ_OUT``, which
       output backpressure stretches, so they can fire in a legal run.
     - Moderate
     - R8-P1 is not merged. The bound would leave out the cycles that wait
       on ``tready``.
     - None.
   * - R8-W10
     - Review: no occupancy run takes the alias trial, so the one-dimensional
       peak with a trial (about 81.8%, worked out) is not measured.
     - Moderate
     - None yet. A late echo past ``S - G`` in the occupancy channels would
       arm every list.
     - None.
   * - R8-W11
     - Review of R8-P1: the placement cap of eight commits takes the
       strongest picks, so a weaker earliest path (a -7.5 dB pre-echo behind
       nine cluster paths) is never placed.
     - Moderate
     - R8-P1 is not merged.
     - None.
   * - R8-W12
     - Review of R8-M1: its chapter named continual pilots off the grid as a
       cause of reference spread, which cannot occur.
     - Minor
     - R8-M1 is not merged.
     - None.
   * - R8-T1
     - The history rule, tried as a fix for R8-V1 and rejected. Each class
       energy is divided by the same class's energies summed over the three
       symbols before, ``D[p] = E[n-1][p] + E[n-2][p] + E[n-3][p]``, and
       classes are compared by cross-multiplication with the 5/4 margin.
       Over those three symbols the sent class carried no scattered pilots
       and every other class carried them once, so on a channel that holds
       still the sent class reads about 0.59 against 0.26 whatever its own
       gain. Behind a static echo it takes no false slip, 171 or 683 samples
       late at -3 to -10 dB or N/4 late at -3 dB (0 of 768 in each case, the
       class energies 83 to 224). It fails in three places. In 8K the echo
       turns by 36 degrees per symbol at 100 Hz against the main path, and
       the history then gives 391, 254, 208 and 145 false slips of 768 at
       -3, -6, -8 and -10 dB, against 211, 153, 114 and 88 with the class
       energies (2K: 1 of 768 at -3 dB, with the sent class unclear on 265).
       After one lost symbol the history no longer matches the sent
       sequence, and a wrong class wins by the margin on 2 of 50,000 flat 2K
       symbols at 0 dB SNR and 3 at 1 dB. At 10 dB the real slip after a
       lost symbol is clear on only 41,508 of 50,000. Histories of one and
       two symbols, tried in a probe that was not kept, also fail in 8K at
       100 Hz (195 and 379 false slips of 768 at -3 dB).
     - Serious
     - None. R8-V1 was mended another way (R10-D2).
     - ``make test-py_phase_echo_n12`` (listed) gives the figures above next
       to those of the class energies. No RTL or model was changed.

   * - R9-D1
     - 2K 1/4, 64-QAM, one flat path at 16, ``TAP_CAP`` 8. Every grid search
       falls back (``LSE_THRESH`` 0, ``FALLBACK.LEVEL`` 1) or none commits
       (``ITER_CAP`` 0), or ``TAP_CAP`` is written in mid-frame. The kept
       estimate was interpolated around the grid centre clamped to 188,
       172 samples from the path, and read 19 dB against 28.4 dB.
     - Serious
     - ``INTERP`` while the copied tap cap is 0, ``REINTERP`` and
       ``REINTERP_DD`` take the unclamped centre in both modes. Only the grid
       interpolation for the search, the searches and the tap values keep
       the grid centre.
     - ``fallback_centre_2k``, ``search_empty_centre_2k``,
       ``place_centre_2d_2k`` (``make long``), ``seq`` unit test.
   * - R9-D2
     - 2K 1/4, ``TAP_CAP`` 0, locked at ``BACKOFF`` 16, then ``BACKOFF``
       written as 205. The loops handed out the live back-off as the centre,
       so the symbols already captured with the path at 16 were interpolated
       around 205 and read 19.0 to 19.2 dB with lock set.
     - Serious
     - The back-off centre is held as the window offset plus the guard
       correlator's start sample and handed out relative to the oldest kept
       symbol, as list centres are. ``TAU_C`` follows the window.
     - ``backoff_move_2k``, ``place`` unit test.
   * - R9-D3
     - 2K 1/32, two paths 20 samples apart, ``TAP_CAP`` 8, windows dropped by
       a slow downstream at 10 Msps or by a fast input. A symbol alone in its
       epoch has only its own pilots on the third-carrier grid, the search
       committed images at multiples of N/12, the window walked onto them and
       every kept symbol left wrong with lock set.
     - Serious
     - The grid search runs only when four consecutive stored symbols around
       the output symbol share its epoch. Any other symbol on the tap path is
       interpolated from its own pilots around the unclamped centre and
       leaves the list, the window and the centres alone. The model checks
       every grid search against the rule.
     - ``tap_drop_slow_out_2k``, ``tap_drop_fast_in_2k``,
       ``tap_drop_fast_in_1d_2k``, ``tap_drop_fast_in_2k_2b``, ``seq`` unit
       test.
   * - R9-D4
     - 2K 1/8, three path groups, ``TAP_CAP`` 8, decision-directed pass on,
       ``SEARCH_WIN`` narrowed to 64 after lock, or 2K 1/4 with the echo
       145 to 198 samples late and a span that holds the echo but not the
       main path. The first commit of the decision-directed search replaced
       the grid list, and every symbol matched no sent symbol with lock set.
     - Serious
     - The full-density search starts from the grid estimate, keeps the grid
       taps outside its span (zero values, counted against ``TAP_CAP``) and
       the values step estimates them again. The worst case adds at most 67
       cycles a symbol by reasoning.
     - ``dd_span_2k``, ``dd_span_g4_2k``, ``dd_span_2k_2b``, ``tapest`` unit
       test. The same loss remains when the grid search commits nothing or
       falls back (known issues).
   * - R9-D5
     - Two branches at 15 and 30 dB SNR, locked. Branch 1 steps down 13 dB at
       once and stays the better branch. The floor's recent power followed
       only symbols that passed the floor, so branch 1 never passed again and
       the output read 13.5 to 14.0 dB from branch 0 alone. One branch lost
       lock eight symbols after such a step.
     - Serious
     - The recent power follows every symbol whose ratio and vote pass, the
       floor aside. A branch fails the floor on at most the smallest ``k``
       symbols with ``15·P·2^k >= A - P`` (one symbol after a fall of 12 to
       14.9 dB).
     - ``branch_step_2k_2b``, ``level_fade_step_2k``, ``loops`` unit test.
   * - R9-D6
     - 2K 1/8 or 1/4, ``TAP_CAP`` 0, ``BACKOFF`` 16. The channel steps 20
       samples to G/8 earlier and stays. The guard correlator's dead band of
       G/8 kept the schedule, and the window stayed inside the next symbol
       (10 to 14 dB with lock set).
     - Serious
     - An early group mean beyond the smaller of the band and ``BACKOFF``
       moves the schedule. Late means keep the G/8 band.
     - ``early_step_2k_g8``, ``early_step_2k_g4``, ``gisync`` and
       ``gisync2`` unit tests.
   * - R9-D7
     - 2K 1/32, one flat path, ``BACKOFF`` moved, then two windows dropped in
       a row. The first pilots of the new epoch replaced the latest pilots
       that the last symbols of the old epoch still needed, and up to 262 of
       569 grid positions were left invalid (22.1 dB against 28.5 dB).
     - Serious
     - A store writes every slot stored since the last symbol of its pilot
       phase, and the reader takes the first later-stored symbol of each
       phase as the writer.
     - ``epoch_drop_2k``, ``epoch_drop_2k_g16_2b``, ``tint`` unit test.
   * - R9-P1
     - A continual-pilot or TPS table write with an entry from 6,817 to 8,191
       completed without ``pslverr`` and was stored.
     - Minor
     - A range compare is registered beside the grid check in the setup
       phase, for both tables.
     - ``regs_tables``, ``regs_tables_2b``, ``refmodel`` unit test.
   * - R9-P2
     - A table write whose access phase was held into reset landed in every
       table, while the master never saw ``o_pready``.
     - Serious
     - The access decode is gated with ``i_rst_n``, so no write, read, clear
       or snapshot request acts in reset.
     - ``regs_reset_write``, ``regs_reset_write_2b``.
   * - R9-P3
     - ``ap_stable_access`` stopped the simulation on a legal read whose
       ``pwdata`` changed during the access.
     - Minor
     - Write data is checked for stability only in write accesses
       (``ap_stable_write_data``). The testbench's APB driver now changes
       ``pwdata`` in every cycle of every read.
     - Every test that reads a register, for example ``regs_reset``.
   * - R9-W1
     - Review of R9-D1: 2K 1/4, 2D, a path at 16 and a -6 dB echo at 416,
       ``TAP_CAP`` 1 (or a threshold that leaves the echo out), every grid
       search falls back. The list holds the path alone, so the kept
       estimate is now interpolated around 16, and the echo, 400 samples
       from that centre, comes out at its alias near -267 (about 3 dB MER
       with lock set). Around the clamped centre 188 both paths were held.
     - Moderate
     - None. The kept estimate is now the estimate of the same receiver
       with ``TAP_CAP`` 0, which centres on the back-off and aliases this
       echo the same way, while the clamped centre lost 9 dB on every
       single path at a 1/4 guard (R9-D1). A rule that knows of paths the
       list missed was not found.
     - Not tested (known issues).
   * - R9-W2
     - Review of R9-D4: 2K 1/4, a path at 16 and a -3 dB echo at 176,
       ``SEARCH_WIN`` 300, decision-directed pass on, and a grid search that
       falls back or commits nothing. No grid estimate is kept, the
       full-density search commits the echo, its first commit replaces the
       list, and the symbol leaves equalized by the echo alone with lock
       set.
     - Serious
     - Right after a grid search that left no estimate, a full-density
       search whose span is narrower than the grid span does not scan and
       commits nothing, so ``REINTERP_DD`` keeps ``H_interp``.
     - ``dd_span_fallback_2k``, ``dd_span_fallback_2k_2b``, ``tapest`` unit
       test (``narrow_after_fade_2k``).
   * - R9-W3
     - Review of R9-D4: 2K 1/4, one path at 16, 30 dB, ``SEARCH_WIN`` 300 and
       a decision-directed threshold near -40 dB. The path is kept with a
       zero value, so its tails inside the span (-37 to -40 dB at 43 to 55
       samples) meet no tail bound and are committed as ghost taps, and the
       values job, strongest first, visits the kept path last. By reasoning
       the ghosts cap the MER near 33 dB (about 1.8 dB lost at 30 dB).
     - Moderate
     - None yet. Holding each kept tap's grid magnitude for the tail bound
       and the values order, or subtracting the kept taps before the scan,
       would remove it.
     - Not tested (known issues).
   * - R9-W4
     - Review of R9-D5: with the vote off (``LOCK_VOTE`` 0, a legal value)
       one branch loses its signal but keeps a tone on a continual pilot 20 dB
       under the former pilot power. The tone passes the ratio, the recent
       power follows it down within three symbols, and lock holds on the tone
       with no signal. With the vote on, a tone branch that passes the 7/16
       vote by chance (about 6.4·10^-3 of its 2K symbols) walks the recent
       power down and then enters the sums about once in 156 symbols.
     - Serious
     - A symbol that fails the floor moves the recent power only when at
       least three quarters of its continual pilots vote, a fixed share that
       a tone reaches with about 5·10^-12 per 2K symbol. A signal whose pilots
       vote under three quarters after a fall of more than 12 dB is no longer
       followed (known issues).
     - ``level_tone_drop_2k``, ``loops`` unit test. The vote-on case is
       shown by calculation only.
   * - R9-W5
     - Review of R9-D5, text only: the loops chapter said the floor follows
       a steady fall of up to 3.3 dB per symbol, but with the recent power
       halved towards each new value it follows only falls under 2.75 dB per
       symbol, and the bad run after a step is one symbol longer than the
       chapter counted.
     - Minor
     - The chapter gives 2.75 dB and the run of ``k + 1`` symbols.
     - None (text).
   * - R9-W6
     - Review of R9-D4 and R9-D6, text only. The tail-bound section named
       only the search's own commits while the kept-tap section said the
       bound sums over the whole list. The front-end chapter's sentence that
       the window opens ``BACKOFF`` samples before each start holds only
       while the guard correlator places the window, and its step test
       allows a start up to G/32 after the first useful sample, while the
       rule itself leaves a residual of up to ``BACKOFF``, so after a step
       the window can open at the first useful sample with no margin (a
       56-sample step moved the window by 40).
     - Minor
     - The tail-bound section now says which taps it sums. The window text
       and the residual margin are unchanged.
     - ``early_step_2k_g8``, ``early_step_2k_g4`` (the margin is not
       checked).
   * - R9-S1
     - Every unit laid out alone took the block's port budget of 40% of the
       period on each side of every port. Between two units that gives a path
       120% of the period, and a path from port to port through a unit (the
       sample valid of ``vb_ingress`` through ``vb_loops`` and ``vb_seq`` into
       the sample buffer of ``vb_fft``) adds its own share, so the unit
       layouts did not show that the assembled block closes.
     - Serious
     - Every signal between units has one settle time in the SDC. The driving
       unit must settle it by then and the receiving units take it from
       then, so a path through any number of units is given one period.
       Unlisted signals settle at half the period, so an unlisted
       feed-through fails in its own unit. The README says what a unit layout
       times and what it does not.
     - ``make synth BLOCK=vb_<unit>``, ``make pnr BLOCK=vb_seq``,
       ``make pnr BLOCK=vb_dd``. The transform-memory request chain misses
       its budgets (known issues).
   * - R9-S2
     - The SDC had no clock uncertainty, input drive or output load, so the
       sign-off figures were taken with an ideal clock edge, ideal port
       drivers and no load.
     - Serious
     - 50 ps of setup and 15 ps of hold uncertainty, a BUFx2 on every input
       and 3.898 fF on every output, the platform's own synthesis drive and
       load. The layouts of ``vb_seq`` and ``vb_dd`` were made again with
       them.
     - ``make pnr BLOCK=vb_seq``, ``make pnr BLOCK=vb_dd``, ``make synth``.
   * - R9-S3
     - The synthesis timing declared every path from ``i_rst_n`` false,
       because the reset net is buffered only at placement. ``vb_top`` is
       never laid out, so the reset-to-port paths of the block and the reset
       distribution of the assembled block were timed by no run.
     - Serious
     - No exception. Before timing, ``syn/timing.tcl`` buffers the reset net
       into a tree of BUFx4 cells of 16 loads, and it times the worst reset
       path once more behind a repeated wire across an estimated core. The
       summary fails when a reset figure is missing.
     - ``make synth``. The reset distribution misses with the wire estimate
       (known issues).
   * - R10-D1
     - 2K 1/4, 16-QAM, one-dimensional, a path at 0 and a -4 dB echo 180 to
       300 samples later, ``TAP_CAP`` 8, ``LSE_THRESH`` 0 and
       ``FALLBACK.LEVEL`` 1. Every grid search fell back, the own-pilot
       interpolation that replaced its taps holds a path only within N/24 of
       its centre, and every output matched no sent symbol (1.8 dB, then
       about -5.6 dB) with lock set.
     - Serious
     - A one-dimensional search, grid or full-density, with a tap N/24 or
       more from the unclamped centre that ``REINTERP`` would use does not
       fall back and keeps its taps (tap estimator chapter, "Taps beyond the
       own-pilot reach").
     - ``fallback_1d_echo_whole_2k`` (24.78 dB lowest), ``fallback_1d_near_2k``
       (every search with taps still falls back), ``tapest`` unit test.
       ``fallback_1d_echo_2k`` keeps its taps but reads 13.30 to 13.97 dB, as
       it does with the fallback off (listed).
   * - R10-D2
     - 2K 1/8, ``TAP_CAP`` 0, a -1 to -3 dB echo at 2,048/12 samples. Every
       carrier of one pilot class sees the same gain, the class energies
       followed the channel, and 8 to 11 of 12 outputs slipped with lock set
       (R8-V1).
     - Serious
     - The measurement sums per class each grid carrier times the conjugate
       of the one 12 carriers below, with both reference signs. The loops take
       the class with the largest ratio of that magnitude to its energy when
       it beats the runner-up twice over and holds 2/5 of its energy, and
       the class energies otherwise (pilot and loops chapters).
     - ``phase_echo_n12_2k`` (no slip, bit-exact), ``phase_echo_n12_turn_2k_2b``,
       ``loops`` and ``pilot`` unit tests, ``py_phase_echo_n12``,
       ``py_phase_margin`` (0 false slips in 200,000 flat symbols at 0 dB).
   * - R10-S1
     - The transform-memory request chain from ``vb_eq`` through ``vb_dd`` and
       the select of ``vb_seq`` into ``vb_fft`` missed its unit budgets
       (``vb_eq`` -80.0 ps, ``vb_dd`` -383.8 ps before placement), and
       ``vb_dd`` gated its request valid with the reset, the worst path of
       the full build (-272.2 ps). ``vb_tint`` gated its pool enables with
       the reset.
     - Serious
     - ``vb_eq`` decides each fetch a cycle ahead, ``vb_dd`` keeps a
       registered write-due flag and queue head, and neither ``vb_dd`` nor
       ``vb_tint`` gates a request or RAM enable with the reset. Every source
       is reset at the same edge as the receiving logic, so a request in the
       first reset cycle reaches no bank. The settle times were rebalanced
       with the same sum, the client valid at 29.5% of the period.
     - ``make synth BLOCK=vb_eq`` (+67.1 ps), ``BLOCK=vb_dd`` (+108.2 ps),
       ``BLOCK=vb_seq`` (+48.2 ps), ``BLOCK=vb_tint`` (+58.5 ps),
       ``make pnr BLOCK=vb_seq`` (+4.0 ps) and ``BLOCK=vb_dd`` (+16.1 ps), and
       ``ap_fetch_rule``, ``ap_can_write`` and ``ap_head_current`` in every
       test. The ``dd`` unit test now accepts a write in the first reset
       cycle only.
   * - R10-S2
     - Fast-corner hold before clock-tree synthesis: ``i_paddr`` and
       ``i_pwdata`` reached the pins of the coefficient, sign and snapshot
       memories in the same cycle (-35.1 ps on 1,008 endpoints of the full
       build), under the macros' 50 ps hold time.
     - Serious
     - ``vb_regs`` takes the table and snapshot request in the setup phase,
       starts a read from a registered strobe and writes a table in the
       second access cycle. The APB timing at the ports is unchanged.
     - ``make synth BLOCK=vb_regs`` (no port path to a macro pin left),
       ``regs_tables``, ``regs_reset_write``, ``regs_reset_traffic``.
   * - R10-S3
     - The synchronous reset had to reach every flop of the assembled block
       from the pin in one cycle: -1,107.5 ps on 13,416 endpoints behind a
       repeated wire across the estimated core, and ``i_rst_n`` to
       ``o_pready`` -4.0 ps because the pin net fed the whole tree.
     - Serious
     - ``vb_reset_pipe`` registers the reset at the pin and once per unit, so
       every unit enters and leaves reset two cycles after ``i_rst_n``, all
       together. The ports are closed while ``i_rst_n`` is low and until
       every unit has taken the reset, and an access held across it is served
       when they open. ``syn/timing.tcl`` times the pin, the core wire to the
       unit registers and a wire across each unit. The unit SDC takes the
       reset at the register's clock-to-output.
     - ``reset_ports``, ``reset_ports_2b``, every reset test, ``make synth``
       (port +141.9 ps, core wire +831.9 ps, unit wires +581.0 ps or more,
       the pin register's hold -0.4 ps before the clock tree).
   * - R10-S4
     - ``vb_tapest`` missed its unit budget by 51.4 ps (``i_mode`` into the
       fallback limit), and ``vb_pilot`` by 165.0 ps (``i_ext_data`` through
       the walker select into the previous-symbol rank).
     - Moderate
     - Both units take the mode and the extraction kind from copies made at
       the job start, which the sequencer holds for the job anyway.
     - ``make synth BLOCK=vb_tapest`` (+55.6 ps), ``make synth BLOCK=vb_pilot``
       (+118.4 ps, with the position tables settled early as well).
   * - R10-W1
     - Review of R10-D2 with a floor of 1/4: 2K, two equal paths N/24
       apart. The sent class sums to about zero, a data class with only 142
       pairs reached the floor and twice the runner-up, and 33 of 80,000
       symbols at 30 dB (19 of 40,000 at 10 dB) decided a wrong phase as
       clear, where the energies took none.
     - Serious
     - The floor is 2/5 of the class energy (0 wrong in 80,000 in the
       reviewer's check, and in 50,000 in ``py_phase_echo_n12``).
     - ``py_phase_echo_n12``, ``loops`` unit test.
   * - R10-W2
     - Review of R10-D2: 2K, a -1.5 dB echo at N/12, 10 dB SNR. The sent
       class is 18 dB under the others, too weak for the coherent floor, the
       energies decide and take a wrong class on 1,369 of 2,000 symbols of
       phase 2 (379 of 500 in 8K, 10 of 2,000 at 15 dB). The class energies
       alone fail the same way.
     - Serious
     - Mended by the refusal of energy winners that rest on the channel's
       gain per class (R11-D3).
     - ``phase_echo_low_snr_2k``, ``py_phase_tracking``.
   * - R10-W3
     - Review of R10-D1: a dense cluster within N/24 of the centre and one
       -40 dB commit beyond it, a noise pick or a ghost of a cluster wider
       than about 140 samples (652 in 8K). The one weak tap blocks the
       fallback, and the search keeps a tap estimate that the fallback exists
       to replace.
     - Moderate
     - None yet. Only taps with a share of the energy, or outside the
       kernel of an in-reach tap, should count. Listed.
     - None (worked out from the tap estimator chapter).
   * - R10-W4
     - Review of R10-D1: the full-density search replaces the grid list at
       its first commit and tests only its own taps. If it ends before it
       finds the grid's echo beyond the reach again and then falls back,
       ``REINTERP_DD`` shows the echo at its alias.
     - Minor
     - None yet. Listed.
     - None (worked out from the tap estimator chapter).
   * - R10-W5
     - Review of R10-D2: with every class at zero (a silent window, or
       carriers under 64 LSB) both coherent tests read 0 >= 0 and phase 0 is
       clear.
     - Minor
     - None. The energy rule does the same, and a symbol that no branch
       passes for lock is never taken as a slip.
     - None (worked out from the loops chapter).
   * - R10-W6
     - Review of R10-D2, text only: the pilot chapter gave the ratio of the
       sent class at noise equal to the pilots' power as 16/25, which is the
       figure for noise at the data power.
     - Minor
     - The text was corrected.
     - None (text).
   * - R10-W7
     - Review of R10-S2: the table read strobe is registered in the setup
       phase while the outcome is decided from ``STATUS.STOPPED`` a cycle
       later, so a refused read might take the sign RAM from the receiver,
       or an accepted one might find no read.
     - Minor
     - No fault. The sign and coefficient RAMs take address and enable from
       the running state of the cycle in which they are read, so a refused
       read reads the receiver's address and an accepted one its own.
     - ``regs_tables``, ``regs_reset_write``.
   * - R10-W8
     - Review of R10-S2 and R10-S3: what an APB access that spans the end of
       reset does was not specified, nor whether the setup-phase registers
       are reset.
     - Moderate
     - The interface specification gives the outcome of every such access
       (closed ports, a held access served when they open, a write decided
       before the reset lands), and the capture registers take the request
       in every cycle that shows a setup phase to ``vb_regs``, which is every
       closed cycle, because only the enable is held back.
     - ``reset_ports``, ``reset_ports_2b``, ``regs_reset_write``.
   * - R10-W9
     - Review of R10-S3: ``vb_regs`` decides writes from its own reset,
       which comes two cycles late, so a write could be decided in a closed
       cycle.
     - Moderate
     - The enable into ``vb_regs`` is gated with the open ports, so no
       decision is taken in a closed cycle.
     - ``reset_ports`` (writes abandoned in reset change nothing).
   * - R10-W10
     - Review of R10-S3 with R10-S2: gating ``PSEL`` would leave the setup
       capture stale, and a held access would act on the previous address.
     - Serious
     - Only ``PENABLE`` is gated, so the capture sees a setup phase in every
       closed cycle of a held access.
     - ``reset_ports`` (accesses held across reset land on their own word).
   * - R10-W11
     - Review of R10-S3 with R10-S2: a table read held across a reset would
       return the word the receiver read last.
     - Moderate
     - As R10-W10: the read strobe follows the setup phase seen in the last
       closed cycle, and the receiver is stopped after reset, so the RAM is
       read at the request's own address.
     - ``reset_ports`` (reads held across reset).
   * - R10-W12
     - Review of R10-S2: the register chapter let a table write decided in
       the first access cycle land when reset came in the second, while the
       interface said an access in reset changes nothing.
     - Moderate
     - The interface specification states that such a write lands although
       the master sees no ``PREADY``.
     - Not tested at the top level.
   * - R10-W13
     - Review of R10-S3: the APB stability checks of ``vb_regs`` were
       disabled only by its own, later reset, so a master reset with the
       block that leaves its access in a closed cycle fired them.
     - Moderate
     - Every bus check pauses while the ports are closed.
     - ``regs_reset_traffic``, ``reset_ports``.
   * - R10-W14
     - Review of R10-S3, text: the status outputs in the first closed cycle
       and the cycle of the first ``PREADY`` after a setup in a closed cycle
       were not stated.
     - Minor
     - The interface specification gives a table of every output in closed
       cycles and an example with cycle numbers.
     - ``reset_ports`` checks every cycle against it.
   * - R10-W15
     - Review of R10-S3, text: the first cycle in which the input slot opens
       after reset was not stated.
     - Minor
     - None yet. ``reset_ports`` checks only that ``o_s_axis_tready`` is low
       while the ports are closed.
     - ``reset_ports``.
   * - R10-W16
     - Review of R10-S2, text: which cycle's ``STATUS.STOPPED`` decides a
       table access was not stated.
     - Minor
     - None yet (see R10-W7 for the RAM side).
     - None.
   * - R10-W17
     - Review of R10-S1, text: the data-path chapter says a ``vb_dd`` write in
       the first reset cycle reaches no bank, which rests on registers of
       ``vb_fft`` that the FFT chapter does not name.
     - Minor
     - None yet. The outcome is harmless either way, because the transform
       memory keeps nothing across a reset.
     - ``dd`` unit test.
   * - R11-D1
     - 2K 1/8, 16-QAM, 30 dB, ``TAP_CAP`` 8, paths 0.9 at 0 and 0.45 at 155
       to 217 samples, input at 10 Msps and an output that takes a carrier
       one cycle in 141, so about every other window is dropped. A kept
       symbol alone in its epoch ran no grid search and was interpolated from
       its own pilots, which do not hold paths that far from the centre, and
       6 of 8 outputs matched no sent symbol with lock set.
     - Serious
     - A symbol on the tap path without a whole grid takes the held tap list,
       shown in its own window, with values from its own pilots (12
       sweeps), and writes and transforms the vector. A branch without a
       list, or whose list came from a search that fell back, keeps the
       own-pilot interpolation (sequencer chapter, "Whole grids", and tap
       estimator chapter). R11-D2 makes such symbols rare.
     - ``seq`` and ``tapest`` unit tests. Since slips keep the epoch
       (R12-D1) no top-level test has such a symbol.
   * - R11-D2
     - The case of R11-D1 at ``TAP_CAP`` 0. Every kept symbol was alone in
       its epoch and interpolated from a grid filled by holding its own
       pilots, which repeats every 12 carriers, and all 8 outputs read 1.2
       to 3.6 dB with lock set.
     - Serious
     - A window that the receiver drops itself no longer ends the epoch. The
       pilot store bridges the gap with its tag rules, ``o_cpe`` and
       ``o_ramp`` add the angles of the symbol after the gap, which span it,
       and the loops still skip that symbol as a rate. An epoch starts at the
       first kept symbol of tracking and after a gap of more than 8 tags (a
       slip did too until R12-D1). A grid is whole when the output symbol's epoch carries all four
       pilot phases up to it and within 3 tags after it (loops, pilot-store
       and sequencer chapters). This changes the plan's rule that an epoch
       ends at a dropped window.
     - ``far_echo_drop_205_2k``, ``far_echo_drop_155_2k`` (both phases),
       ``tap_drop_*``, ``epoch_drop_2k``, ``loops``, ``seq`` and ``tint`` unit
       tests, ``py_drop_epoch``.
   * - R11-D3
     - 2K 1/8, QPSK, 10 dB SNR, ``TAP_CAP`` 0, an echo of -1.2 to -1.8 dB at
       exactly 2,048/12 samples (R10-W2 at the ports). The sent class fell
       under the coherent floor, the class energies decided, and 14 slips
       were counted in 26 outputs, 6 of them against a wrong pilot map, with
       lock set. A symbol in the notch during acquisition could also set a
       wrong phase offset.
     - Serious
     - An energy winner with four times the energy of the expected class in
       tracking, or of the weakest class in acquisition, is refused. In
       tracking the expected phase is kept when its class has the largest
       coherent ratio, and the symbol is bad for lock otherwise (loops
       chapter, "Measurement reduction").
     - ``phase_echo_low_snr_2k``, ``py_phase_tracking`` (no false slip in
       20,000 symbols, first-symbol detection of a real slip unchanged),
       ``py_phase_margin``, ``loops`` and ``refmodel`` unit tests.
   * - R11-D4
     - 2K 1/4, 16-QAM, 30 dB, the tap path locked, then the whole channel 62
       or 119 samples later inside a symbol. The slope angle of the next
       symbol held the step modulo a turn, the sampling loop read it as a
       rate (``SFO`` -3,785 and -7,194 LSB at seed 1), and the outputs after
       the window had followed read 22.4 to 24.5 dB against 28.6 dB.
     - Minor
     - A slope is usable when the continual pilots agree to 7/8 and the rate
       it reads is within about 61 ppm. The ramp adds usable slopes only, the
       sampling loop takes a slope one symbol late when the kept symbols
       before, at and after it are usable, and the gear counts only the
       updates taken (loops chapter, "Slopes that the loops refuse").
     - ``delay_step_62_2k``, ``delay_step_119_2k``, ``loops`` unit test,
       ``py_slope_step``.
   * - R11-W1
     - Review of R11-D2 as first built, where a gap still started an epoch
       until it had carried all four phases: a slip under sustained drops left
       every later kept symbol alone in its epoch for as long as the drops
       lasted.
     - Serious
     - A dropped window never starts an epoch, and the sequencer judges a
       whole grid by the pilot phases of the epoch (R11-D2).
     - ``loops`` and ``seq`` unit tests, ``py_drop_epoch`` (slip under drops:
       19.3 dB at ``TAP_CAP`` 0 and 27.8 dB on the tap path, against 2.2 and
       -1.8 dB).
   * - R11-W2
     - Review of R11-D1: the held list has no age limit, and while no grid is
       whole no search runs. A drift of 0.1 samples gives 16.5 dB from the held
       list (reviewer's NumPy, noiseless), and a delay step of 62 samples
       during such symbols 0 dB, against about 10 dB from the own pilots,
       with lock set.
     - Serious
     - None yet. Such symbols are now only those of a new epoch under drops
       (R11-D2). Judging the held list by the residual of its values job was
       proposed. Listed in the known issues.
     - None.
   * - R11-W3
     - Review of R11-D2: (a) with a steady tag step of 2, two pilot phases are
       held from the last symbols that carried them, and after a change of the
       channel that half of the grid holds the old one (a 62-sample step gives
       1.3 dB at ``TAP_CAP`` 0 in the reviewer's NumPy). (b) A gap so long that
       the drift passes N/(2D) left the ramp a turn off.
     - Serious
     - (a) None yet, listed in the known issues. Ageing the held pilots would
       undo R11-D2 under such drops. (b) A gap of more than 8 tags starts an
       epoch.
     - (b) ``loops`` unit test (stalls of 7 and 9 windows).
   * - R11-W4
     - Review of R11-D3 as first built: behind a 0 dB echo at N/12 in
       antiphase about three of four notch symbols are refused, and each reset
       the good lock run, so lock came after a median of 12 and up to 32
       tracked symbols at 10 dB (33.8 input symbols after detection at the
       ports).
     - Minor
     - A refused symbol leaves the good run as it is and counts up the bad
       run, so refusals in a row still end in a lock loss (loops chapter,
       "Lock").
     - ``phase_echo_notch_lock_2k`` (10.8 input symbols after detection,
       bound 17), ``py_phase_tracking``, ``loops`` unit test.
       ``phase_echo_notch_lock_30_2k`` locks in time but misses its MER bound
       (listed).
   * - R11-W5
     - Review of R11-D2 with R11-D4: the symbol after a gap reads the drift
       over the whole gap, but the rate limit was per symbol period, so a real
       residual was refused after a few dropped windows and the ramp missed it.
     - Minor
     - For the ramp the limit is multiplied by the tag step.
     - ``loops`` unit test (drift with gaps of 2 to 5 tags).
   * - R11-W6
     - Review of R11-D4: two equal paths at ±100 Hz agree to less than 7/8
       in 8K, so every slope is refused and the residual left by the
       acquisition load stays while the Doppler lasts.
     - Minor
     - None yet. The loops chapter says that ``o_sfo`` and the ramp hold while
       slopes are refused. Listed in the known issues.
     - None (``level_doppler_100_8k`` does not check ``o_sfo``).
   * - R11-W7
     - Review of R11-D4, text: the chapter did not exempt the acquisition load
       from the usable-slope test.
     - Minor
     - The loops chapter says that the load takes its slope unchecked, as the
       RTL does.
     - ``acq_2k``, ``loops`` unit test.
   * - R11-W8
     - Review of R11-D2, text: the sequencer chapter still said that a drop
       ends the epoch.
     - Minor
     - The sequencer chapter states the new rule.
     - None (text).
   * - R12-D1
     - The drop case of R11-D1 with paths at 150 to 240 samples, after four
       outputs either one symbol lost upstream or the output held for 10.5
       symbol periods. At ``TAP_CAP`` 0, 3 of 10 kept symbols after the loss
       read 3.6 to 7.1 dB and 1 of 10 after the stall 8.9 to 9.1 dB, with lock
       set. The slip or the long gap started an epoch, and with a steady tag
       step of 2 its kept symbols never carried all four pilot phases.
     - Serious
     - A slip keeps the epoch, because the corrected tag counts the lost or
       repeated symbol as a missing tag. A gap of more than 8 windows keeps
       it too once the trusted slope of the timing ramp has taken 8 updates,
       because the ramp then unwraps the slope over the gap around its
       prediction (R12-D3). Before that, in the first symbols of tracking,
       such a gap still starts an epoch (loops chapter, "Symbol numbering"
       and "Timing ramp"). This changes the plan's rule that an epoch ends
       at a slip.
     - ``far_echo_loss_drop_199_2k`` and ``far_echo_stall_drop_153_2k``
       (both ``make long``), ``far_echo_slip_drop_205_2k``, ``far_echo_slip_205_2k``
       (no output alone in its epoch), ``loops`` unit test (stalls of 9
       windows before and after the slope is trained), ``py_drop_epoch``.
   * - R12-D2
     - 2K 1/8, QPSK, 10 dB SNR, ``TAP_CAP`` 0, an echo of -1.5 dB at exactly
       2,048/12 samples, then symbols lost and repeated upstream in turn.
       After a loss the sent class lay in the notch, the coherent winner was
       not clear, and a data class at the channel's peak with 1.85 times the
       expected class's energy passed the refusal and was taken as a slip to a
       third phase. The next symbol slipped again, and 9 to 11 slips were
       counted for 8 events in 3 of 6 draws, with lock set.
     - Serious
     - An energy winner is refused when it holds four times the energy of the
       weakest class, in tracking as in acquisition (loops chapter,
       "Measurement reduction"). No slip goes to a third phase any more. The
       first symbol after an event whose sent class lies in the notch is
       still not clear on about a quarter of such events, keeps the old
       phase and leaves against the old pilot map (R12-W3, listed).
     - ``py_phase_tracking`` (0 slips to a third phase, first symbol right
       and clear on 74.3%), ``loops`` and ``refmodel`` unit tests.
       ``phase_echo_events_2k`` counts one slip per event but fails on the
       wrong-map outputs (listed).
   * - R12-D3
     - 2K 1/4, 30 dB SNR, paths at 0 and 17 samples (-9 dB), the tap path,
       and the whole channel 43 samples later inside a symbol (and 2K 1/8
       with the channel 36 samples earlier). A symbol that the step mixed
       passed both slope tests, the ramp took its angle (8,373 units against
       at most 700 elsewhere) and kept it for the epoch, and every later
       output read 21.7 to 23.3 dB against 28.0 dB.
     - Minor
     - The ramp keeps a slope for good only once the next kept symbol's slope
       is usable too, and a predicted step from a trusted slope in its place
       otherwise. The slope after a gap is unwrapped around the trusted slope
       times the windows of the gap (loops chapter, "Timing ramp").
     - ``delay_step_43_2k_g4``, ``delay_step_62_2k``, ``delay_step_119_2k``,
       ``py_timing_ramp``, ``loops`` unit test. ``delay_step_early_36_2k``
       misses its bound on one output by 0.14 dB (listed).
   * - R12-D4
     - 2K 1/4, QPSK, 30 dB, one-dimensional with the tap search, paths 81
       samples either side of the unclamped centre and every search made to
       fall back. The fallback rule held back a fallback only beyond N/24,
       the own-pilot interpolation could not hold the paths, and every
       fallback symbol read -8.3 dB with lock set.
     - Serious
     - The reach of the rule is N/64 (32 samples in 2K, 128 in 8K), where the
       own-pilot interpolation of two paths at 30 dB loses about 3 dB against
       paths at the centre (frequency-interpolator chapter, "Choosing the
       centre", and tap estimator chapter).
     - ``fallback_1d_reach_162_2k``, ``fallback_1d_reach_40_2k``, ``tapest``
       unit test, ``py_own_pilot_reach``. ``fallback_1d_near_2k`` now keeps
       the taps of its first search, which lie 33 to 35 samples from the
       centre of ``BACKOFF``, and reads 14.66 dB on that symbol (listed).
   * - R12-W1
     - Review of R12-D1 with R12-D2: a real slip whose first symbol is missed
       (about a quarter behind the N/12 notch, and all of them in a 2K 1/4
       channel with paths at 0, 256 and 341 samples at 10 dB when the sent
       class lands in a weak class) is extracted with the old phase, so its
       data carriers go into the live epoch as pilots. Without drops the
       outputs 1 to 3 tags before it read 6.2 to 15.5 dB, and with every other
       window dropped every later output read 4.4 dB (reviewer's NumPy).
     - Serious
     - None yet. Withdrawing the pilots of the symbol before a slip that was
       not clear was proposed. Listed in the known issues.
     - None.
   * - R12-W2
     - Review of R12-D1: a false slip of 1 or 3 under every other window
       dropped leaves its garbage as the latest pilot of a class that no kept
       symbol rewrites, and 11 or 12 of 16 outputs read under 15 dB, down to
       4.0 dB (reviewer's NumPy). Without drops one output falls to about
       10 dB. A new epoch at the slip, the earlier rule, lost every later
       output under such drops as well.
     - Serious
     - None yet. Withdrawing the slip symbol's pilots when the next kept
       symbol reverses the slip was proposed. Listed in the known issues.
     - ``py_drop_epoch`` gives the false-slip cost of both rules.
   * - R12-W3
     - Review of R12-D2: the first symbol after an event into the notch that
       is not clear leaves against the old pilot map, which breaks the
       requirements' rule that the phase resynchronizes before any carrier
       leaves against the wrong map.
     - Serious
     - None yet. The symbol leaves three windows after its measurement, so
       correcting its tag and phase once the next symbol takes the slip was
       proposed. Listed in the known issues.
     - ``phase_echo_events_2k`` (listed).
   * - R12-W4
     - Review of R12-D2, text: some missed first symbols come out as the
       expected phase and clear, so they count as good and not bad (3 to 8 of
       200 behind the notch echo, reviewer's NumPy).
     - Minor
     - None yet.
     - None.
   * - R12-W5
     - Review of R12-D1: the epoch bound counted tags, which include the
       tags a slip adds, while the ramp counts windows.
     - Minor
     - The bound counts windows (R12-D1).
     - ``loops`` unit test.
   * - R12-W6
     - Review of R12-D1: across a lost symbol, pilots 4 tags apart are only 3
       periods apart, so the interpolation weights are off under Doppler (by
       reasoning about -19.7 dB at 30 Hz in 8K 1/4). A new epoch at the slip
       was no better.
     - Minor
     - None yet.
     - None.
   * - R12-W7
     - Review of R12-D3, text: the ramp update table does not say plainly
       which value the base takes and when.
     - Minor
     - None yet.
     - None.
   * - R12-W8
     - Review of R12-D3: with the 8-tag epoch bound in place, no kept gap
       ever exceeded 8 periods, so the bridging of longer gaps described in
       the chapter was never used.
     - Minor
     - Gaps of more than 8 windows keep the epoch once the trusted slope is
       trained (R12-D1).
     - ``loops`` unit test, ``far_echo_stall_drop_153_2k``.
   * - R12-W9
     - Review of R12-D3: under Doppler a slope needs three usable symbols in
       a row to enter the ramp, and the trusted slope learns only from
       one-tag slopes, so under steady drops of every other window it never
       trains (by reasoning, about 0.7% instead of 19% of the drift taken at
       72 Hz in 8K).
     - Minor
     - None yet. Training the trusted slope from every confirmed ramp slope
       was proposed.
     - None.
   * - R12-W10
     - Review of R12-D4: a tap 32 samples or more from the centre now blocks
       the fallback, weak picks included (R10-W3 gets worse). The own-pilot
       interpolation of two paths at ±d reads 22.4 dB at 40 and 9.7 dB at 64
       samples (reviewer's NumPy, 30 dB).
     - Minor
     - None yet. Falling back when the predicted own-pilot error of the
       committed taps is under the search's excess energy was proposed.
     - None.
   * - R12-W11
     - Review of R12-D4: the reach is fixed while the interpolator's
       coefficient sets are programmable.
     - Minor
     - None yet. The reach assumes the reset coefficient sets.
     - None.
   * - R12-W12
     - Review of R12-D1 and R12-D4, text: the pilot-store and loops chapters
       name the start of tracking differently, and one sentence overstates
       the loss of the own-pilot estimate beyond N/64.
     - Minor
     - None yet.
     - None.
