# Vyborg-OFDM

Vyborg-OFDM is a DVB-T inner demodulator in SystemVerilog for 2K and 8K
reception with one or two antenna branches. Each branch has its own
8,192-point transform engine, the channel is estimated jointly in time and
frequency from the pilots, refined by a tap search and a decision-directed
pass, and the block delivers equalized data carriers with an 8-bit
reliability each. It runs on one 533 MHz clock, and ASAP7 is the reference
flow. The design is specified in `doc/interface.rst` (ports, registers,
tables, formats) and the unit chapters beside it, and `doc/architecture.rst`
explains it.

```
 per branch b                                                      shared
 s_axis[b] -> vb_ingress --+--> vb_gisync ------------------------> vb_loops
              Farrow, NCO  |                                       |  ^  window from
                           v                                       |  |  the tap list
              vb_fft[b]: sample buffer -> transform memory         |  |
                           |   ^                                   |  |
              vb_pilot[b] measurement, extraction -----------------+--+
                           |   |
              vb_tint[b] pilot store, data delay
              vb_fint[b] cubic interpolation
              vb_tapest[b] tap search, re-estimation, tap vector
              vb_tapest_pilot_ls[b] one-dimensional tap values
              vb_dd[b] decision-directed pseudo-pilots
              vb_eq reciprocal, combining, MER, reliability -----------> m_axis
 vb_seq runs the job list of every symbol.  vb_regs: APB4, tables, irq.
```

## Status

Every unit runs at the top level. From cold the receiver acquires, locks,
finds frame sync and sends every data carrier of every symbol with
consecutive tags. A bit-accurate top-level model follows the RTL from the
input port to the output port, including the tap jobs, the one-dimensional
tap values on the symbol's own pilots, the alias trial, the transforms of the
tap vector, the estimate exponent and the decision-directed pass, and it
matches every output carrier, tag and the MER register in the datapath,
placement, alias, restart, level, noise and fallback tests. A restart (lock
loss, or an acquisition that gives up) leaves the receiver as a cold start
would, apart from the symbol numbering. The loops chapter lists what each
unit clears and keeps, and a testbench check compares that state with its
cold value at every start and restart of the restart, lock-loss, reset and
stop tests.

Features that work:

- resampler and derotator, with an eight-tap cubic Farrow kernel flat to the
  DVB-T band edge, and sampling-offset tracking with a per-epoch timing ramp;
- mode and guard detection, also under an echo of 0.95 of the main path late
  in the guard, and coarse timing from the rise of the guard correlation for
  guards of 256 samples and more (from its peak for 64 and 128), and a
  channel that comes earlier than `WIN_CTRL.BACKOFF` is followed at once;
- lock judged by the ratio of continual-pilot quality to the pilots' own
  power, so it does not depend on the input level, with a 12 dB floor against
  the branch's recent power (which also follows a symbol under the floor when
  three quarters of its continual pilots vote, so a branch that steps down in
  level is combined again after a few symbols while a tone is held out), a
  vote of the continual pilots (`LOCK_VOTE`) so
  that a tone on one pilot cannot hold lock, and a margin before a
  pilot-phase change counts as a slip;
- the scattered-pilot phase taken from a correlation of each pilot class with
  itself 12 carriers away under the reference signs, where it is clear, and
  from the class energies otherwise, where a class with four times the
  energy of the weakest one is not taken, so an echo at a multiple of N/12
  makes no false slip and no slip to a third phase after a lost or repeated
  symbol in the NumPy checks, and no false slip in the top-level tests
  behind such echoes, down to 10 dB SNR;
- the FFT engine, pilot measurement and extraction, time interpolation over
  four symbols and cubic frequency interpolation;
- the tap search with carrier-scale thresholds, re-estimation and the tap
  vector (`TAP_CAP` above 0), with FFT window placement from the tap list
  (earliest tap at `WIN_CTRL.MARGIN`, pre-echoes included), the
  interpolation centre from the list, a grid search only where the output
  symbol's epoch carries all four pilot phases around it (windows that the
  receiver drops keep the epoch, and other symbols on the tap path take the
  held tap list with values from their own pilots), and an alias trial that tells a
  pre-echo from the late echo it looks like on the third-carrier grid, in
  both estimation modes, counted in `CNT_ALIAS` and `CNT_ALIAS_WIN`;
- the decision-directed pass (`CTRL.DD_ENABLE`) with its own thresholds,
  which keeps the grid taps outside its span and skips a narrow span after a
  grid search that left no estimate;
- one-dimensional mode, with the grid search on the third-carrier grid and
  tap values by single-tap LS on the output symbol's own pilots;
- a per-symbol fallback to the interpolated estimate when a tap search ends
  with its LSE above a programmable level (`FALLBACK`, off at reset), counted
  in `CNT_FALLBACK`, interpolated around the same centre as with `TAP_CAP` 0;
- equalization, maximum-ratio combining of two branches with a dead branch
  left out, a noise estimate corrected for the bias of decision errors per
  constellation, MER and reliability;
- drops, slips, stop, reset, lock loss, the register file with its tables
  (the interpolator coefficients and snapshot lists in register files) and a
  `VERSION` register that reads 1.0, the CIR snapshot of each branch, which is emptied with the tap list at a
  restart, stop or tap cap of 0, and the tap and iteration statistics.

Release 1.0 is not made yet, although `VERSION` already reads 1.0. A release
has all its features and no known data corruption or hang, and this tree still
sends wrong symbols with lock set behind an echo at exactly N/4
(`tap_far_path_8k`),
places the window from coarse timing alone while `TAP_CAP` is 0, misses its
own per-symbol bound on the highway runs through long echoes, misses
fast-corner hold before the clock tree on the full build, and has not been
laid out unit by unit. The known issues below give each.

## Using it

| Command | What it does |
|---|---|
| `make lint elab test coverage-report COVERAGE=1` | The test command; `.ci/run` runs it, with `make formal` beside the tests and `make mutants` after them |
| `make lint` | Verilator `-Wall` and slang (`-Werror`) on both shipped builds |
| `make test` | Every self-checking test; known failures are listed in `dv/known_fail.mk`. `COVERAGE=1` builds the testbenches with line, branch and cover-point counts |
| `make elab` | Yosys reads both builds and rejects latches, loops, undriven and multiply driven nets |
| `make test-NAME` | One test, for example `make test-fft` or `make test-acq_2k` |
| `make long` | Top-level runs too long for CI (8K acquisition, paths, occupancy, float comparison, TPS latch after drops and slips) |
| `make formal` | SymbiYosys proofs under `formal/` |
| `make coverage` | `make test COVERAGE=1`, then `make coverage-report`, which fails under 90% of lines or branches in any unit or on a cover point of `dv/top/vb_cover.sv` that no test reaches and that is not listed in `dv/known_fail.mk` |
| `make sqnr` | FFT SQNR against NumPy |
| `make float-set` | The random channel set against the float model in every configuration, 2K at 10 to 30 dB and 8K at 10, 20 and 30 dB (256 runs, outside CI), with the worst MSE and MER difference per configuration; `make float-set-report` judges finished runs |
| `make mutants` | Planted faults of `dv/mutants/table.tsv` against their tests |
| `make synth` | Synthesis and timing of the full one-branch `vb_top` on ASAP7 at 1,876 ps, slow corner, before placement (44 minutes on this 8-core machine under load); `BLOCK=vb_top_2b` the two-branch build, `BLOCK=units` every unit from its own file list with the same config and SDC, `BLOCK=vb_<unit>` one unit |
| `make pnr` | The OpenROAD flow through routing, unit by unit from one config and SDC (`BLOCK=vb_<unit>`) |
| `make netlist` | The synthesized one-branch `vb_top` from `make synth`, in Icarus from unknown state: every control output known after reset, then register and table accesses against the register table. `BLOCK=vb_seq` runs the routed `vb_seq` from `make pnr BLOCK=vb_seq` with a short job list |

The SDC (`syn/constraint.sdc`) sets one 1,876 ps clock with 50 ps of setup
and 15 ps of hold uncertainty, drives every input with a BUFx2_ASAP7_75t_R
and loads every output with 3.898 fF, the platform's own synthesis drive and
load. Every port of `vb_top` has 40% of the period (750.4 ps) outside the
block, and at least 20 ps for hold. A unit synthesized or laid out alone
takes the settle time of each port's signal from a table in the SDC. The
driving unit must have the signal settled by then and the receiving unit
takes it from then, so a path through any number of units is given one
period in all. Unlisted signals settle at half the period, the APB inputs at
40%, and an input behind a gate of `vb_top` 3% after the outputs that feed
the gate. The reset settles at 6% (112.6 ps), because every unit takes it
from a register of its own in `vb_reset_pipe` (99.3 ps clock-to-output for a
DFFHQx4 at the slow corner).

A unit layout times the paths inside the unit with routed wires, its own
clock tree and its own reset tree. The glue logic of `vb_top` (the port
gates on `o_pready`, `o_s_axis_tready`, `o_m_axis_tvalid` and
`o_m_axis_tlast`, the input slot counter, the tap-cap compares) and the reset
from the block's pin to each unit's register are timed only by the full
build, before placement. The wires between
units and the skew between the clock trees of two units are timed by no run.
Because each unit charges the 50 ps uncertainty, a chain through several
units is timed 50 ps stricter for every unit after the first than the
assembled block would be. Before timing, `syn/timing.tcl` buffers every
reset net of more than 16 loads (the pin and each register of
`vb_reset_pipe`) into a tree of BUFx4 cells, with no timing exception. It
then times the reset once more behind chains of BUFx12f repeaters every
100 µm: from the pin register to the unit registers across 1.5 times the
side of a square core at 40% utilization, and from each unit register across
one side of a square of that unit's cell and macro area.

The shipped builds are `vb_top` with `NUM_BRANCHES` set to 1 and to 2, from
the file list `rtl/vb_top.f`. The software header is `sw/vb_regs.h`, and
`scripts/gen_tapest_gain.py` gives the interpolator-gain table that firmware
loads. Tests need Verilator 5.052, slang, Yosys, SymbiYosys, Python 3 with
NumPy, and ccache, which `.ci/run` installs from Debian. Testbenches compile
at `-O1` and share one compiler cache per build folder.

## Measured results

| Target | Result | Measured by |
|---|---|---|
| 8K FFT SQNR of at least 65 dB on full-scale random QAM against NumPy | 68.91 dB forward, 68.68 dB inverse (2K: 70.19 dB and 70.11 dB) | `make sqnr` |
| 8K transform time (plan: about 14,500 cycles) | 14,436 cycles, 2K 3,158 | `make test-fft` |
| FFT bank addressing never conflicts, at 64 and 128 points | Proved (abc pdr, unbounded) | `make formal` |
| Each carrier leaves exactly once per symbol, in order, at 64 points | Proved without a bound (smtbmc k-induction) on the equalizer's final passes at 64 points with 49 active and 41 data carriers, and at 32 points with 25 and 21: every data carrier once, in carrier order, `tlast` on the last, done after all, the job's tag, tags of back-to-back symbols stepping by one plus the dropped windows, no decision in a final pass, under free backpressure that fills the output FIFO. The sequencer's part (one final pass per symbol of the data delay, on the oldest, with its descriptor held) is proved of `vb_seq` (abc pdr, unbounded). Four proofs in 4 min 3 s on a loaded machine; each property also runs as SVA in the `out_order` unit test and in `vb_eq` and `vb_seq` | `make formal`, `make test-out_order` |
| Lint and elaboration of both builds | Clean | `make lint`, `make elab` |
| Unit and top-level tests | 176 of 191 pass. 15 fail and are listed in `dv/known_fail.mk`: `py_float_dense`, `step_2k`, `place_close_2k`, `place_pre_echo_2k`, `tap_deep_fade_2k`, `alias_pre_echo_2k`, `tap_iter_cap_2k`, `lock_level_sweep_2k`, `noise_2k_64qam_30`, `fallback_none_2k`, `fallback_1d_echo_2k`, `fallback_1d_near_2k`, `phase_echo_events_2k`, `phase_echo_notch_lock_30_2k` and `delay_step_early_36_2k`. `fallback_1d_near_2k` passed before this landing's reach rule (known issues) | `make test` |
| Planted faults | 61 rows over every unit (M22 and M42 left when their lines were rewritten). M53 to M58 were drawn with line ranges on the alias trial's arming, pending and move lines in the sequencer, loops and tap vector, and M59 to M63 on the restart clears of loops, mode detection, sequencer, tap estimator and equalizer. `make mutants` on the merged tree kills 59 rows, the new ones by `alias_after_lock_1d_2k`, `alias_late_echo_1d_2k`, `seq`, `place`, `restart_cut_2k` and `restart_cut_taps_2k`. 2 (M15, M27) are proved equivalent and waived. The row of M63 follows its line, which the tap estimator's new copies moved. No row was drawn on the rules of the last three landings (the coherent phase decision, the one-dimensional reach, the reset pipeline, the registered request paths, the epoch rules under drops and slips, the energy refusal and the timing ramp's confirmation and prediction). Nine rows drawn on a branch over the continual-pilot vote, the lock floor, the fallback and the noise correction gave eight kills and one survivor that is equivalent by hand, and were not added to the table because both waivers are used (design review R8-C1), so those four rules still have no row | `make mutants` |
| Line and branch coverage of 90%, every exclusion with a reason, the test plan's cover points | Met: 98.7% of lines and 98.2% of branches over the 163 testbench runs that pass, every unit at 93.8% of lines and 96.4% of branches or above, five generated tables excluded with their reason. All 53 cover points of `dv/top/vb_cover.sv` are hit in CI, 8K output by `lock_forced_8k` and TPS rates 3/4 and 5/6 by `tps_rate_change_2k` | `make coverage-report` after `make test COVERAGE=1` |
| Channel MSE and MER within 0.5 dB of the float model, random channels, 10 to 30 dB SNR | Interpolation path, both estimation modes: within 0.01 dB in 44 runs. Tap path and decision-directed pass, two-dimensional: within 0.05 dB in 10 runs, 2K and 8K. Four of them were measured again after the tap values went to half scale (`float_2k_g8_echo_10_taps_dd`, `_echo_20_taps`, `_echo_30_taps_dd`, `_preecho_20_taps`), within 0.01 dB; the others predate that change. On the 32 paths of the occupancy channel (`float_occupancy_8k`) the RTL reads 4.33 dB and 14.09 dB MSE against 4.31 dB and 14.07 dB. One-dimensional tap path with the decision-directed pass (`float_2k_g8_highway_20_1d_taps_dd`): 11.94 dB against the float model's 11.70 dB, bit-exact. Without the pass (`float_2k_g8_highway_20_1d_taps`) it holds lock since the lock ratio and reads 2.61 dB as the float model does. Over the random channel set, 29 of the 256 runs of `make float-set` were made: every configuration (two- and one-dimensional, interpolated and tap path with the pass) on `rand_2k_a` at 10 to 30 dB and `rand_2k_b` at 10 and 15 dB, and `rand_8k_a` interpolated at 10 dB. In this landing 13 more were made on the tree before its merges: `rand_2k_c` to `rand_2k_h` at 20 dB, interpolated in both modes, and `rand_2k_c_20_taps_dd`. All 42 are bit-exact, and the worst MSE and MER differences are 0.00 dB for the interpolated estimate in both modes and 2K and 8K, 0.03 and 0.01 dB for the two-dimensional tap path with the pass, and 0.00 and 0.03 dB for the one-dimensional tap path with the pass. Four miss ideal reception with the RTL equal to the float model (known issues). The other 214 runs, among them every 8K one-dimensional and 8K tap-path run, were not made. Figures per run in `doc/float.rst` | `make test` (CI set), `make long`, `make float-set` |
| First valid carrier within 16 symbols from cold in 8K, ±8 carriers, ±100 ppm | Met: lock after 14.05 and first carrier after 14.07 input symbols, output symbols at 22.50 dB lowest against the 15 dB bound, bit-exact against the model. Measured again, with the same figures, on the lock ratio on its own branch, not on the merged tree | `make long` (`acq_8k`), seed 1 |
| No dropped symbol, occupancy under 85% at 8K, 1/32, 10 Msps, 32 taps, one decision-directed pass | Met over the first output symbols: no drop, `OCC_PEAK` 264,950 cycles (58.8% of the symbol period) in two-dimensional mode and 344,872 cycles (76.6%) in one-dimensional mode at 12 sweeps in one branch; 233,368 cycles (51.8%) and 349,797 cycles (77.7%) in two branches, measured before the alias trial and the fix that keeps one-dimensional lists were merged. These runs stop after four output symbols. Over a whole frame after frame sync in one branch: two-dimensional mode, no drop, 94 symbols out, 267,384 cycles (59.4%), bit-exact, measured two landings ago; one-dimensional mode, no drop and no slip, tags 5 to 98 (frame sync from tag 31), 344,763 cycles (76.6%), lock after 14.05 input symbols, on the tree before this landing's merges (`occupancy_frame_8k_1d` passes; outputs 4.9 to 5.8 dB on the 32 dense paths, R6-C1). None of these runs takes an alias trial (0 taken in `occupancy_frame_8k_1d`). `occupancy_frame_8k_mode_change` and both two-branch frame runs have no result (known issues) | `make long` (`occupancy_8k`, `occupancy_8k_1d`, `occupancy_8k_2b`, `occupancy_8k_1d_2b`, `occupancy_frame_8k`), seed 1 |
| Lock independent of the input level | The lock ratio reads 3,817 to 4,331 (units of 2^-12) on tracked 2K symbols at 10 dB SNR over two paths, 4,089 to 4,127 in 8K at 25 dB and 3,803 to 4,231 in `highway_1d_8k` (100 Hz), against 20 to 1,828 for pilotless 2K symbols and 40 to 1,440 for noise alone. The reset `THRESH` of 2,560 sits 1.49 times under the weakest signal symbol. With the 12 dB floor and the pilot vote: `level_fade_frame_2k` holds lock through a 10 dB fade at once, held for a frame, `level_tone_cut_2k` loses lock 8.23 symbol periods after the signal is cut to a tone on a continual pilot with the level restored, `level_tone_start_2k` never locks on a tone, `no_pilots_levels_2k` never locks from 0 to -30 dB, `lock_fade_frame_2k` holds lock through a 1 dB-per-symbol fade to -10 dB (17.32 dB lowest), and `acq_8k` locks as before (4,089 to 4,127). `lock_level_sweep_2k` holds lock from 30 dB under full scale but misses its MER bound at the bends of its ramp (listed). Measured on the lock branch before the merge. After a 13 dB step at once, `level_fade_step_2k` holds lock, `branch_step_2k_2b` combines the stepped branch again from the second symbol after the step (17.42 to 18.02 dB against a 16.12 dB bound from the two branches' SNRs, with `NOISE_CTRL.AVG_SHIFT` 0), and `level_tone_drop_2k` loses lock 8.23 symbol periods after the signal is lost with a tone left on a continual pilot and the vote off | `make test-lock_snr10`, `test-level_fade_step_2k`, `test-branch_step_2k_2b`, `test-level_tone_drop_2k`, `test-level_fade_frame_2k`, `test-level_tone_cut_2k`, `test-level_tone_start_2k`, `test-no_pilots_levels_2k`, `make long` (`lock_fade_frame_2k`, `acq_8k`) |
| Restarts recover to a correct output | Pass in CI at 2K, seed 1, each bit-exact against the model from cold, every output of the last acquisition at 15 dB or better with consecutive tags: `restart_cut_2k`, `restart_cut_1d_2k`, `restart_cut_taps_2k`, `restart_cut_1d_taps_2k` (signal cut for ten periods, then new offsets and timing), `restart_mode_change_2k` (2K 1/32 to 1/4 while locked), `restart_false_acq_2k` (seven 8K symbols ahead of the signal), `restart_no_lock_2k`, `restart_branch_fade_2k_2b`, and `restart_fade_2k` and `restart_fade_1d_2k` (the signal lost for 20 symbols, 22.97 and 22.55 dB lowest). In each of these, and in `lock_loss`, `lock_loss_guard`, `reset_running` and `stop_running`, every start and restart is compared field by field with the cold state that the loops chapter's restart table names, and no difference was seen. The check now takes every cleared field from one list per probe, also compares the data-delay descriptors and each guard correlator's sample pass and fill count, and reports the cleared fields whose stale value was already cold (`restart_cut_2k`: 30 of 49 fields exercised). In `make long`: `restart_false_acq_taps_2k` passes since 8K detection takes a sample as good at 2\|S\|/E of 1/4 (a false 8K acquisition, a restart and 2K lock, 19.80 dB lowest, bit-exact); `restart_cut_8k` passes (3,514 s, 18.55 dB lowest after the restart, run before the 8K detection change); `restart_false_acq_1d_taps_2k` and `restart_branch_fade_taps_2k_2b` fail (listed). `restart_false_acq_8k` did not finish, and the other six 8K forms were not run | `make test-restart_<kind>_2k`, `make long` |
| MER at 2K against the transmitted points, 25 dB SNR, bound 15 dB | `acq_2k_g32` (1/32, -86.4 ppm) 21.05 to 21.84 dB, `acq_2k` (1/4, +30.6 ppm) 18.60 to 19.74 dB, seed 1 | `make test-acq_2k_g32`, `make test-acq_2k` |
| MER at 8K, one and two paths, every guard, bound 15 dB | `path1_8k_*` 22.7 to 23.7 dB and `path2_8k_g16`, `_g8`, `_g4` 18.3 to 19.0 dB, measured in an earlier landing. `path2_8k_g32` 18.26 to 18.90 dB with the rise timing, seed 1 | `make long` |
| Highway Doppler (100 Hz) in one-dimensional mode, lock held, MER bound from the ICI | 2K: lock held over 40 symbols, bit-exact, every symbol over its bound (channel-weighted MER, bound from the Jakes ICI at fd·Tu = 0.0224), lowest 20.21 dB against 18.21 dB. 8K: lock held over 16 symbols, bit-exact, one symbol 0.32 dB under its bound (known issues) | `make test-highway_1d_2k`, `make long` (`highway_1d_8k`) |
| Highway (100 Hz) through long echoes, one-dimensional mode with the tap search and one decision-directed pass, 2K 1/4 | Six Rayleigh paths from a pre-echo 60 samples early to an echo 300 samples late: lock held over 70 symbols after lock, bit-exact, and the RTL equals the float model on its own carriers (4.19 dB MSE over the noise, 11.46 dB MER, both). 67 of 70 symbols miss their bound from their own realized ICI and noise, by up to 4.5 dB on the branch where it was written and by 5.2 dB on the merged tree (tag 29, 18.40 dB against 23.60 dB), as the float model does on its branch (listed). Two branches with independent fading: lock held, bit-exact, 66 of 70 under their bound by up to 9.3 dB (listed). The 2K form runs in `make long`, because at about 10.5 minutes of CPU it passes the 900 s limit of a CI test under the coverage build. The 8K form did not finish | `make long` (`highway_echo_1d_2k`, `highway_echo_1d_2k_2b`, `highway_echo_1d_8k`) |
| Mode change two-dimensional to one-dimensional and back, no carrier lost, every symbol at its bound | Met in 2K: tags consecutive, the first three symbols after each change 18.17 to 19.35 dB against 15 dB, 222 symbols at 17.50 dB lowest | `make test-mode_change_1d_2k` |
| Alias trial: a transmitter 1,000 samples earlier at 8K 1/4 moves the window | The window includes it: the pre-echo sits at `MARGIN` and the output reads 21.86 dB or better (`alias_pre_echo_8k`). Since coarse timing comes from the rise of the correlation the first window already reaches this pre-echo, so no trial is needed there and the test's check that a trial moved the list fails (listed). Before the rise timing one won trial moved it, at 21.88 dB, bit-exact. The trial itself is exercised by `alias_pre_echo_400_2k` (2K 1/4, 400 samples early): one of 13 trials moves the list, 16.35 dB lowest, bit-exact. A -3 dB pre-echo 400 samples early that fades in after lock (2K 1/4, two-dimensional): one of 25 trials moves the list, 16.43 dB lowest after the move, bit-exact, lock held (`alias_after_lock_2k`). A real echo 400 samples late: 22 trials, none moves the list, 16.67 dB lowest (`alias_late_echo_2k`). In one-dimensional mode the same pre-echo after lock: one of 27 trials moves the list, 22.39 dB lowest after the move, bit-exact, lock held, `CNT_ALIAS` 27 and `CNT_ALIAS_WIN` 1 (`alias_after_lock_1d_2k`), and a real echo 400 samples late: 22 trials, none moves the list, 22.03 dB lowest (`alias_late_echo_1d_2k`). `alias_after_lock_1d_8k` did not finish in 3,600 s on a loaded machine | `make long`, `make test-alias_pre_echo_400_2k`, `make test-alias_after_lock_2k`, `make test-alias_late_echo_2k`, `make test-alias_after_lock_1d_2k`, `make test-alias_late_echo_1d_2k` |
| Noise estimate within 1 dB of the true noise, 10 to 30 dB, QPSK, 16-QAM and 64-QAM | With the decision-error correction, one flat 2K path: on the tap path within 0.16 dB of the AWGN at 10 and 15 dB and 0.59 dB at 20 dB (64-QAM), and 0.08 to 0.54 dB for 16-QAM at 10 and 20 dB and QPSK at 10 dB. At 25 and 30 dB it reads 1.71 to 4.17 dB over the AWGN (listed) while following the noise at the decision within 0.22 dB, which carries a receiver residual near -26 dB from the sidelobes of a path between samples under `START` (design review R8-H1). With the interpolated estimate, all 15 runs are within 0.84 dB of the noise at the decision. Six tap-path runs were not made | `make test-noise_2k_<c>_<snr>[_interp]`, `make long` |
| Fallback to the interpolated estimate where the tap model does not fit | Off at reset (`FALLBACK` 0). With both levels set from the SNR by the rule in the tap estimator chapter, the float model on recorded carriers reads 23.89, 12.84 and 16.23 dB for `float_2k_g8_echo_30_taps_dd`, `rand_2k_a_taps_dd` and `rand_2k_c_taps_dd` (21.88, 10.58 and 14.97 dB without), and `float_tap_echo_2k` and `float_2k_g8_echo_20_taps` keep 19.26 and 14.87 dB. `fallback_2k` and `fallback_grid_2k` fall back and match the model and `CNT_FALLBACK`; in `fallback_none_2k` the decision-directed searches fall back at the rule's level (listed) | `make test-fallback_2k`, `make test-fallback_grid_2k`, `python3 dv/py/top_float.py --fallback` |
| A path 1,024 samples from the interpolation centre at 8K 1/4 | Paths 2,040 samples apart, each 1,020 from the centre: both found, tap power within 0.02 dB of the channel, 24.91 dB lowest, bit-exact. With the paths exactly 2,048 apart the receiver first acquires 2K (known issues) | `make long` (`tap_far_path_2040_8k`, `tap_far_path_8k`) |
| 533 MHz on ASAP7 (1,876 ps, slow corner, before placement) | Setup met with the sign-off constraints given under Using it. The full one-branch build of this landing's RTL (commit db8274c, the RTL of this landing) has 881,914 cells and 73 macros and took 92 minutes under load. Worst setup slack +136.6 ps, 0 failing (the equalizer's denominator); `i_rst_n` to `o_s_axis_tready` +144.9 ps. With the reset wires, the pin register to the unit registers across 1,209 µm (13 repeaters) has +831.9 ps and the worst unit register to its flops +581.0 ps (`vb_regs`, to `o_pready`). Fast-corner hold before clock-tree synthesis misses by 17.3 ps (registers driving macro pins) and by 0.4 ps from `i_rst_n` into the pin register (known issues). Units synthesized alone with the unit settle times of this landing, before placement: `vb_tapest_pilot_ls` +27.9 ps, `vb_loops` +18.7 ps (this landing's RTL, the descriptor's mode bit into `o_win_desc`, 61,448 cells, fast-corner hold before the clock tree -0.7 ps on an input path), `vb_fft` +30.7 ps; `vb_tapest` +55.6 ps (this landing's RTL, 138,898 cells); with the settle times before the two register-driven ports were listed, `vb_seq` +24.9 ps. Earlier landings: `vb_gisync` +325.1 ps, `vb_fint` +129.8 ps, `vb_ingress` +124.0 ps, `vb_pilot` +118.4 ps, `vb_dd` +108.2 ps, `vb_eq` +67.1 ps, `vb_tint` +58.5 ps, `vb_regs` +16.8 ps. The per-unit cells and area of earlier builds are in the synthesis section of `doc/architecture.rst` | `make synth`, `make synth BLOCK=vb_<unit>` |
| Layout (every net routed, no DRC, setup and hold at both corners) | Met for the two units laid out. Their RTL and the SDC are unchanged since they were laid out, because this landing changes only `vb_loops` and the reach constants of `vb_tapest`. `vb_seq` (RTL and SDC of commit 071eeb1): routed, 0 DRC, setup +1.2 ps slow and +173.2 ps fast, hold +45.1 ps slow and +13.4 ps fast, 9,207 cells, 1,073.8 µm², 50% utilization, 1,442 s. Two earlier runs of this landing missed setup: by 7.5 ps on the window descriptor's mode bit into `o_fft_mode`, before that bit was given the settle time of a register output, and by 3.2 ps on the transform-memory select, before `fft_tm_req` moved from 50% to 51% of the period (`vb_fft` alone then meets setup by +30.7 ps). `vb_dd` (RTL unchanged since, SDC of commit 13a35f3): routed, 0 DRC, setup +16.1 ps slow and +136.7 ps fast, hold +37.9 ps slow and +12.0 ps fast, 14,603 cells, 1,959.1 µm², 43% utilization; it was not laid out again with this landing's SDC. `vb_loops`, one of the two units whose RTL this landing changed, was laid out once on commit db8274c: placement and the clock tree finished, but global routing stopped on congestion (GRT-0116) after 81 minutes at the flow's 25% layer adjustment, so it has no routed figures. `vb_ingress`, `vb_gisync`, `vb_fft`, `vb_tint` and `vb_regs` were not laid out, and five units are over 60,000 cells alone (known issues) | `make pnr BLOCK=vb_seq`, `make pnr BLOCK=vb_dd` |
| Synthesized netlist from unknown state, one top-level test | Passed on the full one-branch netlist of this landing's RTL (commit db8274c): every control output known after reset, and all 358 register and table accesses over 1,447 cycles match the register table, including the refusal of a TPS entry of 8,191. 716 s to compile and 1,790 s to run while CI shared the machine. Not run on the routed `vb_seq` | `make netlist` |

Units of the one-branch build, from `make synth` of the tree at the start of
this landing's work (874,967 cells). The twelve `vb_rotate` instances take
180,242 cells (20.6%), about 60,000 of them for their quarter-sine tables,
which are built as logic. No array over 4,096 bits is left in flops.

| Unit | Cells | Flops | Area (µm²) | Macros | Worst setup (ps) |
|---|---|---|---|---|---|
| `vb_tapest_pilot_ls` | 150,575 | 8,633 | 20,389 | 8 | +215.6 |
| `vb_tapest` | 134,591 | 10,205 | 16,820 | 0 | +540.2 |
| `vb_pilot` | 105,805 | 7,284 | 23,339 | 3 | +275.0 |
| `vb_eq` | 90,591 | 9,574 | 11,991 | 0 | +186.6 |
| `vb_fint` | 69,896 | 5,568 | 8,727 | 0 | +269.9 |
| `vb_regs` | 68,986 | 12,738 | 10,280 | 2 | +201.0 |
| `vb_tint` | 55,035 | 3,463 | 66,874 | 18 | +340.8 |
| `vb_fft` | 54,444 | 2,847 | 60,234 | 16 | +233.0 |
| `vb_gisync` | 54,108 | 9,105 | 26,686 | 24 | +640.9 |
| `vb_ingress` | 40,834 | 2,349 | 5,165 | 0 | +458.2 |
| `vb_loops` | 29,462 | 3,262 | 3,832 | 0 | +587.8 |
| `vb_dd` | 13,855 | 1,468 | 1,803 | 0 | +680.9 |
| `vb_seq` | 5,740 | 807 | 751 | 0 | +1,068.5 |
| `vb_top` glue | 1,045 | 201 | 157 | 0 | +318.3 |

Memories of the one-branch build, as `make synth` counts them. The
architecture's memory section gives the reason for each memory that exceeds
the plan's figure (about 33 macros per branch).

| Memory | Contents | Macros |
|---|---|---|
| Sample buffer | 8 × 2,048 × 24 | 8 of 2048×39 |
| Transform memory | 8 × 2,048 × 36 | 8 of 2048×39 |
| Pilot store, slots and latest pilot, pooled | 4 × 2,273 × 37 and 2,273 × 70 | 5 + 3 of 2048×39 |
| Data delay, pooled | 3 × 6,817 × 36 | 10 of 2048×39 |
| Previous-symbol store, pooled | 2 × 3,077 × 36 | 3 of 2048×39 |
| One-dimensional tap-value pilots | 187 × 196, two-port | 8 of 128×64 register file |
| Per branch | 2,955,264 macro bits in 37 macros, and 65,536 bits in 8 register files | 45 |
| Guard sample line (shared) | 8,192 × 16 | 4 of 2048×39 |
| Guard product lines (shared) | 2,048 × 53 and 512 × 53 | 20 of 128×64, two-port |
| Reference-sign replicas (shared) | 2 × 214 × 32 | 2 of 256×32 |
| One-branch build | 3,520,512 bits | 71 |

## Known issues

- The estimate kept by a fallback or an empty grid search, and the symbols after a mid-frame `TAP_CAP` write, are interpolated around the unclamped centre, as the receiver with `TAP_CAP` 0 is. At a 1/4 guard an echo that the list missed and that lies more than N/6 after that centre (a -6 dB echo 400 samples after the only listed path) then appears at its alias, as it does with `TAP_CAP` 0, where the clamped centre held it but lost 9 dB on every single path (design review R9-W1, by reasoning, not tested). The float model of `dv/py/top_float.py` still centres its fallback estimate on the grid centre at a 1/4 guard.
- A grid tap kept by the decision-directed search carries a zero value until the values job, so its tails inside the span meet no tail bound and can be committed as ghost taps, and the values job, strongest first, estimates it last (design review R9-W3, by reasoning about 1.8 dB at 30 dB with a -40 dB threshold, not tested). One values pass is made. After a grid search that left no estimate, a span at least as wide as the grid span still replaces the whole list. The top-level model does not see list clears, so its kept-estimate and rejected flags could go stale across a clear.
- Dropped windows and slips keep the epoch, so under drops the pilot store holds the pilot phases that the kept symbols lack from the last symbols that carried them, however long ago. That is exact on a static channel (`far_echo_drop_205_2k` and `_155_2k`: 19.7 to 24.8 dB at `TAP_CAP` 0 and 27.4 to 27.9 dB on the tap path where every such symbol was wrong before). It cannot follow a fading channel across the gap: in the floating-point check `py_drop_epoch` an echo at 155 samples fading at 10 Hz reads 20.9 dB under drops against 27.1 dB without, and at 100 Hz 1.4 dB (3.3 dB when a drop ended the epoch). With a steady tag step of 2 two pilot phases stay held from before the drops, and a step of the channel delay then leaves that half of the grid on the old channel with lock set (1.3 dB at `TAP_CAP` 0 in a reviewer's NumPy check, design review R11-W3). An output held for 10.5 symbol periods among the drops keeps the epoch once the trusted slope of the timing ramp is trained (`far_echo_stall_drop_153_2k`, `make long`), but an epoch that starts under drops (at lock, or after a gap of more than 8 windows in the first symbols of tracking) has no whole grid until its kept symbols carry all four phases, and never with a steady tag step of 2. Its symbols on the tap path take the held tap list with values from their own pilots, which has no age limit, so after a drift of the channel by 0.1 samples or a delay step they read wrong with lock set (R11-W2, reviewer's NumPy), and where the paths lie near the centre they read at tap-path quality (19.8 to 20.9 dB in `tap_drop_slow_out_2k` where the own pilots gave 25.7 to 26.3 dB). With `TAP_CAP` 0 such a symbol is interpolated from the third-carrier grid filled by holding (3.5 to 6.7 dB in `py_drop_epoch` for the first symbols of an epoch that starts under drops behind an echo at 205 samples). A slip among the drops no longer starts an epoch (`far_echo_slip_drop_205_2k`: 19.61 to 19.95 dB at `TAP_CAP` 0 after a symbol lost upstream, and `far_echo_loss_drop_199_2k` in `make long`, whose 9.0 million cycles pass the 900 s limit of a CI test under the coverage build on a loaded machine), but a false slip now writes pilots of a wrong class into the live epoch. In `py_drop_epoch` that costs one or two outputs around it without drops, and with every other window dropped it costs every later output while the drops last unless the wrong class is one the kept symbols carry, as a new epoch at the slip did too (design review R12-W2). The same holds for a real slip whose first symbol was not clear and left with the old phase, since its data carriers go into the store as pilots (R12-W1, reviewer's NumPy: every later output at 4.4 dB under such drops). Withdrawing such a symbol's pilots was proposed and not built. Outputs that read wrong with lock set are data corruption, so this blocks release 1.0. No drop test runs in one-dimensional mode with `TAP_CAP` 0 or at 8K at the top level, no top-level test moves the window between a search and a symbol that takes the held list, and epoch and tag wrap are not exercised.
- After a channel step earlier than `BACKOFF` the window follows only once a group mean of four rises shows it, and the outputs until then are wrong with lock set (`early_step_2k_g4`: 10.2 to 12.3 dB before the move, `early_step_2k_g8`: 12.9 to 16.3 dB). The move leaves a residual of up to `BACKOFF`, so the window can open at the first useful sample with no margin. With the narrower early band, noise can move the schedule earlier in a static channel (`gisync_echo_long`, one scenario). The long 8K runs at `TAP_CAP` 0 were not run after the change.
- Two branches after a level step: at the reset `NOISE_CTRL.AVG_SHIFT` of 4 the combined outputs of `branch_step_2k_2b` stay at 14.4 to 15.3 dB for 20 symbols after a 13 dB step, under the 16.12 dB bound, which we take to be the stepped branch's noise average carrying symbols from across the step (not probed), so the test runs with `AVG_SHIFT` 0. The equalizer takes `BRANCH_OK` of the newest measured symbol, about three symbols ahead of the output, so the three outputs before a branch falls out are combined from the other branch alone (13.7 to 14.4 dB against about 27 dB). A signal whose continual pilots vote under three quarters after a fall of more than 12 dB is not followed by the floor (two paths at ±100 Hz vote about 64%), so with one branch it loses lock and with two it stays out of the sums. The leak of a tone branch into the sums with the vote on is bounded by calculation only.
- When the guard correlator's schedule moves, the back-off centre moves for every symbol in the data delay at once, as list centres do. No top-level test covers this.
- The reset reaches the units through two registers, so the logic is in reset two cycles after `i_rst_n` and the ports stay closed until then. An access held across a reset is served when the ports open (`reset_ports`), and a table write whose first access cycle came before the ports closed lands although the master never sees its `o_pready` (specified, not tested at the top level). `tb_top` forces the unit reset copies low for the first three clock edges, which would hide a pipeline that fails to flush from unknown state; only `make netlist` starts it from unknown state. Which cycle's `STATUS.STOPPED` decides a table access, and the first cycle in which the input slot opens after reset, are not specified (design review R10-W15, R10-W16). The `dd` unit test accepts a `vb_dd` request in the first reset cycle, because it is not gated with the reset and reaches no bank, and the checks of `vb_ram_pool` start after the first clock edge, because its enables are not gated with the reset either.
- A compiler cache shared between work trees once returned an object built from an older source for a unit testbench. CI starts from an empty cache, but the planted-fault copies of one run share it.
- In two-dimensional mode the first output symbols of an epoch hold pilots of later symbols. With an echo that turns 10 degrees per symbol, `step_2k` gives 8.6 and 12.8 dB on the first two symbols after lock against the 15 dB bound (listed in `dv/known_fail.mk`). Estimating them from their own pilots would follow the turn but aliases any echo beyond N/64 of the centre (`make test-py_epoch_start`), so holding is kept.
- The tap model loses against interpolation on dense path clusters and at high SNR, in the RTL and the float model alike: `py_float_dense` (5 to 11 dB on dense clusters, listed), and 1.1 to 2.2 dB in the float comparison runs `float_2k_g8_echo_30_taps_dd`, `rand_2k_a_taps_dd` and `rand_2k_c_taps_dd`. A path between samples spreads over several taps, so `TAP_CAP` 8 cannot hold two such paths: `tap_deep_fade_2k` (listed) reads 12.6 to 13.0 dB against 15 dB, and the float model on the same carriers gives 13.32 dB at `TAP_CAP` 8 and 17.06 dB from 12 up (`float_tap_deep_fade_2k`); `tap_deep_fade_taps32_2k` passes at 16.80 dB. Firmware should allow about four taps per path. On two paths one sample apart the specified search leaves an error 26 to 28 dB under the channel power without noise.
- `place_pre_echo_2k` and `place_close_2k` (listed) read 11.73 and 14.05 dB against 15 dB at seed 1. The drawn path phases put notches 42 and 45 dB deep into the channel, and the true channel on the same received carriers gives 12.97 and 14.73 dB (`float_place_pre_echo_2k`, `float_place_close_2k`, `dv/py/record_limits.py`), so the bound is not met by any estimator on this draw. The RTL now reads 1.2 and 0.7 dB under the true channel, against about 0 dB when that comparison was made. The same figures were read on the tree before this landing's mends, and the cause was not traced.
- `rand_2k_b_taps_dd` (`make long`, listed) reads 10.01 dB against 10.83 dB on ideal reception and was not rerun with the rise timing. `rand_2k_e` and `rand_2k_g` (`make long`, listed, 1/16 guard, timed from the correlation peak) miss the ideal-reception bound by 3.88 and 0.66 dB. `rand_2k_b` now passes at 3.56 dB against 3.65 dB, 1.1 dB lower than with the peak timing, because its 501-sample channel reaches past the interpolation span while the centre stays at `BACKOFF`.
- `tap_far_path_8k` (`make long`, listed) puts a -3 dB echo exactly 2,048 samples (N/4) after the main path at 8K 1/4. The guard correlator takes that lag for a 2K guard, the receiver acquires 2K first, restarts, locks on 8K, and its first 8K outputs are the right symbols at -4.26 and 1.73 dB, with no snapshot tap on a path. A trough test in mode detection (a peak counts only in a block that also falls to noise, after the mean of the previous period is removed) made it lock on 8K at once, but moved symbol starts later under echoes and failed four CI tests that had passed (`rand_2k_a`, `rand_2k_b`, `tap_window_move_2k`, `tap_reject_near_2k`), so it was withdrawn and is not in the repository. With it the run still failed: by reasoning, not probed, an echo at N/4 gives each pilot-phase class its own channel gain over the whole band, up to 15 dB apart against the pilots' 2.5 dB boost, so the pilot phase follows the channel (design review R6-M1, R6-M4). A NumPy model of the N/4 echo confirmed R6-M4 (the sent class has the largest energy on 515 of 1,152 symbols in 8K), and a rule that takes each class energy over the energy of the data carriers with the same k mod 4 gave the right phase there and in this run (first 8K outputs at a best gain of 1.05), but raised false slips in flat channels at 0 and 1 dB SNR past `py_phase_margin`, so it was withdrawn (design review R7-M1, R7-M2). With it the run still failed, because the first search spans -665 to 2,065 and the echo at 2,072 aliases to -659 (R7-M4). Paths 2,040 samples apart pass. This is data corruption with lock set on a channel with an echo at exactly N/4, and it blocks release 1.0. On a branch not merged in this landing, a rule that divides each pilot class by the mean of its off-grid references while they lie within 3/2, and by its own reference otherwise, together with a first grid search raised by G/32, gave an 8K lock with the right phase and both paths at their own delays after the 2K detour (13.4 to 17.4 dB), but the rule takes more false slips than the class energies behind an echo near N/12 (design review R8-M1, R8-M2, R8-W5), and when the guard correlator holds the later path the main path stays at its alias with lock set (R8-M3). The coherent phase decision (R10-D2), which the NumPy check finds right behind an echo at N/4, was not run on it.
- Behind an echo at a multiple of N/12 every pilot class sees its own channel gain, so the class energies follow the channel. The phase is now taken from the coherent pilot correlation wherever it is clear (R10-D2): `phase_echo_n12_2k` and `phase_echo_n12_turn_2k_2b` take no slip and are bit-exact, and `py_phase_echo_n12` finds no false slip behind a -3 to -10 dB echo at N/12 or N/4 in 2K and 8K, static or at 100 Hz, nor over 200,000 flat symbols at 0 and 1 dB (`py_phase_margin`). `phase_echo_n12_8k` (`make long`) passes too, with no slip. A strong echo at N/12 leaves the sent class too weak for the coherent floor at low SNR (R10-W2), and an energy winner with four times the energy of the weakest class is therefore refused: `phase_echo_low_snr_2k` (-1.4 dB exactly 2,048/12 samples late, 10 dB SNR, QPSK) takes no slip in 26 outputs, all at 7.55 dB and more weighted by the channel power, and `py_phase_tracking` finds no false slip in 20,000 2K symbols behind -1.2 to -1.8 dB at 10 dB in one and in two branches (1,342 and 123 in QPSK without the refusal), with a real slip found on its first symbol as often as without it in every channel of that check. After a symbol lost or repeated upstream with the sent class in the notch of a -1.5 dB echo at N/12 (10 dB SNR, QPSK), the first symbol takes no third phase, but on 25.7% of such symbols it is not clear, keeps the old phase and leaves against the old pilot map before the slip is taken on the next symbol (`py_phase_tracking`). With the echo at 180 degrees every event does so: `phase_echo_events_2k` (listed) counts one slip per event and 8 outputs against the old map with lock set. This breaks the requirement that the phase resynchronizes before any carrier leaves against the wrong map, and blocks release 1.0 (design review R12-W3). A refused symbol in tracking whose expected class does not have the largest ratio counts as bad for lock (46 of those 20,000 symbols in one branch) but leaves the good run as it is, so behind a 0 dB echo at exact antiphase lock still sets after at most 6 tracked symbols in `py_phase_tracking`, against up to 32 or none within 60 when a refusal resets the run. The top-level model takes the phase from the RTL's descriptors, so the loops' decision is checked against an independent model only in the `refmodel` and `loops` unit tests.
- The output after a restart that was read as matching no sent symbol (`float_2k_g8_highway_20_1d_taps`, `level_rise_2k`) was the testbench's record search (design review R6-R1, R6-R4). The restart check (`dv/top/vb_restart_check.sv`) compares every cleared field of the loops, mode detection, sequencer, tap estimator and equalizer with its cold value at every start and restart, the kept state with what the table keeps, the data-delay descriptors and the guard correlators' pass and fill state, and reports the fields whose stale value already equalled the cold one. The pilot-store valid bits and the snapshot state are not compared. An alias result in the cycle of a restart is now blocked by the clear (R7-R2, R8-R1), which the `place` unit test checks; no top-level test aims one at a restart. `restart_false_acq_1d_taps_2k` (14.80 and 14.87 dB against 15 dB, cause not found, R8-R3) and `restart_branch_fade_taps_2k_2b` (noise taps of the fading branch pull the window early, then a second window swing that was not traced, R8-R4) fail in `make long` (listed). 8K detection takes a sample as good at 2\|S\|/E of 1/4 (R8-R2); apart from `restart_cut_8k`, which ran before that change, no 8K restart run has a result, and `acq_8k` was not run again with it.
- `alias_pre_echo_2k` (listed) and `alias_pre_echo_8k` (`make long`, listed) no longer need a trial, because the rise timing's first window already reaches their pre-echoes. Both place the pre-echo at `MARGIN` and meet their MER bound, but fail their own check that a trial moved the list. The review of the trial left open (design review R5-3 to R5-10, R8-W6, R8-W7, R8-A6): a stray or noise tap can arm a trial that then wins by chance and moves the window for several symbols, a wrong win on a real late echo is not undone, a dead branch or one whose search falls back blocks the trial, an aliased cluster wider than the stated 15 samples (a pre-echo transmitter with two paths 10 samples apart) is not armed and stays at its alias, `TAU_C` after a won trial disagrees with the snapshot, and the occupancy runs never take the trial (its 23,353 cycles in 8K, about 81.8% in one-dimensional mode, are worked out, not measured). The top-level model does not follow the list move after a won trial and, with two branches, accepts the arming rule on any set of branches.
- Occupancy: `occupancy_8k[_1d][_2b]` stop after four output symbols. The frame runs send 174 input symbols. `occupancy_frame_8k` (59.4%, two landings ago) and `occupancy_frame_8k_1d` (76.6%, on the tree before this landing's merges, 2,250 s of CPU) reach their end condition with no drop. Both two-branch frame runs and `occupancy_frame_8k_mode_change` have no result (one was stopped before lock for lack of a slot), and the two-branch figures were measured before the alias trial and the fix that keeps one-dimensional lists (R5-11). None of the occupancy runs takes an alias trial (design review R8-W10): the one-dimensional peak with a trial, about 81.8%, is worked out, not measured.
- On the 32 paths within 128 samples of the occupancy channel the tap estimate reads 4.33 dB against 14.56 dB for the interpolated estimate alone, and the float model of the same search gives 4.31 dB on the same carriers (`float_occupancy_8k`, design review R6-C1). This is the tap model on dense clusters, not the RTL, and no rule yet falls back to interpolation when the tap model does not fit.
- The snapshot reads the estimator's held list, which is now tagged and emptied at a restart, stop or tap cap of 0. A branch whose grid search commits nothing shows an empty snapshot even if its decision-directed pass writes taps in the same symbol, and a symbol discarded after its grid search leaves its tap counts to the next symbol that leaves if that one runs no search. `SNAP_INFO.EXP` is not compared with the model at the top level. No top-level run rejects a tap pick, so the rule that a rejected delay is never picked again is checked by the `tapest` unit test and `ap_pick_new`.
- A tap value can still saturate in the gain correction when the interpolator's gain at its distance is below 0.6 and its CIR peak is near full scale. Whether a top-level test reaches a CIR peak above 109,070 was not checked.
- A slope whose continual pilots agree to less than 7/8, or which reads more than about 61 ppm (times the tag step for the ramp), moves neither the sampling loop nor the timing ramp (`delay_step_62_2k`, `delay_step_119_2k`). Two equal paths at ±100 Hz agree to less than that in 8K, so there the residual left by the acquisition load stays while the Doppler lasts (design review R11-W6, by reasoning, `o_sfo` not checked by a test), and below about 6 dB SNR the loop also stops taking slopes while lock can hold. A step only partly mixed into a symbol can still pass both tests, but the ramp keeps a slope only once the next kept symbol's slope is usable too, so the two symbols a step mixes leave a predicted step in the ramp instead (`delay_step_43_2k_g4`, `py_timing_ramp`). `delay_step_early_36_2k` (listed) reads 28.51 dB on average after the step, against 26.15 dB before this rule, but one output at 27.80 dB misses its bound of 27.94 dB; the pilot noise of the two mixed symbols stays in the ramp (up to 0.015 samples at 30 dB in `py_timing_ramp`). The trusted slope that the prediction uses learns only from one-tag slopes, so under steady drops of every other window it never trains (design review R12-W9). The carrier loop and `o_cpe` still take the common phase of the symbols around a step, and the pilot store interpolates across the step for the symbols next to it (the delay-step tests leave the seven records around the step unjudged).
- The placement's drift correction and the sampling loop's integral gears are checked in the `place` and `loops` unit tests. No top-level test reaches half a sample of drift, `place_drift_2k` (`make long`) also passes under the old loop rule, the gears were not measured at 8K or at ±100 ppm at the top level, and the carrier loop has no gears.
- The noise estimate is corrected for the bias of decision errors by a table per constellation over the measured MER. On the tap path at 25 and 30 dB SNR it reads 1.7 to 4.2 dB over the AWGN, because the noise at the decision carries a receiver residual near -26 dB, the sidelobes of a path between samples that fall under `START` (design review R8-H1) (`noise_2k_64qam_30` in CI, `noise_2k_64qam_25` and `noise_2k_qpsk_30` in `make long`, listed). With two branches or a frequency-selective channel the correction is taken from the combined MER and is only approximate (design review R7-N3). The `MER` register is not corrected.
- Lock: the continual-pilot vote (`LOCK_VOTE`, reset 7/16) catches a tone on one pilot at any level (design review R7-L2). Its per-pilot ratio is fixed at 1/2 and does not follow `THRESH`, and in 2K a noise-only branch passes the vote on about 3.5·10^-3 of its symbols. In 8K the reset `THRESH` holds two paths at ±f_d only to about 125 Hz by reasoning; `level_doppler_100_8k` and `level_doppler_150_8k` (`make long`) were not run to the end, and `level_no_pilots_8k` ran 51 of 80 symbols without lock and timed out. After a guard change, windows still on the old timing read up to 0.95 of `THRESH`, which can delay lock loss.
- `lock_level_sweep_2k` (listed) holds lock from 30 dB under full scale and is bit-exact, but reads 14.21 to 14.95 dB against 15 dB on the symbols where its 1.5 dB-per-symbol ramp starts or ends, because time interpolation over four symbols cannot follow the bend. `restart_fade_2k` and `restart_fade_1d_2k` now take the signal away for 20 symbols, because lock must hold through a 10 dB fade (design review R7-L3).
- Until the alias trial moves the list, symbols leave with lock set at low MER and no status bit marks them: tags 24 to 29 at 5.5 to 12.7 dB in one-dimensional mode (`alias_after_lock_1d_2k`, design review R8-A3) and eight symbols at 4.3 to 12.0 dB in two-dimensional mode (`alias_after_lock_2k`, R7-H2).
- Highway through long echoes (`highway_echo_1d_2k` and `highway_echo_1d_2k_2b`, `make long`, listed): lock holds and the RTL equals the float model, but the specified one-dimensional tap path misses the per-symbol bound from the realized ICI and noise by up to 5.2 dB in one branch on the merged tree and 9.3 dB in two (design review R7-H4, R7-H5). The cause was traced in the float model on a branch (design review R8-H1): the timing loop leaves every path about 0.15 samples off the sample grid, and the 33-word kernel leaves the 1/D tails of the several taps each path then needs. A 129-word kernel with `START` set from the noise took the run to 2 of 70 symbols under the bound (by 0.04 dB at most), but it fails `py_float_model` and its occupancy and synthesis were not measured, so it is not merged. `highway_echo_1d_8k` and the 8K alias-after-lock runs did not finish.
- The fallback rule is off at reset, because no fixed level keeps the tap path's gains at 10 to 20 dB and removes its losses at 27 to 30 dB. With a level set, a fallback in one-dimensional mode replaces the tap values by the own-pilot interpolation only while every tap lies within N/64 of the unclamped centre (R10-D1). That reach is 32 samples in 2K and 128 in 8K (`py_own_pilot_reach`, `fallback_1d_reach_162_2k`, `fallback_1d_reach_40_2k`). The first search after lock is judged against the centre that `BACKOFF` gives, so in `fallback_1d_near_2k` (listed) it keeps taps 33 to 35 samples from it and that symbol reads 14.66 dB against 15 dB. One weak tap beyond the reach, a noise pick or a ghost of a wide cluster, keeps a tap estimate that the fallback should have replaced (R10-W3, now from 32 samples, R12-W10), and a decision-directed search that falls back before it finds the grid's echo beyond the reach again lets `REINTERP_DD` show that echo at its alias (R10-W4); neither is tested. `fallback_1d_echo_2k` (listed) keeps its taps behind a -4 dB echo 254 samples late as specified and is bit-exact, but reads 13.16 to 13.97 dB against 15 dB with the paths between samples, as it does with the fallback off, while `fallback_1d_echo_whole_2k` passes at 24.78 dB with the paths on whole samples; the cause was not traced. A fallback on one branch stops the alias trial (R7-F5), the levels are absolute energies, and every decision-directed search falls back at the documented `DD_LEVEL` rule (R7-F6, `fallback_none_2k` listed). The level rule was fitted to five recorded runs and not tried on others.
- `rand_2k_a_30` (`make float-set`, listed) reads 13.08 dB against 13.61 dB on ideal reception, after the window offset moved to 19 and 32 samples in a 64-sample guard. The RTL equals the float model on its own carriers.
- `rand_2k_e_20`, `rand_2k_e_20_1d` and `rand_2k_g_20` (`make float-set`, listed) miss ideal reception by 0.6 to 1.2 dB through the peak timing of the 1/16 guard, as `rand_2k_e` and `rand_2k_g` do, and `rand_2k_c_20_1d` misses by 1.0 dB in one dimension, cause not traced (the same channel passes in two dimensions). In all four the RTL equals the float model.
- A wrong mode that reaches the loops is found only by lock loss in tracking, after carriers of the wrong mode have left (design review R6-M3).
- Carrier tables that mark fewer data carriers than the mode's count leave a symbol without `tlast` (an assertion fires). A stop requested while a job runs waits for that job, because jobs have no abort. Shadowed registers are copied at symbol index 0 of a frame; if that symbol is dropped, the change waits a frame.
- In one-dimensional mode up to 9 carriers at each band edge hold the nearest centred value instead of a band-edge set.
- The continual-pilot and TPS positions in `dv/tests/cases/dvbt_positions.txt` were taken from public implementations that agree and checked by counts and the grid rule, not read from the standard itself.
- The output-order proofs run one branch and the final pass only. Two-branch combining and the first pass's decision stream to `vb_dd` are not proved, the tag steps from `vb_loops` are an assumption of the harness, and the descriptor content of the data-delay slots is left to the `seq` unit test.
- `lock_forced_8k` (CI) feeds 8K input at one sample per 10 cycles, faster than 10 Msps, to keep its run time near two minutes.
- CI time: `.ci/run` (coverage, formal and planted faults included) took about 27 minutes on this 8-core machine in an earlier landing, within the half-hour aim, and 62 minutes in this landing's final run with 191 tests, with little else on the machine, over that aim. Two tests of this landing (`far_echo_loss_drop_199_2k`, `far_echo_stall_drop_153_2k`) run in `make long` because the first passed the 900 s limit of a CI test under the coverage build on a loaded machine. On 2 cores it would take well over an hour.
- `make synth BLOCK=vb_pilot` meets setup by +118.4 ps with the coherent correlation (126,856 cells), after the walker select was taken from a copy of `i_ext_data` made at the job start and the position tables were given an early settle time (they leave flops in `vb_regs`). Its fast-corner hold before the clock tree misses by 1.3 ps on one port path (`i_set` into `o_tm_req`).
- Timing: setup of the full build before placement and the two unit layouts meet the sign-off constraints, but the block as a whole is not signed off. Fast-corner hold before clock-tree synthesis misses on the full build by 17.3 ps on 1,009 endpoints, all registers that drive a macro pin directly (a fast-corner flop's clock-to-output is under the macros' 50 ps hold time plus the 15 ps uncertainty), and by 0.4 ps from `i_rst_n` into the pin register of `vb_reset_pipe`. Hold repair after the clock tree fixes such paths in the routed `vb_seq` and `vb_dd`, but no unit with macros was laid out. `make synth BLOCK=vb_regs` misses fast-corner hold by 37.8 ps before the clock tree on receiver-side ports and registers driving macro pins, and its layout stopped in global routing on congestion (GRT-0116), as did that of `vb_loops` (61,448 cells) in this landing. The reset estimate assumes each unit register sits in the middle of its unit and counts only named cells of a unit's area. The wires between units and the skew between the clock trees of two units are timed by no run. Every port is timed from an ideal external clock, so hold repair adds buffers on port paths. `vb_fint`, `vb_eq`, `vb_pilot`, `vb_tapest` and `vb_tapest_pilot_ls` are each over 60,000 cells and do not fit this machine's memory whole; they would have to be split along their sub-units. The two-branch build was not synthesized: `make synth BLOCK=vb_top_2b` was killed for memory twice in an earlier landing and ran for over three hours without finishing in the one after.
- The synthesis of the 082a251 tree shows where the cells go: eight rotators are 80% of `vb_tapest_pilot_ls` (150,575 cells), 23 multipliers 44% of `vb_tapest` (134,809), three FIFOs in flops 29% of `vb_eq` (90,628), and in `vb_pilot` (107,208) 14 multipliers, two walkers with 177-way position-table multiplexers and a FIFO in flops (`doc/architecture.rst`). Only `vb_regs` was corrected. The position tables, kernel and gains (4,803 bits) stay in flops, because several readers index them in the same cycle. Two adders of the tap estimator's update could be shared (about 5,000 cells) and the equalizer's FIFOs could be macros (design review R8-S3, R8-S4); neither was done. The macro total of 73 in the one-branch build with the new register files is from unit figures, not a full build.
- The twelve `vb_rotate` instances took a fifth of the cells, about 60,000 of them for quarter-sine tables built as logic. Each rotator now reads two octant tables of 1,025 entries with one index instead of the 2,049-entry quarter wave twice, with the same values (`make test-tint`, `test-fint`, `test-pilot_ls` pass unchanged). The cells saved were not measured, because the full build of this landing predates the change.
- Memories exceed the plan: 37 macros per branch against about 33 (pilot store 8 against 6, previous-symbol store 3 against 1 to 2), 20 two-port guard-line macros the plan does not list, and the one-dimensional tap-value job's pilot RAM. The reasons are in the architecture's memory section.
- Window placement still comes from coarse timing alone while `TAP_CAP` is 0, so `rand_2k_e` and `rand_2k_g` (`make long`, listed) keep their losses. A placement search on every output symbol at cap 0 with an estimate centre was built again, but its job list for a 2K 1/4 symbol (31,578 cycles) exceeds the period at the tests' input rate of one sample per 10 cycles, so six `path*_2k` runs that pass dropped a window, and a review found that at cap 0 it would interpolate an untried pre-echo alias around the estimate centre and, in one-dimensional mode, place the window on Doppler images of the grid (design review R7-P1 to R7-P3). It is not merged. On a branch it was rebuilt again with a per-symbol budget, the alias trial at cap 0 and the guard correlator's placement in one-dimensional mode. The six `path*_2k` runs pass there, but at one sample per 10 cycles no 2K symbol affords the search, and a symbol that takes the trial at cap 0 is equalized from at most eight placement taps (16.1 to 16.8 dB against 26.7 to 27.3 dB in `alias_place_2k`), with further faults found by review (design review R8-P1, R8-W1 to R8-W3, R8-W9, R8-W11). It is not merged.
- `vb_gisync` keeps its own four-entry input FIFO instead of `vb_fifo`. The NCO keeps its own sine table in `vb_sine_pkg`, because it samples a different grid at a different scale.
- Recorded 8K float runs feed one sample per 20 cycles, faster than 10 Msps, and the tap-path runs one per 40 (2K) or 80 (8K) cycles.
- Verilator 5.052 drops the mask of a packed-struct field passed straight into a class constructor, and prints such a field of an array element with unmasked upper bits. The model and the record copy such fields into sized locals first; other call sites have not been searched.
