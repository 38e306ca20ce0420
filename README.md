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
placement, alias, restart and level tests. A restart (lock loss, or an
acquisition that gives up) leaves the receiver as a cold start would, apart
from the symbol numbering, and the loops chapter lists what each unit clears
and keeps.

Features that work:

- resampler and derotator, with an eight-tap cubic Farrow kernel flat to the
  DVB-T band edge, and sampling-offset tracking with a per-epoch timing ramp;
- mode and guard detection, also under an echo of 0.95 of the main path late
  in the guard, and coarse timing from the rise of the guard correlation for
  guards of 256 samples and more (from its peak for 64 and 128);
- lock judged by the ratio of continual-pilot quality to the pilots' own
  power, so it does not depend on the input level, with a floor against the
  branch's recent power and a margin before a pilot-phase change counts as a
  slip;
- the FFT engine, pilot measurement and extraction, time interpolation over
  four symbols and cubic frequency interpolation;
- the tap search with carrier-scale thresholds, re-estimation and the tap
  vector (`TAP_CAP` above 0), with FFT window placement from the tap list
  (earliest tap at `WIN_CTRL.MARGIN`, pre-echoes included), the
  interpolation centre from the list, and an alias trial that tells a
  pre-echo from the late echo it looks like on the third-carrier grid
  (two-dimensional mode);
- the decision-directed pass (`CTRL.DD_ENABLE`) with its own thresholds;
- one-dimensional mode, with the grid search on the third-carrier grid and
  tap values by single-tap LS on the output symbol's own pilots;
- equalization, maximum-ratio combining of two branches with a dead branch
  left out, noise, MER and reliability;
- drops, slips, stop, reset, lock loss, the register file with its tables
  and a `VERSION` register that reads 1.0,
  the CIR snapshot of each branch, which is emptied with the tap list at a
  restart, stop or tap cap of 0, and the tap and iteration statistics.

Release 1.0 is not made yet, although `VERSION` already reads 1.0. A release
has all its features and no known data corruption or hang, and this tree still
sends wrong symbols with lock set behind an echo at exactly N/4
(`tap_far_path_8k`), can hold lock on a tone at a continual pilot after the
signal is lost, places the window from coarse timing alone while `TAP_CAP` is
0, and has not been laid out unit by unit. The known issues below give each.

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
| `make mutants` | Planted faults of `dv/mutants/table.tsv` against their tests |
| `make synth` | Synthesis and timing of the full one-branch `vb_top` on ASAP7 at 1,876 ps, slow corner, before placement (about 70 minutes on an idle machine, 2 hours 10 minutes under load); `BLOCK=units` runs every unit from its own file list with the same config and SDC, `BLOCK=vb_<unit>` one unit |
| `make pnr` | The OpenROAD flow through routing, unit by unit from one config and SDC (`BLOCK=vb_<unit>`) |
| `make netlist` | The synthesized one-branch `vb_top` from `make synth`, in Icarus from unknown state: every control output known after reset, then register and table accesses against the register table. `BLOCK=vb_seq` runs the routed `vb_seq` from `make pnr BLOCK=vb_seq` with a short job list |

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
| Unit and top-level tests | 116 of 128 pass. 12 fail and are listed in `dv/known_fail.mk`: `py_float_dense`, `step_2k`, `place_close_2k`, `place_pre_echo_2k`, `alias_pre_echo_2k`, `tap_deep_fade_2k`, `tap_iter_cap_2k`, `tap_reject_2k`, `lock_level_sweep_2k`, `level_fade_frame_2k`, `restart_fade_2k` and `restart_fade_1d_2k` | `make test` |
| Planted faults | 40 rows over every unit (M22 left when its line was rewritten; M31 to M41 were drawn since, M34 to M41 over the lock ratio, its floor and its margin): 38 killed, 2 (M15, M27) proved equivalent and waived. No row falls on the alias trial or the restart path | `make mutants` |
| Line and branch coverage of 90%, every exclusion with a reason, the test plan's cover points | Met: 98.7% of lines and 98.0% of branches over the 109 testbench runs that pass, every unit at 93.8% of lines and 95.7% of branches or above, five generated tables excluded with their reason. All 53 cover points of `dv/top/vb_cover.sv` are hit in CI, 8K output by `lock_forced_8k` and TPS rates 3/4 and 5/6 by `tps_rate_change_2k` | `make coverage-report` after `make test COVERAGE=1` |
| Channel MSE and MER within 0.5 dB of the float model, random channels, 10 to 30 dB SNR | Interpolation path, both estimation modes: within 0.01 dB in 44 runs. Tap path and decision-directed pass, two-dimensional: within 0.05 dB in 10 runs, 2K and 8K. Four of them were measured again after the tap values went to half scale (`float_2k_g8_echo_10_taps_dd`, `_echo_20_taps`, `_echo_30_taps_dd`, `_preecho_20_taps`), within 0.01 dB; the others predate that change. On the 32 paths of the occupancy channel (`float_occupancy_8k`) the RTL reads 4.33 dB and 14.09 dB MSE against 4.31 dB and 14.07 dB. One-dimensional tap path with the decision-directed pass (`float_2k_g8_highway_20_1d_taps_dd`): 11.94 dB against the float model's 11.70 dB, bit-exact. Without the pass (`float_2k_g8_highway_20_1d_taps`) it holds lock since the lock ratio and reads 2.61 dB as the float model does. Figures per run in `doc/float.rst` | `make test` (CI set), `make long` |
| First valid carrier within 16 symbols from cold in 8K, ±8 carriers, ±100 ppm | Met: lock after 14.05 and first carrier after 14.07 input symbols, output symbols at 22.50 dB lowest against the 15 dB bound, bit-exact against the model. Measured again, with the same figures, on the lock ratio on its own branch, not on the merged tree | `make long` (`acq_8k`), seed 1 |
| No dropped symbol, occupancy under 85% at 8K, 1/32, 10 Msps, 32 taps, one decision-directed pass | Met over the first output symbols: no drop, `OCC_PEAK` 264,950 cycles (58.8% of the symbol period) in two-dimensional mode and 344,872 cycles (76.6%) in one-dimensional mode at 12 sweeps in one branch on this tree; 233,368 cycles (51.8%) and 349,797 cycles (77.7%) in two branches, measured before the alias trial and the fix that keeps one-dimensional lists were merged. These runs stop after four output symbols, and none of them takes an alias trial. Over a whole frame after frame sync in one branch, two-dimensional mode: no drop, 94 symbols out, 267,384 cycles (59.4%), bit-exact, on the tree before this landing's merges. The one-dimensional and two-branch frame runs were not run on the longer signal (known issues) | `make long` (`occupancy_8k`, `occupancy_8k_1d`, `occupancy_8k_2b`, `occupancy_8k_1d_2b`, `occupancy_frame_8k`), seed 1 |
| Lock independent of the input level | The lock ratio reads 3,817 to 4,331 (units of 2^-12) on tracked 2K symbols at 10 dB SNR over two paths, 4,089 to 4,127 in 8K at 25 dB and 3,803 to 4,231 in `highway_1d_8k` (100 Hz), against 20 to 1,828 for pilotless 2K symbols and 40 to 1,440 for noise alone. The reset `THRESH` of 2,560 sits 1.49 times under the weakest signal symbol. `lock_level_sweep_2k` acquires 30 dB under full scale and holds lock through a sweep to full scale and back, `no_pilots_levels_2k` never locks from 0 to -30 dB, and `lock_fade_frame_2k` holds lock through a 10 dB fade of a whole frame (17.32 dB lowest). Measured on the lock branch before the merge | `make test-lock_snr10`, `test-no_pilots_reset`, `test-lock_level_sweep_2k`, `test-no_pilots_levels_2k`, `make long` (`lock_fade_frame_2k`, `acq_8k`, `highway_1d_8k`) |
| Restarts recover to a correct output | Pass in CI at 2K, seed 1, each bit-exact against the model from cold, every output of the last acquisition at 15 dB or better with consecutive tags: `restart_cut_2k`, `restart_cut_1d_2k`, `restart_cut_taps_2k`, `restart_cut_1d_taps_2k` (signal cut for ten periods, then new offsets and timing), `restart_mode_change_2k` (2K 1/32 to 1/4 while locked), `restart_false_acq_2k` (seven 8K symbols ahead of the signal), `restart_no_lock_2k` (a tracking run that restarts without lock) and `restart_branch_fade_2k_2b` (one branch fades out and back, lock held). Before the lock ratio was merged they read 16.60 to 19.52 dB lowest, and five `make long` 2K forms 16.00 to 19.43 dB. The 8K forms and three 2K forms in `make long` were not run. `restart_fade_2k` and `restart_fade_1d_2k` no longer restart in their 9 dB fade since the lock ratio (listed) | `make test-restart_<kind>_2k`, `make long` |
| MER at 2K against the transmitted points, 25 dB SNR, bound 15 dB | `acq_2k_g32` (1/32, -86.4 ppm) 21.05 to 21.84 dB, `acq_2k` (1/4, +30.6 ppm) 18.60 to 19.74 dB, seed 1 | `make test-acq_2k_g32`, `make test-acq_2k` |
| MER at 8K, one and two paths, every guard, bound 15 dB | `path1_8k_*` 22.7 to 23.7 dB and `path2_8k_g16`, `_g8`, `_g4` 18.3 to 19.0 dB, measured in an earlier landing. `path2_8k_g32` 18.26 to 18.90 dB with the rise timing, seed 1 | `make long` |
| Highway Doppler (100 Hz) in one-dimensional mode, lock held, MER bound from the ICI | 2K: lock held over 40 symbols, bit-exact, every symbol over its bound (channel-weighted MER, bound from the Jakes ICI at fd·Tu = 0.0224), lowest 19.12 dB against 17.05 dB. 8K: lock held over 16 symbols, bit-exact, one symbol 0.32 dB under its bound (known issues) | `make test-highway_1d_2k`, `make long` (`highway_1d_8k`) |
| Mode change two-dimensional to one-dimensional and back, no carrier lost, every symbol at its bound | Met in 2K: tags consecutive, the first three symbols after each change 18.17 to 19.35 dB against 15 dB, 222 symbols at 17.50 dB lowest | `make test-mode_change_1d_2k` |
| Alias trial: a transmitter 1,000 samples earlier at 8K 1/4 moves the window | The window includes it: the pre-echo sits at `MARGIN` and the output reads 21.86 dB or better (`alias_pre_echo_8k`). Since coarse timing comes from the rise of the correlation the first window already reaches this pre-echo, so no trial is needed there and the test's check that a trial moved the list fails (listed). Before the rise timing one won trial moved it, at 21.88 dB, bit-exact. The trial itself is exercised by `alias_pre_echo_400_2k` (2K 1/4, 400 samples early): one of 13 trials moves the list, 16.35 dB lowest, bit-exact | `make long`, `make test-alias_pre_echo_400_2k` |
| A path 1,024 samples from the interpolation centre at 8K 1/4 | Paths 2,040 samples apart, each 1,020 from the centre: both found, tap power within 0.02 dB of the channel, 24.91 dB lowest, bit-exact. With the paths exactly 2,048 apart the receiver first acquires 2K (known issues) | `make long` (`tap_far_path_2040_8k`, `tap_far_path_8k`) |
| 533 MHz on ASAP7 (1,876 ps, slow corner, before placement) | Met before placement on the full one-branch build of the tree at the start of this landing's work (the alias trial and rise timing merged): worst setup slack +186.6 ps, 874,967 cells, 257,048 µm², 71 macros, worst path inside the equalizer's datapath. The units changed since were synthesized alone from the same config and SDC: `vb_loops` +104.1 ps (lock ratio, floor and margin), and `vb_pilot` fails by 2.7 ps on one endpoint, the port path `i_desc[18]` into `ramp_first_r` of the timing ramp, which the lock change did not touch (known issues). `vb_regs` and `vb_top` (version register, `tlast` gate) were not synthesized again. Fast-corner hold before clock-tree synthesis is not met (known issues). Cells per unit are in the table below | `make synth`, `make synth BLOCK=vb_<unit>` |
| Layout (every net routed, no DRC, setup and hold at both corners) | `vb_seq`: routed, 0 DRC, setup +10.2 ps slow and +181.6 ps fast, hold +5.5 ps slow and +9.8 ps fast, 7,227 cells (1,280 of them hold buffers), 837.8 µm², from an earlier landing. `vb_dd` (13,771 cells) was stopped in detailed routing with 722 violations left after 80% of the first pass, after clock-tree synthesis had given +61.5 ps setup at the slow corner and +0.07 ps hold at the fast one. Six units are over 60,000 cells in the full build and do not fit this machine (known issues); the others were not laid out | `make pnr BLOCK=vb_seq`, `make pnr BLOCK=vb_dd` |
| Synthesized netlist from unknown state, one top-level test | `make netlist` on the full one-branch netlist of `make synth`: every control output but `o_m_axis_tlast` known from the first cycle after reset, 331 register and table accesses over 1,339 cycles match the register table except `VERSION`, which that netlist predates. `o_m_axis_tlast` is now gated with `tvalid` and `VERSION` is built, but no netlist with both has been made, so the test does not pass yet (known issues). 363 s to compile, 481 s CPU to run | `make netlist` |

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

- In two-dimensional mode the first output symbols of an epoch hold pilots of later symbols. With an echo that turns 10 degrees per symbol, `step_2k` gives 8.8 and 13.1 dB on the first two symbols after lock against the 15 dB bound (listed in `dv/known_fail.mk`). Estimating them from their own pilots would follow the turn but aliases any echo beyond N/64 of the centre (`make test-py_epoch_start`), so holding is kept.
- The tap model loses against interpolation on dense path clusters and at high SNR, in the RTL and the float model alike: `py_float_dense` (5 to 11 dB on dense clusters, listed), and 1.1 to 2.2 dB in the float comparison runs `float_2k_g8_echo_30_taps_dd`, `rand_2k_a_taps_dd` and `rand_2k_c_taps_dd`. A path between samples spreads over several taps, so `TAP_CAP` 8 cannot hold two such paths: `tap_deep_fade_2k` (listed) reads 12.6 to 13.0 dB against 15 dB, and the float model on the same carriers gives 13.32 dB at `TAP_CAP` 8 and 17.06 dB from 12 up (`float_tap_deep_fade_2k`); `tap_deep_fade_taps32_2k` passes at 16.80 dB. Firmware should allow about four taps per path. On two paths one sample apart the specified search leaves an error 26 to 28 dB under the channel power without noise.
- `place_pre_echo_2k` and `place_close_2k` (listed) read 12.8 and 14.7 dB against 15 dB at seed 1. The drawn path phases put notches 42 and 45 dB deep into the channel, and the true channel on the same received carriers gives 12.97 and 14.73 dB (`float_place_pre_echo_2k`, `float_place_close_2k`, `dv/py/record_limits.py`). The bound is not met by any estimator on this draw.
- `rand_2k_b_taps_dd` (`make long`, listed) reads 10.01 dB against 10.83 dB on ideal reception and was not rerun with the rise timing. `rand_2k_e` and `rand_2k_g` (`make long`, listed, 1/16 guard, timed from the correlation peak) miss the ideal-reception bound by 3.88 and 0.66 dB. `rand_2k_b` now passes at 3.56 dB against 3.65 dB, 1.1 dB lower than with the peak timing, because its 501-sample channel reaches past the interpolation span while the centre stays at `BACKOFF`.
- `tap_far_path_8k` (`make long`, listed) puts a -3 dB echo exactly 2,048 samples (N/4) after the main path at 8K 1/4. The guard correlator takes that lag for a 2K guard, the receiver acquires 2K first, restarts, locks on 8K, and its first 8K outputs are the right symbols at -4.26 and 1.73 dB, with no snapshot tap on a path. A trough test in mode detection (a peak counts only in a block that also falls to noise, after the mean of the previous period is removed) made it lock on 8K at once, but moved symbol starts later under echoes and failed four CI tests that had passed (`rand_2k_a`, `rand_2k_b`, `tap_window_move_2k`, `tap_reject_near_2k`), so it was withdrawn and is kept on the branch `trough-test`. With it the run still failed: by reasoning, not probed, an echo at N/4 gives each pilot-phase class its own channel gain over the whole band, up to 15 dB apart against the pilots' 2.5 dB boost, so the pilot phase follows the channel (design review R6-M1, R6-M4). Paths 2,040 samples apart pass. This is data corruption with lock set on a channel with an echo at exactly N/4, and it blocks release 1.0.
- The output after a restart that was read as matching no sent symbol (`float_2k_g8_highway_20_1d_taps`, `level_rise_2k`) was the testbench's record search, which looked for each output only among the eight records after the last one, while the tag steps further across a restart. The outputs were the right symbols and bit-exact (design review R6-R1, R6-R4). No restart fault in the RTL was found, and no check asserts that every unit's control state equals its reset value after a restart; the loops chapter's table of what a restart keeps was written from reading the RTL.
- `alias_pre_echo_2k` (listed) and `alias_pre_echo_8k` (`make long`, listed) no longer need a trial, because the rise timing's first window already reaches their pre-echoes. Both place the pre-echo at `MARGIN` and meet their MER bound, but fail their own check that a trial moved the list. The alias trial is taken in two-dimensional mode only, so a one-dimensional receiver reads such a pre-echo as a late echo. The review of the trial (design review R5-1 to R5-10) left open: a stray or noise tap can arm a trial that then wins by chance and moves the window for several symbols, a wrong win on a real late echo is not undone, a dead branch blocks the trial, clusters wider than 15 samples are not grouped, the symbol on which the trial runs leaves with the list as found, `TAU_C` after a won trial disagrees with the snapshot, no register counts trials, and the occupancy runs never take the trial (its 23,353 cycles in 8K are worked out, not measured). No planted fault covers the trial logic. The top-level model does not follow the list move after a won trial and, with two branches, accepts the arming rule on any set of branches.
- Occupancy: `occupancy_8k[_1d][_2b]` stop after four output symbols. The frame runs now send 174 input symbols, and `occupancy_frame_8k` reaches its end condition (59.4%, no drop). `occupancy_frame_8k_1d` (listed) and both two-branch frame runs were not run on the longer signal, and the two-branch figures were measured before the alias trial and the fix that keeps one-dimensional tap lists (R5-11). None of the occupancy runs takes an alias trial or a mode change. `occupancy_frame_8k` was timed out at its wall-clock limit on a loaded machine after its own pass line; it needs about 2,430 s of CPU.
- On the 32 paths within 128 samples of the occupancy channel the tap estimate reads 4.33 dB against 14.56 dB for the interpolated estimate alone, and the float model of the same search gives 4.31 dB on the same carriers (`float_occupancy_8k`, design review R6-C1). This is the tap model on dense clusters, not the RTL, and no rule yet falls back to interpolation when the tap model does not fit.
- The snapshot reads the estimator's held list, which is now tagged and emptied at a restart, stop or tap cap of 0. A branch whose grid search commits nothing shows an empty snapshot even if its decision-directed pass writes taps in the same symbol, and a symbol discarded after its grid search leaves its tap counts to the next symbol that leaves if that one runs no search. `SNAP_INFO.EXP` is not compared with the model at the top level. No top-level run rejects a tap pick, so the rule that a rejected delay is never picked again is checked by the `tapest` unit test and `ap_pick_new`.
- A tap value can still saturate in the gain correction when the interpolator's gain at its distance is below 0.6 and its CIR peak is near full scale. Whether a top-level test reaches a CIR peak above 109,070 was not checked.
- After a `TAP_CAP` write in mid-frame in two-dimensional mode at a 1/4 guard, the symbols up to the next frame start are interpolated around the clamped centre (188 in 2K) while the path is at 16. By the float model this costs about 0.6 dB of in-phase gain. This was found by reasoning and is not tested.
- The placement's drift correction and the sampling loop's integral gears are checked in the `place` and `loops` unit tests. No top-level test reaches half a sample of drift, `place_drift_2k` (`make long`) also passes under the old loop rule, the gears were not measured at 8K or at ±100 ppm at the top level, and the carrier loop has no gears.
- The noise estimate comes from decision errors. With 64-QAM at 10 dB SNR it reads 2.8 to 4.8 dB under the AWGN, and at 20 to 30 dB 0.1 to 2.2 dB over, because the estimate's own error counts as noise.
- Lock ratio (design review R6-L5 to R6-L7, from a review of the change): the power floor does not catch a tone on a continual pilot when the pilot power falls by 9 dB or less at the loss (for example behind a gain control that restores the level), or when a branch carries the tone from acquisition on, so such a branch can hold lock on no signal; a per-pilot vote would be needed. A noise-only branch passes the reset ratio with a probability under 6·10^-5 per symbol in 2K. In 8K the reset `THRESH` holds two paths at ±f_d only to about 125 Hz (195 km/h at 690 MHz), which was worked out, not run. No 8K pilotless signal was run. After a guard change, windows still on the old timing read up to 0.95 of `THRESH`, which can delay lock loss.
- `lock_level_sweep_2k` (listed) holds lock from 30 dB under full scale and is bit-exact, but reads 14.21 to 14.95 dB against 15 dB on the symbols where its 1.5 dB-per-symbol ramp starts or ends, because time interpolation over four symbols cannot follow the bend. `level_sweep_2k`, `level_rise_2k` and `level_no_pilots_2k` pass with the lock ratio. `level_fade_frame_2k` (listed) fades by 10 dB at once, which the power floor (9 dB) takes for a lost signal, so lock falls (design review R6-L8). `restart_fade_2k` and `restart_fade_1d_2k` (listed) wait for a restart in a 9 dB fade that no longer comes.
- A wrong mode that reaches the loops is found only by lock loss in tracking, after carriers of the wrong mode have left (design review R6-M3).
- Carrier tables that mark fewer data carriers than the mode's count leave a symbol without `tlast` (an assertion fires). A stop requested while a job runs waits for that job, because jobs have no abort. Shadowed registers are copied at symbol index 0 of a frame; if that symbol is dropped, the change waits a frame.
- In one-dimensional mode up to 9 carriers at each band edge hold the nearest centred value instead of a band-edge set. Two or more windows dropped in a row can leave grid positions of the old epoch invalid, which frequency interpolation fills.
- The continual-pilot and TPS positions in `dv/tests/cases/dvbt_positions.txt` were taken from public implementations that agree and checked by counts and the grid rule, not read from the standard itself.
- The output-order proofs run one branch and the final pass only. Two-branch combining and the first pass's decision stream to `vb_dd` are not proved, the tag steps from `vb_loops` are an assumption of the harness, and the descriptor content of the data-delay slots is left to the `seq` unit test.
- `lock_forced_8k` (CI) feeds 8K input at one sample per 10 cycles, faster than 10 Msps, to keep its run time near two minutes.
- CI time: `.ci/run` (coverage included) took 25 minutes 8 seconds on this 8-core machine with three of the fade and level tests not yet listed, inside the half-hour aim. On 2 cores it would take well over half an hour.
- `make synth BLOCK=vb_pilot` (107,323 cells) fails setup by 2.7 ps on one endpoint, from the input port `i_desc[18]` into `ramp_first_r`. In the full build the same unit met +275.0 ps before the lock change, where `i_desc` comes from a register in `vb_seq`, and the full build was not synthesized again. Not fixed.
- Fast-corner hold before clock-tree synthesis fails by up to 30.0 ps on 448 endpoints of the full build: `i_pwdata` goes straight into the reference-sign macros' write data. Layout: `vb_seq` passes `make pnr` from an earlier landing, `vb_dd` was stopped in detailed routing, `vb_loops` was stopped in detailed routing in an earlier landing, and `vb_ingress`, `vb_gisync`, `vb_fft` and `vb_tint` were not laid out. `vb_regs`, `vb_fint`, `vb_eq`, `vb_pilot`, `vb_tapest` and `vb_tapest_pilot_ls` are each over 60,000 cells and do not fit this machine's memory whole; they would have to be split along their sub-units. Every port is timed from an ideal external clock, so hold repair adds buffers on port paths (1,280 in `vb_seq`, 1,062 in `vb_dd`). The two-branch build was not synthesized. `make netlist` on the full one-branch netlist failed on `VERSION` and on `o_m_axis_tlast` unknown after reset (the output FIFO's storage has no reset); both are fixed in the RTL, and a new `make synth` (about 1 hour 50 minutes here) is needed before it can pass.
- The twelve `vb_rotate` instances take a fifth of the cells, about 60,000 of them for quarter-sine tables built as logic. Sharing one table per unit, or a ROM macro, was not tried.
- Memories exceed the plan: 37 macros per branch against about 33 (pilot store 8 against 6, previous-symbol store 3 against 1 to 2), 20 two-port guard-line macros the plan does not list, and the one-dimensional tap-value job's pilot RAM. The reasons are in the architecture's memory section.
- Window placement still comes from coarse timing alone while `TAP_CAP` is 0. A placement search on every output symbol with the tap cap at 0 was specified, built, reviewed and followed in the top-level model on the branch `place-search`, where its review's findings (noise taps walking the window in a fade, and a one-dimensional centre that pushed the main path out of the own-pilot span) are fixed and `place_search_2k` and `acq_8k` pass bit-exact. It is not merged, because two of its planted faults survive (one flips a flag that feeds only an assertion, one widens the cast of a constant) while the two waivers allowed are already used, and the branch was not run through the whole suite. `rand_2k_e` and `rand_2k_g` (1/16 guard) therefore still lose 3.9 and 0.7 dB to the float model, and `tap_reject_2k` (listed) still reads 12.60 to 13.52 dB with a best-fit gain of 1.08. On the branch the float model confirms its cause: around the clamped grid centre 188 the interpolated estimate gives 13.92 to 14.02 dB with gain 1.08, and around the path at 16 it gives 16.39 to 16.50 dB (`make test-py_estimate_centre` there).
- `vb_gisync` keeps its own four-entry input FIFO instead of `vb_fifo`. The NCO keeps its own sine table in `vb_sine_pkg`, because it samples a different grid at a different scale.
- Recorded 8K float runs feed one sample per 20 cycles, faster than 10 Msps, and the tap-path runs one per 40 (2K) or 80 (8K) cycles.
- Verilator 5.052 drops the mask of a packed-struct field passed straight into a class constructor, and prints such a field of an array element with unmasked upper bits. The model and the record copy such fields into sized locals first; other call sites have not been searched.
- Test prologues still repeat the snapshot request-and-wait loop in four test files, and `place_tests.sv` its own estimator prologue.
