Vyborg-OFDM architecture
========================

Vyborg-OFDM demodulates DVB-T 2K and 8K symbols from one or two antenna
branches. Everything runs on one 533 MHz clock. At 10 Msps a branch delivers a
sample every 53.3 cycles, so an 8K symbol with a 1/32 guard (8,448 samples)
lasts about 450,000 cycles. We spend that time by running one transform
engine per branch many times per symbol instead of building parallel
datapaths, and a sequencer (``vb_seq``) runs a fixed job list for every
symbol on all branches in lockstep.

Block diagram
-------------

::

   per branch b                                                     shared
   s_axis[b] -> vb_ingress --+--> vb_gisync (branches summed) ---> vb_loops
                Farrow, NCO  |                                     |  ^
                             v                                     |  |
                vb_fft[b]: sample buffer -> transform memory       |  |
                               |   ^  client port                  |  |
                               v   |                               |  |
                vb_pilot[b]: measurement, extraction ---------------+--+
                               |   |
                        pilots v   v data
                vb_tint[b]: pilot store, three-symbol data delay
                               |
                vb_fint[b]: cubic interpolation into the transform memory
                vb_tapest[b], vb_dd[b]: tap search, decision-directed pass
                vb_eq: reciprocal, combining, noise, MER, reliability -> m_axis
   vb_seq: job list, ownership, drops.   vb_regs: APB, tables, status, irq.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Job
   * - ``vb_ingress``
     - per branch
     - Cubic Farrow resampler driven by the sampling loop and NCO derotator
       driven by the carrier loop
   * - ``vb_gisync``
     - one
     - Guard-interval autocorrelation at lags 2,048 and 8,192 summed over
       branches: mode, guard, coarse timing, fractional carrier offset
   * - ``vb_fft``
     - per branch
     - Sample buffer with window capture, transform memory, radix-2^2 engine
       for 2K and 8K, forward and inverse, 18-bit block floating point, and a
       client port that reads or writes four natural-order indices a cycle
   * - ``vb_pilot``
     - per branch
     - Measurement pass (pilot phase, integer carrier offset, common phase
       error, sampling-offset slope, TPS metric) and extraction pass (CPE
       derotation, LS at pilots, data to the delay line)
   * - ``vb_cmap``
     - inside units
     - Carrier map walker: kind of every carrier from the pilot phase and the
       firmware tables, walked by pointer
   * - ``vb_tint``
     - per branch
     - Pilot store on the third-carrier grid, linear time interpolation,
       window-offset rotation, epochs, three-symbol data delay
   * - ``vb_fint``
     - per branch
     - Cubic frequency interpolation centred on a delay, band-edge sets,
       pass-through at own pilots, guard nulling
   * - ``vb_tapest``
     - per branch
     - Tap search, LS per tap, LSE stop, time-domain subtraction and
       re-estimation
   * - ``vb_dd``
     - per branch
     - Pseudo-pilots from first decisions (not built yet)
   * - ``vb_eq``
     - one
     - Reciprocal, equalization, maximum-ratio combining, noise variance,
       MER, reliability and the output stream
   * - ``vb_loops``
     - one
     - Acquisition and tracking, PI loops, window placement, lock, slips,
       TPS and frame sync
   * - ``vb_seq``
     - one
     - Job list, sample-buffer halves, ownership of the transform memories,
       drops, occupancy, shadow registers, enable and stop
   * - ``vb_regs``
     - one
     - APB4 slave, registers, tables, snapshots, statistics, interrupt
   * - ``vb_reset_pipe``
     - one
     - Reset distribution: a register at the pin and one per unit

The reset from the pin is registered once near the pin and once more in a
register of each unit's own, so no net has to cross the block and reach every
flop in the same cycle. Every unit therefore enters and leaves reset in the
same cycle, two cycles after ``i_rst_n`` does, and ``vb_top`` keeps its ports
closed until then. Synthesis would merge the per-unit registers because they
have the same input, so they carry the ``keep`` attribute.

Symbol processing
-----------------

``vb_loops`` places every FFT window. When a window starts, ``vb_seq`` grants
it a free half of each branch's sample buffer, and the half stays owned until
the symbol's second transform has read it. A window that finds no free half
at its start is dropped whole. Once the window is captured, ``vb_seq`` runs
the job list below. The output symbol is the oldest symbol in the data delay,
which in steady state is the one captured three windows earlier (n-3). This
holds in both estimation modes, so the latency does not change with the
mode.

.. list-table::
   :header-rows: 1

   * - Step
     - Job
     - Transform memory holds
   * - 1
     - FFT of symbol n from the sample buffer
     - spectrum n
   * - 2
     - Measurement pass, then extraction of n's pilots into the pilot store
     - spectrum n
   * - 3
     - Pseudo-pilots of n-3 on the third-carrier grid, frequency interpolation
     - H_interp(n-3)
   * - 4 to 7
     - IFFT, tap search, tap values, tap-model FFT
     - H1(n-3)
   * - 8 to 11
     - First equalization and decision-directed LS, IFFT, full-density
       search, FFT
     - H2(n-3)
   * - 12
     - Final equalization and output of n-3
     - final estimate
   * - 13
     - FFT of symbol n again and extraction of its data into the slot that
       n-3 left
     - spectrum n

With the tap cap at 0, steps 4 to 11 are skipped and H_interp is used
directly. For a symbol whose grid is not whole, because the symbols of its
epoch around it do not yet carry all four pilot phases, steps 4, 5 and 8 to
11 are skipped. The tap list of the last search then
takes its values from the symbol's own pilots in step 6 and is transformed in
step 7, and a branch without a list is interpolated from its own pilots alone
(see the sequencer chapter). Without a decision-directed pass, steps 8 to 11
are skipped. A search that commits no tap keeps the estimate it would have
replaced. That estimate has already been overwritten by the IFFT passes, so it
is rebuilt in the time of the skipped FFT: frequency interpolation runs again
for H_interp, and the first search's tap list, kept until step 12, is
transformed again for H1.

Every symbol is transformed twice. The first transform gives its pilots, which
the estimate of n-3 needs, and the second, after n-3 has left, gives its data.
This keeps the data delay at three symbol slots instead of four, because the
engine is idle most of the period anyway.

Estimation
----------

In two-dimensional mode every third carrier gets a value. When a scattered
pilot arrives at grid position g in symbol m, the pilot store interpolates
linearly between it and the previous pilot at g (symbol m-4) for symbols m-3
to m-1. A continual pilot on the grid is used directly for its own symbol. In
one-dimensional mode only the output symbol's own pilots are used. Frequency
interpolation then fills every active carrier with a four-tap filter whose
real coefficients depend on the carrier's phase between grid points, and it
passes the LS value through unchanged at every pilot of the symbol.

A real interpolator on a grid of spacing G passes delays within ±N/(2G) of
zero, so we centre it on a delay τc chosen by the loops. With our FFT
convention a path at delay τ gives e^(-j2πkτ/N) on bin k, so grid values are
rotated by e^(+j2πkτc/N) before the filter and outputs by e^(-j2πkτc/N) after
it. For example, in 8K with τc = 1,024, an echo at 2,000 samples reaches the
filter at 976, well inside the ±1,365 samples that the third-carrier grid
passes.
With the tap search off, τc is the main path's position in the window, which
the guard correlator holds at ``WIN_CTRL.BACKOFF``. With it on, the search
takes the middle of the committed taps' span, kept where the grid span still
covers a guard interval from the earliest tap, so that no path inside the
guard is searched at its alias (the loops chapter gives the rule). An
interpolation that is kept as the estimate takes the middle without that
clamp, because the clamp can leave a single path far from the centre, and on
a symbol's own pilots the cubic filter holds a path well only within ±N/64.

Cubic interpolation attenuates a path far from τc: in 8K at 1,024 samples
from the centre, the two carriers between grid points keep an in-phase gain of
only 0.62, and a tap found in the impulse response is 0.75 of the true one.
When the tap estimator writes the two-dimensional tap vector, it therefore
divides each tap by the interpolator's gain at the tap's distance from τc,
from a small table loaded with the coefficient sets, and MER is checked against
the true channel as well as against the float model.

On the third-carrier grid a pre-echo at τ cannot be told from a late echo at
τ + N/3. Where a committed tap's alias also fits the guard span, the symbol is
equalized with each delay, and the delay with the smaller decision error
places the window (the alias trial of the loops chapter).

Stored pilots and data keep the timing of their own window. A window move of
d samples rotates carrier bin k by 2πkd/N, and only the pilot store corrects
for it, when it rotates each stored pilot into the timing of the symbol it is
used for. The measurement pass subtracts the known ramp before it forms its
metrics, so a window move is never read as a sampling offset.

An epoch ends at acquisition and at lock loss. Pilots of different
epochs are never interpolated together, and a position without a partner in
its epoch holds its nearest pilot. This covers the first three symbols after
lock in two-dimensional mode. A window that the receiver drops itself does not
end an epoch, and nor does a slip, because the tags tell how many symbols are
missing. Only a gap
of more than 8 windows in the first symbols of tracking does, before the timing
ramp has learned the drift it must predict across such a gap. The pilots
from before the gap then fill the pilot phases that the symbols after it lack,
and the common phase and timing ramp that the extraction removes are carried
across the gap by the differential angles of the first symbol after it.

Memories
--------

Arrays over 4,096 bits sit in ASAP7 ``fakeram7`` macros behind
``vb_ram_sp`` and in ``fakeregfile_128x64`` register files behind the
two-port ``vb_ram_1r1w``. The wrappers hold a plain array model in
simulation and tile the macros in depth and width for synthesis (define
``VB_MACROS``). Smaller arrays stay in flops unless the user lowers the
wrapper's ``FLOP_BITS``. The coefficient replicas and the snapshot lists of
``vb_regs`` set it to 0, because an array that APB writes a word at a time
costs far more in flops than its bits suggest: the write decode and the read
multiplexer of the 4,096 coefficient bits took 21,356 cells and 3,050 µm² in
flops, against 275 µm² for one register file (the synthesis section gives the
figures). ``vb_ram_1r1w`` has a write mask, which lets APB write one 16-bit
coefficient into a 64-bit row.

A memory a little deeper than a macro would take a second, mostly empty row
of macros, so the pilot store, the data delay and the previous-symbol store
use ``vb_ram_pool`` instead. It places several equal regions (slots, banks or
halves of a record) end to end in one linear space and cuts that space into
single-port banks of 2,048 words, each a ``vb_ram_sp``. Every port reaches one
word of its own region per cycle, and ports that are active together must fall
in different banks. We get that from the access patterns:

- When ports use the same address in different regions and the regions start
  more than 2,048 words apart, they always fall in different banks. A
  scattered pilot writes all four slots of the pilot store at one grid
  position, and the two halves of a latest-pilot record share an address.
- The previous-symbol store reads one of its two banks at pipeline stage 3
  and writes the other at stage 6, at most three ranks apart. With the store
  banks 3,072 words apart the two accesses are always more than 2,048 words
  apart.
- The data delay can run a write job and a read job on different slots. They
  can meet only in a bank that holds a slot boundary, and there the read, which
  is credit paced into a FIFO, waits while the write uses that bank. In the
  job list the two never overlap (steps 12 and 13), so this costs nothing.

``vb_ram_pool`` checks the rule with an assertion in simulation, where it is
built from the same banks as in synthesis. ``make test-ram_pool`` checks it
against a plain model in the three shapes above, and ``make test-tint_delay``
starts the two data-delay jobs so that they meet in a bank.

.. list-table::
   :header-rows: 1

   * - Memory (per branch)
     - Organization
   * - Sample buffer
     - 2 halves × 4 banks × 2,048 × 24 bits
   * - Transform memory
     - 2 sets × 4 banks × 2,048 × 36 bits, each pass reading one set and
       writing the other; bank is the base-4 digit sum modulo 4
   * - Data delay
     - 3 slots × 6,817 × 36 bits, end to end in 10 banks
   * - Pilot store
     - 2,273 grid positions, four newest symbols and the latest scattered
       pilot, in 5 and 3 banks
   * - Previous-symbol pilots
     - 2 banks × 3,077 × 36 bits for the continual-pilot neighbourhoods and
       TPS carriers, in 3 banks with the top 5 words of each bank in flops

The table below gives the macros of the one-branch build. The pilot store,
data delay and previous-symbol store were measured by ``make synth
BLOCK=vb_tint`` and ``make synth BLOCK=vb_pilot``, the coefficients and
snapshot lists by ``make synth BLOCK=vb_regs``, the others by the last
``make synth`` of the whole block. The plan had about 33 macros per branch.

.. list-table::
   :header-rows: 1

   * - Memory
     - Contents
     - Macros
   * - Sample buffer
     - 8 × 2,048 × 24
     - 8 of 2048×39
   * - Transform memory
     - 8 × 2,048 × 36
     - 8 of 2048×39
   * - Pilot store, slots
     - 4 × 2,273 × 37
     - 5 of 2048×39
   * - Pilot store, latest pilot
     - 2,273 × 70
     - 3 of 2048×39
   * - Data delay
     - 3 × 6,817 × 36
     - 10 of 2048×39
   * - Previous-symbol store
     - 2 × 3,077 × 36
     - 3 of 2048×39
   * - One-dimensional tap-value pilots
     - 187 × 196 (two-port)
     - 8 of 128×64 (register file)
   * - Guard sample line (shared)
     - 8,192 × 16
     - 4 of 2048×39
   * - Guard product lines (shared)
     - 2,048 × 53 and 512 × 53
     - 20 of 128×64 (two-port)
   * - Reference-sign replicas (shared)
     - 2 × 214 × 32
     - 2 of 256×32
   * - Interpolator coefficients
     - 64 × 64
     - 1 of 128×64 (register file)
   * - Snapshot lists
     - 64 × 45 (two-port)
     - 1 of 128×64 (register file)

That is 37 macros and 10 register files per branch. The one-branch build
had 71 in its last ``make synth``, before the coefficients and snapshot
lists moved into register files, and has 73 with them by the unit figures.
Four memories stay above the plan, and the contents are the reason in each
case.

The one-dimensional tap-value job keeps the residual of every pilot, four to a
row, and each visit reads one row while it writes back an earlier one, so it
needs a two-port memory. Its 36,652 bits take eight register files.

The pilot store holds four 37-bit slot entries and a 70-bit latest-pilot record
per grid position, 495,514 bits in all, which is more than six macros hold
even when packed perfectly. The record must stay apart from the slots,
because the store reads the record of one grid position in the same cycle as
it writes the slots of an earlier one, so the two need 5 and 3 banks. A
smaller store needs a smaller record. Tag and window offset could be kept per
symbol instead of per position, but the tag is what tells a stale record from
the partner four symbols back after the 4-bit epoch has wrapped, so dropping
it changes what the store decides, and we have not done it.

The previous-symbol store is read and written in every cycle of a
measurement, which single-port macros can only serve from two banks. The
tables that the registers accept need up to 3,077 words per bank, just over
one and a half macros each, so the store takes three macros and keeps the 5
words per bank past 3,072 in flops. One or two macros would need a store that
reads and writes in one cycle, or a register check that refuses larger tables.

The guard correlator writes one product and reads four (one per guard length)
in every four-cycle slot. That is five accesses in four cycles, so its
product lines use the two-port ``fakeregfile_128x64``. Their 20 macros hold
135,680 bits in 5,618 µm², which is the area of about 1.7 macros of 2048×39.
Single-port macros would need the products split by address parity into two
banks of half the depth, which takes four 2048×39 macros (13,548 µm²) for the
8K line alone, so we keep the two-port macros.

Synthesis
---------

``make synth`` synthesizes the one-branch ``vb_top`` with Yosys in the
OpenROAD flow, keeping the hierarchy of the larger modules, and OpenSTA then
times the netlist before placement, setup at the slow corner and hold at the
fast corner, with ideal clocks, the clock uncertainty, port drive and load of
``syn/constraint.sdc`` and 40% of the 1,876 ps period outside the block on
every port. Before timing, ``syn/timing.tcl`` buffers every reset net with
more than 16 loads (the pin net and the net of each reset register) with a
tree of BUFx4 cells, 16 loads each, so reset paths are timed like any other
path. Two kinds of reset net must also cross a distance that no net before
placement does, so they are timed once more with a chain of repeaters, a
BUFx12f every 100 µm on the platform's signal wire RC. The net from the pin
register to the unit registers gets a chain of 1.5 times the side of a square
core at the configured utilization, from a pin at the middle of one edge to
the far corner. The net of each unit register gets a chain of one side of a
square of the unit's area at the same utilization, from the middle of the
unit to a corner, in front of its tree. A unit's area is the sum of the cells
and macros whose instance names lie under the unit's instance. The report
gives the worst path and failing count from the pin, across the core and
through each unit. A unit built alone has no reset pipeline, so its pin net
takes the unit's chain.

``make synth BLOCK=vb_<unit>`` and ``make pnr BLOCK=vb_<unit>`` build one
unit from its own file list with the same configuration. A unit port faces
another unit, so the SDC gives every signal between units one settle time.
The driving unit must settle the signal by then, and the receiving unit
takes it from then, so a path through any number of units is given one
period in all. Unlisted signals settle at half the period. The listed ones
are the reset and the unit ports wired straight to a block port (40%, as the
block's own ports), inputs behind a gate of ``vb_top`` (3% after the outputs
that feed the gate), and the chains without a register, for example
``win_start`` from the sample valid of ``vb_ingress`` through ``vb_loops``
and ``vb_seq`` into the sample buffer of ``vb_fft``. A path that runs from
port to port through a unit on an unlisted signal gets no time, so it fails
in that unit until it is listed.

A unit layout times the paths inside the unit with routed wires, its own
clock tree and its own reset tree. The glue logic of ``vb_top`` (the reset
pipeline and port gates, the slot counter of the input, the tap-cap
compares) and the reset from the block's pin to each unit register are timed
only by the full build, before placement. The wires between units and the skew
between the clock trees of two units are timed by no run. A chain through
several units is charged the clock uncertainty once in every unit, so the
unit budgets are stricter than the assembled block by 50 ps for every unit
after the first.

The table below is the full build of commit 082a251 (``make synth``), before
the continual-pilot vote, the fallback, the noise correction tables and the
octant sine tables were merged. It has 881,866 cells, 77,982 flops,
257,956 µm² and 71 macros. The worst setup slack is +101.5 ps, from
``i_paddr`` into the coefficient table of ``vb_regs``, which was then built
in flops. Fast-corner hold fails by 30.0 ps on 448 endpoints, where
``i_pwdata`` reaches the write data of the reference-sign macros. A unit's
slack is that of the worst path ending in it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (µm²)
     - Macros
     - Worst setup (ps)
   * - ``vb_tapest_pilot_ls``
     - 150,575
     - 8,633
     - 20,389
     - 8
     - +215.6
   * - ``vb_tapest``
     - 134,809
     - 10,205
     - 16,842
     - 0
     - +540.2
   * - ``vb_pilot``
     - 107,208
     - 7,404
     - 23,526
     - 3
     - +340.7
   * - ``vb_eq``
     - 90,628
     - 9,574
     - 11,999
     - 0
     - +186.6
   * - ``vb_fint``
     - 69,896
     - 5,568
     - 8,727
     - 0
     - +269.9
   * - ``vb_regs``
     - 69,061
     - 12,738
     - 10,290
     - 2
     - +101.5
   * - ``vb_tint``
     - 55,035
     - 3,463
     - 66,877
     - 18
     - +340.8
   * - ``vb_gisync``
     - 54,142
     - 9,105
     - 26,697
     - 24
     - +640.9
   * - ``vb_fft``
     - 54,049
     - 2,847
     - 60,210
     - 16
     - +231.4
   * - ``vb_ingress``
     - 40,834
     - 2,349
     - 5,165
     - 0
     - +458.2
   * - ``vb_loops``
     - 34,962
     - 3,620
     - 4,521
     - 0
     - +505.4
   * - ``vb_dd``
     - 13,855
     - 1,468
     - 1,803
     - 0
     - +680.9
   * - ``vb_seq``
     - 5,740
     - 807
     - 751
     - 0
     - +1,068.7
   * - ``vb_top`` glue
     - 1,072
     - 201
     - 159
     - 0
     - +318.3

The macros hold most of the area, and the standard cells go mainly into
multipliers, rotators and arrays kept in flops. The large units break down
as follows (cells of the kept submodules in the same build).

.. list-table::
   :header-rows: 1

   * - Unit
     - Largest parts
     - What could be saved
   * - ``vb_tapest_pilot_ls``
     - Eight ``vb_rotate`` (four visits, four removals), 120,144 cells or 80%.
       Each has four multipliers and, in this tree, its quarter-sine table
       as logic. The control and sums take 29,977 cells.
     - The octant tables, merged since, shrink every rotator. Whether a
       visit and a removal can share a rotator was not examined.
   * - ``vb_tapest``
     - 23 multipliers, 59,027 cells or 44%: eight squares in the scan, twelve
       in the kernel update, three for the gains and the fall. The tap list
       of 32 entries sits in flops and is read in parallel.
     - The update forms the previous value's own contribution (value times
       the centre kernel word) once per job, before its 33-delay sweep
       multiplies the same value by each kernel word, so ``u_own_re`` and
       ``u_own_im`` could share ``u_add_re`` and ``u_add_im`` (5,038 cells).
       This was found by reading the RTL and not tried.
   * - ``vb_pilot``
     - 14 multipliers, 32,190 cells (ramp, derotation, measurement). Two
       continual-pilot walkers, 12,472 cells, each with a 177-way 13-bit
       multiplexer on the position table. The extraction FIFO in flops,
       7,492 cells.
     - Not examined further.
   * - ``vb_eq``
     - The datapath, 38,094 cells. Three show-ahead FIFOs in flops, 26,484
       cells or 29% with 5,047 flops. Statistics, 11,251 cells.
     - The 32-entry side and output FIFOs would fit a register file each
       with a prefetch stage in front of the show-ahead output.
   * - ``vb_fint``
     - Two rotators, 30,246 cells or 43%. The filter, 16,990 cells.
     - The octant tables, as in the tap-value job.
   * - ``vb_regs``
     - Arrays in flops, 63,315 cells or 92%: the four coefficient columns
       (21,356 cells, 4,160 flops), the snapshot list (15,102 cells, 2,925
       flops), and the position tables, kernel and gains (26,857 cells,
       4,826 flops).
     - Coefficients and snapshot in register files (done, below).

The octant tables were measured on ``vb_fint`` alone. ``make synth
BLOCK=vb_fint`` on the tree with them gives 67,093 cells, 5,368 flops and
8,409 µm², setup +358.0 ps and fast-corner hold +12.1 ps. Its two rotators
take 13,603 and 13,549 cells against 15,088 and 15,158 in the full build of
082a251, about 1,550 cells less each. The other ten rotators were not
synthesized again.

An array that APB writes a word at a time costs far more in flops than its
bits suggest, because every flop gets its own write enable from the address
decode and the read-back needs a wide multiplexer. The coefficient replicas
and the snapshot lists of ``vb_regs`` are therefore built in register files
although they are under the wrappers' 4,096-bit limit (``FLOP_BITS`` 0). A
coefficient row of four taps is one 64-bit word, and APB writes one tap
through the write mask of ``vb_ram_1r1w``. ``make synth BLOCK=vb_regs`` gives
the figures below, before the change on the tree it was made on and after it.

.. list-table::
   :header-rows: 1

   * - ``vb_regs``
     - Cells
     - Flops
     - Area (µm²)
     - Macros
     - Worst setup (ps)
     - Hold endpoints failing
   * - Tables in flops
     - 69,250
     - 12,807
     - 10,329
     - 2
     - +126.8
     - 80
   * - Coefficients and snapshot in register files
     - 32,934
     - 5,722
     - 5,713
     - 4
     - +241.6
     - 206

The worst setup path before the change ran from ``i_paddr`` into a
coefficient flop, and after it into the registered read-back of the flop
tables.

The position tables, the kernel and the gains stay in flops (4,803 bits).
Several readers index them in the same cycle, and the tap estimator reads the
gain table at two indices and the kernel at its centre and at a swept index
in every cycle, so a RAM would need one replica per read port. For the
continual-pilot table of the one-branch build that is five readers (two
pilot walkers, the pilot neighbourhood, time interpolation and the
equalizer), five macros of 256×32 or 1,720 µm², about the area that the
table takes in flops with its write logic.

Fast-corner hold before placement fails by at most 30.0 ps in ``vb_regs``
alone, on port paths from ``i_paddr`` and ``i_pwdata`` into the macros'
address and data pins, which are timed against an ideal clock and a 20 ps
input delay. The register files raise the count of failing endpoints from
80 to 206. The layout's hold repair would buffer them, as it does on the port
paths of ``vb_seq`` and ``vb_dd``, but ``vb_regs`` has not been laid out.

Verification
------------

One transaction-level reference model covers the datapath from corrected
samples to output carriers and is written from ``interface.rst`` and the unit
chapters by verifiers who do not read the RTL. The testbench is class-based
SystemVerilog under Verilator: a transmitter and channel, a down-converter
model that honours ``tready`` pacing, an APB driver, an output monitor with
random backpressure and a scoreboard. NumPy checks the transmitter and the FFT.
SymbiYosys proves at 64 and 128 points that the FFT bank addressing never
conflicts. It also proves, without a bound, the output order, last flag,
completion and tags of ``vb_eq`` built at 64 and 32 points, as the equalizer
chapter describes, and the sequencer's part of it, one final pass per symbol
with its descriptor held, as the sequencer chapter describes.
