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
input port to the output port, including the tap jobs, the transforms of the
tap vector, the estimate exponent and the decision-directed pass, and it
matches every output carrier, tag and the MER register in the datapath
tests. The one-dimensional tap values on the symbol's own pilots are the one
job the top-level model does not follow (known issues).

Features that work:

- resampler and derotator, with an eight-tap cubic Farrow kernel flat to the
  DVB-T band edge, and sampling-offset tracking with a per-epoch timing ramp;
- mode and guard detection, and coarse timing from the rise of the guard
  correlation, so that an echo inside the guard does not pull the window
  late;
- the FFT engine, pilot measurement and extraction, time interpolation over
  four symbols and cubic frequency interpolation;
- the tap search with carrier-scale thresholds, re-estimation and the tap
  vector (`TAP_CAP` above 0), with FFT window placement from the tap list
  (earliest tap at `WIN_CTRL.MARGIN`, pre-echoes included) and the
  interpolation centre from the list;
- the decision-directed pass (`CTRL.DD_ENABLE`) with its own thresholds;
- one-dimensional mode, with the grid search on the third-carrier grid and
  tap values by single-tap LS on the output symbol's own pilots;
- equalization, maximum-ratio combining of two branches with a dead branch
  left out, noise, MER and reliability;
- drops, slips, stop, reset, lock loss, the register file with its tables,
  the CIR snapshot of each branch and the tap and iteration statistics.

## Using it

| Command | What it does |
|---|---|
| `make lint test elab` | The test command; `.ci/run` runs it, `make formal` beside it and then `make mutants` |
| `make lint` | Verilator `-Wall` and slang (`-Werror`) on both shipped builds |
| `make test` | Every self-checking test; known failures are listed in `dv/known_fail.mk` |
| `make elab` | Yosys reads both builds and rejects latches, loops, undriven and multiply driven nets |
| `make test-NAME` | One test, for example `make test-fft` or `make test-acq_2k` |
| `make long` | Top-level runs too long for CI (8K acquisition, paths, occupancy, float comparison, TPS latch after drops and slips) |
| `make formal` | SymbiYosys proofs under `formal/` |
| `make coverage` | Line and branch coverage of the unit and top-level tests (outside CI) |
| `make sqnr` | FFT SQNR against NumPy |
| `make mutants` | Planted faults of `dv/mutants/table.tsv` against their tests |
| `make synth` | Synthesis and timing of the full one-branch `vb_top` on ASAP7 at 1,876 ps, slow corner, before placement (about 70 minutes); `BLOCK=units` runs every unit from its own file list with the same config and SDC, `BLOCK=vb_<unit>` one unit |
| `make pnr` | The OpenROAD flow through routing, unit by unit from one config and SDC (`BLOCK=vb_<unit>`) |
| `make netlist` | The synthesized and routed `vb_seq` from `make pnr BLOCK=vb_seq`, in Icarus from unknown state: control outputs known after reset, then a short job list |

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
| Each carrier leaves exactly once per symbol, in order, at 64 points | A carrier leaves only in a job, with its tag, and a final pass sends no decision: proved (pdr, unbounded). Order, `tlast` and completion: bounded at 46 cycles from reset, which covers about 10 of a symbol's 13 data carriers | `make formal` |
| Lint and elaboration of both builds | Clean | `make lint`, `make elab` |
| Unit and top-level tests | @TESTS@ | `make test` |
| Planted faults | @MUTANTS@ | `make mutants` |
| Line and branch coverage of 90% | 98.9% of lines and 98.7% of branches over 59 tests, every unit 95.6% or above, five generated tables excluded (measured before the last tap-path and timing changes) | `make coverage` |
| Channel MSE and MER within 0.5 dB of the float model, random channels, 10 to 30 dB SNR | Interpolation path, both estimation modes: within 0.01 dB in 44 runs. Tap path and decision-directed pass, two-dimensional: within 0.05 dB in 10 runs, 2K and 8K. One-dimensional tap path not measured (known issues). Figures per run in `doc/float.rst` | `make test` (CI set), `make long` |
| First valid carrier within 16 symbols from cold in 8K, ±8 carriers, ±100 ppm | @ACQ8K@ | `make long` (`acq_8k`), seed 1 |
| No dropped symbol, occupancy under 85% at 8K, 1/32, 10 Msps, 32 taps, one decision-directed pass | @OCC@ | `make long` (`occupancy_8k`, `occupancy_8k_1d`), seed 1 |
| MER at 2K against the transmitted points, 25 dB SNR, bound 15 dB | `acq_2k_g32` (1/32, -86.4 ppm) 21.05 to 21.84 dB, `acq_2k` (1/4, +30.6 ppm) 18.60 to 19.74 dB, seed 1 | `make test-acq_2k_g32`, `make test-acq_2k` |
| MER at 8K, one and two paths, every guard, bound 15 dB | `path1_8k_*` 22.7 to 23.7 dB, `path2_8k_g16`, `_g8`, `_g4` 18.3 to 19.0 dB, `path2_8k_g32` 18.3 to 18.9 dB, seed 1 | `make long` |
| 533 MHz on ASAP7 (1,876 ps, slow corner, before placement) | @SYNTH@ | `make synth` |
| Layout (every net routed, no DRC, setup and hold at both corners) | `vb_seq`: routed, 0 DRC, setup +10.2 ps slow and +181.6 ps fast, hold +5.5 ps slow and +9.8 ps fast, 7,227 cells (1,280 of them hold buffers), 837.8 µm². Other units not laid out | `make pnr BLOCK=vb_seq` |

Memories of the one-branch build, as `make synth` counts them. The
architecture's memory section gives the reason for each memory that exceeds
the plan's figure (about 33 macros per branch).

@MEMTABLE@

## Known issues

@KNOWN@
