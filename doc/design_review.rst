Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and
reported the faults they could show. A second reading of the plan added the
cases marked R2. Each row gives the failing case, its severity, the fix that
is now in the design or the specification, and the test or run that covers
it. A row whose covering test does not exist yet says so, and the case is in
the known-issues list of the README.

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
     - Not covered yet: the tap estimator is not built.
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
       (ramp removal). Top-level window-move test not yet written.
   * - 5
     - In 8K with a 1/4 guard, an echo 1,500 samples late aliases on the
       third-carrier grid to a 1,231-sample pre-echo, and the window is moved
       out of the guard.
     - Serious
     - Frequency interpolation is centred on a delay chosen by the loops, each
       search covers only the span its input density represents, and the
       window is placed only from taps inside that span.
     - Not covered yet: needs the tap estimator.
   * - 6
     - In one-dimensional mode a 0 dB echo at 1,000 samples aliases on the
       twelve-carrier grid, most first decisions are wrong, and the
       decision-directed pass reproduces the wrong estimate.
     - Serious
     - Tap delays come from the third-carrier grid response and tap values
       from single-tap LS on the output symbol's own pilots with the other
       taps removed.
     - Not covered yet: needs the tap estimator.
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
     - Not covered yet: needs the tap estimator. See also R2-4.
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
     - Not covered yet: needs the tap estimator. The rule is in the
       architecture's Estimation section.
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
       late echo at 1,763 samples. The window stays and the tap phase is
       wrong off the grid.
     - Serious
     - Where a tap's alias also fits the guard span, one symbol is equalized
       with each delay and the one with the smaller decision error places the
       window.
     - Not covered yet: needs the tap estimator. The rule is in the
       architecture's Estimation section.
   * - R2-4
     - When a search commits no tap, the estimate to be kept (H_interp or H1)
       has already been overwritten by the IFFT passes, so the output symbol
       is equalized with an impulse response.
     - Serious
     - When nothing is committed, the kept estimate is rebuilt in the time of
       the skipped FFT: frequency interpolation runs again for H_interp, and
       the first pass's tap list, kept until the output step, is transformed
       again for H1.
     - ``seq`` unit test for the re-interpolation steps. The tap estimator,
       which must keep its previous tap list, is not built yet.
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
