# Vyborg-OFDM

Vyborg-OFDM is a DVB-T inner demodulator in SystemVerilog for 2K and 8K
reception with one or two antenna branches. Each branch has its own
8,192-point transform engine, the channel is estimated in time and frequency
from the pilots, and the block delivers equalized data carriers with an 8-bit
reliability each. It runs on one 533 MHz clock, and ASAP7 is the reference
flow. The design is specified in `doc/interface.rst` (ports, registers,
tables, formats) and the unit chapters beside it, and `doc/architecture.rst`
explains it.

```
 per branch b                                                      shared
 s_axis[b] -> vb_ingress --+--> vb_gisync ------------------------> vb_loops
              Farrow, NCO  |                                          |  ^
                           v                                          |  |
              vb_fft[b]: sample buffer -> transform memory            |  |
                           |   ^                                      |  |
              vb_pilot[b] measurement, extraction --------------------+--+
                           |   |
              vb_tint[b] pilot store, data delay
              vb_fint[b] cubic interpolation
              vb_tapest[b] tap search, re-estimation, tap vector
              vb_dd decision-directed pseudo-pilots (unit only, not wired)
              vb_eq reciprocal, combining, MER, reliability -----------> m_axis
 vb_seq runs the job list of every symbol.  vb_regs: APB4, tables, irq.
```

## Status

The single-estimate chain works end to end at the top level. From cold the
receiver acquires, locks, finds frame sync and sends every data carrier of
every symbol with consecutive tags, and every datapath test in CI meets its
15 dB MER bound at 25 dB SNR in 2K, in both estimation modes and in both
builds. A bit-accurate top-level model follows the RTL from the input port to
the output port and matches every output carrier, tag and the MER register.

The joint tap estimator `vb_tapest` is built, bit-exact against its model in
its own testbench, and instantiated in every branch. Its search finds echoes
at the top level (`tap_echo_2k`), but the estimate it builds does not yet
equalize correctly (see the known issues), so the default `TAP_CAP` of 0
keeps it out of the output path. The decision-directed unit `vb_dd` is built
and bit-exact against its model in its own testbench, but it is not wired,
because `vb_eq` does not yet send it the carriers it needs.

Features that work:

- resampler and derotator, with an eight-tap cubic Farrow kernel that is flat
  to the DVB-T band edge (its error that changes with the fractional delay is
  -36.7 dB rms, from `scripts/gen_farrow.py --compare`);
- mode and guard detection and coarse timing, also under an echo of 0.95 of
  the main path late in the guard;
- the FFT engine, pilot measurement and extraction, time interpolation over
  four symbols and cubic frequency interpolation centred on the main path;
- equalization, maximum-ratio combining of two branches, noise, MER and
  reliability;
- drops, slips, stop, reset and the register file with its tables;
- the tap search, re-estimation and tap vector, with the CIR snapshot per
  branch.

## Using it

| Command | What it does |
|---|---|
| `make lint test elab` | The test command; `.ci/run` runs it and then `make mutants` |
| `make lint` | Verilator `-Wall` and slang (`-Werror`) on both shipped builds |
| `make test` | Every self-checking test; known failures are listed in `dv/known_fail.mk` |
| `make elab` | Yosys reads both builds and rejects latches, loops, undriven and multiply driven nets |
| `make test-NAME` | One test, for example `make test-fft` or `make test-acq_2k` |
| `make long` | Top-level runs too long for CI (8K acquisition and paths, TPS latch after drops and slips) |
| `make formal` | SymbiYosys proofs under `formal/` |
| `make sqnr` | FFT SQNR against NumPy |
| `make mutants` | Planted faults of `dv/mutants/table.tsv` against their tests |
| `make synth` | Synthesis and timing of the full one-branch `vb_top` on ASAP7 at 1,876 ps, slow corner, before placement (about 70 minutes); `BLOCK=units` runs every unit from its own file list with the same config and SDC, `BLOCK=vb_<unit>` one unit |
| `make pnr` | The OpenROAD flow through routing, unit by unit from one config and SDC |

The shipped builds are `vb_top` with `NUM_BRANCHES` set to 1 and to 2, from
the file list `rtl/vb_top.f`. The software header is `sw/vb_regs.h`. Tests
need Verilator 5.052, slang, Yosys, SymbiYosys, Python 3 with NumPy, and
ccache, which `.ci/run` installs from Debian. Testbenches compile at `-O1`
and share one compiler cache per build folder.

## Measured results

| Target | Result | Measured by |
|---|---|---|
| 8K FFT SQNR of at least 65 dB on full-scale random QAM against NumPy | 68.91 dB forward, 68.68 dB inverse (2K: 70.19 dB and 70.11 dB) | `make sqnr` |
| 8K transform time (plan: about 14,500 cycles) | 14,436 cycles, 2K 3,158 | `make test-fft` |
| FFT bank addressing never conflicts, at 64 and 128 points | Proved (abc pdr, unbounded) | `make formal` |
| Lint and elaboration of both builds | Clean | `make lint`, `make elab` |
| Unit and top-level tests | 58 pass. 2 fail and are listed in `dv/known_fail.mk`: `py_float_dense` and `step_2k` | `make test` |
| Planted faults | 30 rows over every unit, vb_tapest and vb_dd included: 28 killed, 2 (M15, M27) proved equivalent and waived | `make mutants` |
| MER at 2K against the transmitted points, 25 dB SNR, bound 15 dB | `acq_2k_g32` (1/32, -86.4 ppm) 20.6 to 21.8 dB, `acq_2k` (1/4, +30.6 ppm) 18.6 to 19.7 dB, seed 1 | `make test-acq_2k_g32`, `make test-acq_2k` |
| No dropped symbol, occupancy under 85% at 8K, 1/32, 10 Msps, 32 taps, one decision-directed pass | Not measured: the decision-directed pass is not wired. With one echo, `TAP_CAP` 8 at 2K 1/4, `OCC_PEAK` is 17.7% of the 10 Msps symbol period | `make test-tap_echo_2k` |
| First valid carrier within 16 symbols from cold in 8K, ±8 carriers, ±100 ppm | Not met: lock after 14.05 input symbols and the first carrier after 14.07, but that symbol reaches 12.4 dB against the test's 15 dB bound (the next 15.7 dB) | `make long` (`acq_8k`), seed 1 |
| Channel MSE and MER within 0.5 dB of the float model | Not measured at the top level. The float model exists (`dv/py/float_model.py`), and on six channels the bit-exact tap-estimator model's MSE is within 0.06 dB of it | `make test-py_float_model` |
| 533 MHz on ASAP7 (1,876 ps, slow corner, before placement) | Not met for the full build: before this landing's fixes it missed by 376.9 ps (504,365 cells, 70 macros), and it has not been timed since. Each unit alone met after the path fixes (worst +16.6 ps, `vb_loops`), timed before the resampler, sequencer and pilot changes of this landing were merged. Of the changed units only `vb_eq` was timed again (+252.3 ps) | `make synth`, `make synth BLOCK=vb_<unit>` |

Memories of the one-branch build, as `make synth` counts them. The plan had
about 33 macros per branch; the reasons and the reductions that are possible
are in the architecture's memory section.

| Memory | Contents | Macros |
|---|---|---|
| Sample buffer | 8 × 2,048 × 24 | 8 of 2048×39 |
| Transform memory | 8 × 2,048 × 36 | 8 of 2048×39 |
| Pilot store | 4 × 2,273 × 37 and 2,273 × 70 | 12 of 2048×39 |
| Data delay | 3 × 6,817 × 36 | 12 of 2048×39 |
| Previous-symbol store | 2 × 4,096 × 36 | 4 of 2048×39 |
| Per branch | 3,514,368 macro bits | 44 |
| Guard sample line (shared) | 8,192 × 16 | 4 of 2048×39 |
| Guard product lines (shared) | 2,048 × 53 and 512 × 53 | 20 of 128×64, two-port |
| Reference-sign replicas (shared) | 2 × 214 × 32 | 2 of 256×32 |

## Known issues

- With the tap search on (`TAP_CAP` above 0), the estimate built from the tap vector reaches `vb_eq` on the mantissa scale of the two transforms instead of the carrier scale, so equalized carriers come out at about half amplitude (best-fit gain 0.505 in `tap_echo_2k`, which checks only the tap list). `vb_seq` must carry an estimate exponent per branch and `vb_eq` must apply it. Until then `TAP_CAP` must stay 0.
- `vb_dd` is not wired: `vb_eq` sends decisions of data carriers only, while `vb_dd` needs every active carrier with its kind, y and H1. Steps 8 to 11 of the job list run on a tie-off. The decision-directed pass, the one-dimensional tap values on the symbol's own pilots (no operation or job-list step exists for them), the occupancy target, the 0.5 dB float-model bounds at the top level and the mode-change test all wait for it.
- Window placement from the tap list, with the earliest tap at `WIN_CTRL.MARGIN`, and the interpolation centre from the committed taps' span are not built. Without a tap list the centre is the main path (`WIN_CTRL.BACKOFF`), so an echo more than N/16 after it (the second half of the guard at 1/8, the last three quarters at 1/4) aliases on the third-carrier grid.
- The second review of the tap-estimator and decision-directed chapters found open faults, each a row of `doc/design_review.rst` (R3-9 to R3-17): the estimate scale above, thresholds in mantissa units while the inverse transform's exponent changes, one threshold set for two searches with different noise floors, a held tap list with no tag, the one-dimensional grid search on the 1/12 response, the alias trial that has no job-list step, and snapshot completion with a branch that writes no tap vector.
- The float model of the specified tap search is 5 to 11 dB worse than interpolation on dense path clusters (`py_float_dense`, listed in `dv/known_fail.mk`), and paths one sample apart gain only about 0.5 dB after one re-estimation pass. The 64-word interpolator-gain table limits an echo 973 samples from the centre to about -27 dB of MSE under the noise, against -42 dB with the exact gain. The register file has the gain table, but no generator for its values exists yet.
- In two-dimensional mode the first output symbols of an epoch hold pilots of later symbols. With an echo that turns 10° per symbol, `step_2k` gives 8.7 and 13.0 dB on the first two symbols after lock against the 15 dB bound (listed in `dv/known_fail.mk`).
- `acq_8k` (`make long`) fails its MER bound on the first output symbol after lock: 8K 1/32 from cold locks after 14.05 input symbols and the first carrier leaves after 14.07, but that symbol reaches 12.4 dB and the next 15.7 dB against the 15 dB bound, while later symbols reach 18.7 to 20.0 dB. The top-level model agrees bit for bit, so the cause lies in the algorithm (loops still settling, or later pilots held in the first symbols of an epoch), not in the arithmetic.
- `path2_8k_g32` (`make long`) stays at 13.0 to 13.9 dB with a -3 dB echo 57 samples late, and the model agrees bit for bit. At -86 ppm the 2K 1/32 MER is about 2 dB below its 0 ppm figure. Neither cause is found yet.
- The CI acquisition tests end before a TPS frame is latched. Only the `_tps` tests of `make long` check latched TPS bits after drops, slips and a stop.
- The top-level model takes window position, common phase, pilot phase, tags, epochs, the interpolation centre and the job order from the RTL through probes (`dv/model/README.rst`). These are judged only against the transmitted points and the registers. `vb_gisync` has a bit-exact model of its correlation only.
- No statistics register counts taps found or iterations per symbol. With two branches, the snapshot capture is exercised by no top-level test, and a branch that writes no tap vector leaves a requested snapshot pending.
- `vb_gisync` keeps its own four-entry input FIFO instead of `vb_fifo`. The NCO keeps its own sine table in `vb_sine_pkg`, because it samples a different grid at a different scale.
- The noise estimate comes from decision errors and reads low at low SNR. Carrier tables that mark fewer data carriers than the mode's count leave a symbol without `tlast` (an assertion fires).
- A stop requested while a job runs waits for that job, because jobs have no abort. Shadowed registers are copied at symbol index 0 of a frame; if that symbol is dropped, the change waits a frame.
- In one-dimensional mode up to 9 carriers at each band edge hold the nearest centred value instead of a band-edge set. Two or more windows dropped in a row can leave grid positions of the old epoch invalid, which frequency interpolation fills.
- The continual-pilot and TPS positions in `dv/tests/cases/dvbt_positions.txt` were taken from public implementations that agree and checked by counts and the grid rule, not read from the standard itself.
- CI time: `.ci/run` took 8 minutes 23 seconds of wall time and 47.8 CPU-minutes on this 8-core machine. On 2 cores it would take about 25 minutes, which misses the ten-minute aim.
- Timing at 533 MHz is closed unit by unit only. Each unit, synthesized alone by `make synth BLOCK=vb_<unit>` before placement and without wire load, met the slow corner after this landing's path fixes, but on RTL from before the new resampler, the sequencer split and the response routing were merged, and only `vb_eq` was timed again. The eight-tap resampler alone was timed to floorplan by hand (+27 ps on the rate-offset input before its carry fix). The full one-branch build was last timed before them, when it missed by 376.9 ps in the offset scan of `vb_loops` and by 189.6 ps on APB data into the coefficient table. `vb_tapest` (+99 ps) and `vb_dd` (+171 ps) were timed to floorplan by hand, not by a make target. Fast-corner hold is not checked before clock-tree synthesis.
- Memories exceed the plan (44 macros per branch against about 33, and 20 two-port macros in the guard correlator that the plan does not list). The possible reductions are in the architecture's memory section and are not made.
- `make pnr`, coverage and the netlist test from X in Icarus were not run. The two-branch build was not synthesized.
- `dead_branch_long_2b` (`make long`, listed in `dv/known_fail.mk`): with one branch silent the live branch's combining weight decays, because the silent branch's noise sum falls towards one. Output MER falls below its bound about 147 symbols after the branch dies, and every carrier reads 0 from about 160 symbols on.
- With `LOCK_CTRL.THRESH` at its reset value of 0 every tracked symbol counts as good, so the receiver locks on a guard-repeated signal without pilots and never loses lock. The lock tests program a threshold. Slips are also counted on silent symbols while locked.
- The TPS check of the datapath tests expects bit 0 of a frame to be the transmitter's initialization bit, while the specification's differential rule gives the parity of the previous frame. A latched frame with bit 0 valid after an odd frame would fail that check (`tps_ready` follows the rule).
- Verilator 5.052 drops the mask of a packed-struct field passed straight into a class constructor. The top-level model copies such a field into a local first, and other call sites have not been searched.
