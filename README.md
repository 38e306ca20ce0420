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
              vb_tapest[b], vb_dd[b] (not built yet)
              vb_eq reciprocal, combining, MER, reliability -----------> m_axis
 vb_seq runs the job list of every symbol.  vb_regs: APB4, tables, irq.
```

## Status

Every unit of the single-estimate chain is built, passes its own tests and is
wired into `vb_top`: resampler and derotator, guard-interval synchronizer, FFT,
pilot measurement and extraction, pilot store with time interpolation, cubic
frequency interpolation, equalizer with combining, sequencer, loops and the
register file. The register map, reset behaviour, stop and input pacing pass
at the top level in both builds. At the top level the receiver takes a DVB-T
signal from cold through acquisition, lock and frame sync and sends every data
carrier of every symbol with consecutive tags, but the equalized carriers do
not yet reach the tests' MER bound (see the known issues). The tap estimator
and the decision-directed pass are not built, so the estimate is the
interpolated one, and a non-zero tap cap only costs an extra inverse transform
and interpolation per symbol.

## Using it

| Command | What it does |
|---|---|
| `make lint test elab` | The test command; `.ci/run` runs it and then `make mutants` |
| `make lint` | Verilator `-Wall` and slang (`-Werror`) on both shipped builds |
| `make test` | Every self-checking test; known failures are listed in `dv/known_fail.mk` |
| `make elab` | Yosys reads both builds and rejects latches, loops, undriven and multiply driven nets |
| `make test-NAME` | One test, for example `make test-fft` or `make test-acq_2k` |
| `make long` | Top-level runs too long for CI (8K acquisition and occupancy) |
| `make formal` | SymbiYosys proofs under `formal/` |
| `make sqnr` | FFT SQNR against NumPy |
| `make mutants` | Planted faults of `dv/mutants/table.tsv` against their tests |
| `make synth`, `make pnr` | OpenROAD flow on ASAP7 (`syn/`): `synth` takes the full-size one-branch `vb_top`, `pnr` lays out each unit from its own file list with one config and SDC |

The shipped builds are `vb_top` with `NUM_BRANCHES` set to 1 and to 2, from
the file list `rtl/vb_top.f`. The software header is `sw/vb_regs.h`. Tests
need Verilator 5.052, slang, Yosys, SymbiYosys and Python 3 with NumPy.

## Measured results

| Target | Result | Measured by |
|---|---|---|
| 8K FFT SQNR of at least 65 dB on full-scale random QAM against NumPy | 68.91 dB forward, 68.68 dB inverse (2K: 70.19 dB and 70.11 dB) | `make sqnr` |
| 8K transform time (plan: about 14,500 cycles) | 14,436 cycles, 2K 3,158 | `make test-fft` |
| FFT bank addressing never conflicts, at 64 and 128 points | Proved (abc pdr, unbounded) | `make formal` |
| Lint and elaboration of both builds | Clean | `make lint`, `make elab` |
| Unit and top-level tests | 25 pass. 8 fail and are listed in `dv/known_fail.mk`: `gisync_echo` and seven top-level datapath tests | `make test` |
| Planted faults | 26 rows for the units whose tests pass: 25 killed, 1 (M15) proved equivalent by eqy and waived | `make mutants` |
| No dropped symbol, occupancy under 85% at 8K, 1/32, 10 Msps, 32 taps, one decision-directed pass | Not measured: the tap estimator and the pass are not built. With the tap cap at 0, `OCC_PEAK` is 58,685 cycles (13.0%) and no window is dropped | `make long` (`acq_8k`) |
| First valid carrier within 16 symbols from cold in 8K, ±8 carriers, ±100 ppm | Not met: the first carrier leaves after 14.07 symbols, but its MER misses the test's 15 dB bound | `make long` (`acq_8k`) |
| Channel MSE and MER within 0.5 dB of the float model | Not measured: needs the tap estimator and the float model | none yet |
| 533 MHz on ASAP7 | Not measured: `make synth` of the full one-branch build did not finish in the time available | `make synth` |

## Known issues

- The top-level chain acquires, locks, finds frame sync and sends every data carrier of every symbol with consecutive tags, but the equalized carriers miss the tests' 15 dB MER bound against the transmitted truth. In 8K 1/32 (`acq_8k`, `make long`) MER is 11.8 to 16.7 dB and repeats with a period of three symbols, which points at the three-slot data delay. In 2K 1/4 (`acq_2k`) it is about -1 dB: `TAU_C` (back-off plus half the guard) puts the main path 256 samples off the interpolation centre, where cubic interpolation is poor, and the rule for the centre delay needs revisiting. The top-level datapath tests `acq_2k`, `acq_2k_g32`, `est_1d_invariant`, `stop_running`, `backpressure_drop`, `slip_drop` and `slip_insert` fail for these reasons and are listed in `dv/known_fail.mk`. The long tests (`make long`) fail too. Because the runs stop at the MER check, the TPS latch, slip, insert and stop-restart checks of these tests have not been reached.
- In the 2K tests three windows are dropped around lock at the tests' input rate of one sample per 10 cycles, where the job list takes about 56% of the symbol period. Not yet analysed.
- The tap estimator (`vb_tapest`) and the decision-directed pass (`vb_dd`) are not built. Their job-list steps exist and finish at once with no tap, so the output uses the interpolated estimate. The snapshot registers therefore never fill.
- Window placement follows the guard correlation with `WIN_CTRL.BACKOFF`; placement from the tap list with `WIN_CTRL.MARGIN`, pre-echoes included, waits for the tap estimator.
- The bit-accurate reference model covers every built unit (checked against the designers' NumPy models by `make test-refmodel`), but no class chains the units for the top-level scoreboard yet, so top-level tests judge the output against the transmitted truth.
- Not measured: symbol drops and peak occupancy at 8K 1/32 10 Msps, the 16-symbol acquisition limit in 8K, and the 0.5 dB MSE and MER bounds against a float model (which does not exist yet).
- `gisync_echo` fails: an echo of 0.85 to 0.95 of the main path beyond a quarter of the guard flattens the correlation peak, and 8K 1/8 is never detected.
- A stop requested while a job runs waits for that job, because jobs have no abort. In 8K this is up to about 106,000 cycles once the full-density search exists.
- Shadowed registers are copied at symbol index 0 of a frame; if that symbol is dropped, the change waits a frame.
- Timing at 533 MHz is not closed by a make target. `make synth` of the full one-branch build did not finish within this session. A scratch timing estimate of `vb_eq` misses by 31 ps on the write enables of its channel buffer.
- Memories exceed the plan: the pilot store uses 12 macros (plan 6), the data delay 12 (plan 10), the previous-symbol store 4 (plan 1 to 2), and the guard correlator needs two two-port memories the plan did not list.
- Repeated code: three FIFOs (`vb_pilot_fifo`, `vb_tint_fifo`, `vb_eq_fifo`), three sine tables (front end, pilot, pilot store) and several widths and a correlation type defined in more than one unit package should move to `rtl/common` and `vb_pkg`.
- The noise estimate comes from decision errors and reads low at low SNR. Carrier tables that mark fewer data carriers than the mode's count leave a symbol without `tlast` (an assertion fires).
- In one-dimensional mode up to 9 carriers at each band edge hold the nearest centred value instead of a band-edge set. Two or more windows dropped in a row can leave grid positions of the old epoch invalid, which frequency interpolation fills.
- The continual-pilot and TPS positions in `dv/tests/cases/dvbt_positions.txt` were taken from public implementations that agree and checked by counts and the grid rule, not read from the standard itself.
- `make pnr`, coverage and the netlist test from X in Icarus were not run.
