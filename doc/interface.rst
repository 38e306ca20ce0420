Vyborg-OFDM interface specification
===================================

Vyborg-OFDM takes complex baseband samples of one or two antenna branches,
demodulates DVB-T 2K or 8K symbols and delivers the equalized data carriers of
every symbol, in carrier order, with an 8-bit reliability each. Firmware
configures it and loads its tables over APB, and reads status, TPS bits, the
channel snapshot and statistics there. This document defines everything that
can be seen at the ports and registers. The exact arithmetic of each unit is
given in the unit chapters (``fft.rst``, ``front.rst``, ``pilot.rst``,
``tint.rst``, ``fint.rst``, ``tapest.rst``, ``eq.rst``, ``seq.rst``,
``loops.rst``), which are part of this specification.

The whole block runs on one clock ``i_clk`` (533 MHz in the reference flow)
with one synchronous active-low reset ``i_rst_n``. There is exactly one clock
domain, so a reset of the block is a reset of the whole domain.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Meaning
   * - ``NUM_BRANCHES``
     - 1, 2
     - Antenna branches. The two shipped builds are ``vb_top`` with 1 and 2.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous active-low reset
   * - ``i_s_axis_tvalid[b]``
     - in
     - 1 per branch
     - Input sample valid, branch ``b``
   * - ``o_s_axis_tready[b]``
     - out
     - 1 per branch
     - Input sample accepted
   * - ``i_s_axis_tdata[b]``
     - in
     - 32 per branch
     - Bits 11:0 I, bits 27:16 Q, both two's complement; other bits ignored
   * - ``o_m_axis_tvalid``
     - out
     - 1
     - Output carrier valid
   * - ``i_m_axis_tready``
     - in
     - 1
     - Output carrier accepted
   * - ``o_m_axis_tdata``
     - out
     - 32
     - Bits 11:0 I, bits 23:12 Q (two's complement), bits 31:24 reliability
   * - ``o_m_axis_tuser``
     - out
     - 32
     - Bits 15:0 symbol tag, bit 16 frame-sync flag, bits 23:17 symbol index
       in frame, bits 31:24 frame counter
   * - ``o_m_axis_tlast``
     - out
     - 1
     - Last data carrier of a symbol
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB4 control
   * - ``i_paddr``
     - in
     - 16
     - APB4 byte address
   * - ``i_pwdata``
     - in
     - 32
     - APB4 write data
   * - ``i_pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``i_pprot``
     - in
     - 3
     - APB4 protection, ignored (every access is allowed)
   * - ``o_prdata``
     - out
     - 32
     - APB4 read data
   * - ``o_pready``
     - out
     - 1
     - APB4 ready
   * - ``o_pslverr``
     - out
     - 1
     - APB4 error
   * - ``o_lock``
     - out
     - 1
     - Receiver locked (same as ``STATUS.LOCK``)
   * - ``o_mode``
     - out
     - 1
     - Active mode, 0 for 2K and 1 for 8K (same as ``STATUS.MODE``)
   * - ``o_guard``
     - out
     - 2
     - Active guard interval, 0 to 3 for 1/32, 1/16, 1/8, 1/4
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``

Input stream
~~~~~~~~~~~~

The k-th sample of every branch belongs to the same instant, so all branches
are accepted together. A transfer happens in a cycle where every branch has
``tvalid`` high and the front-end slot is open. The slot opens once every four
cycles, so ``o_s_axis_tready`` is high for at most one cycle in four, and it is
high in an open slot whenever every branch has ``tvalid`` high (``tready``
depends on ``tvalid`` of all branches, which AXI4-Stream allows). When the
resampler makes two samples of one input (a positive sampling offset), the
next slot stays closed, so the units behind it never get more than one sample
per slot on average. At 10 Msps and 533 MHz a sample arrives every 53.3
cycles, long after its slot and any closed slot behind it, so at that rate the
pacing never holds the upstream. Samples are accepted and discarded while
the receiver is stopped, so the upstream is never stalled by a stop.
``o_s_axis_tready`` is low while the ports are closed around a reset
(`Reset`_).

Output stream
~~~~~~~~~~~~~

Every symbol that is output delivers all its data carriers (6,048 in 8K, 1,512
in 2K) in ascending carrier index, with ``tlast`` on the last one and the same
``tuser`` on all of them. Data carriers are the active carriers that are not a
scattered pilot, continual pilot or TPS carrier of that symbol. ``tvalid``
stays high until the transfer, and ``tdata``, ``tuser`` and ``tlast`` are
stable meanwhile. Backpressure is unlimited. A symbol that has started on the
output always finishes, and a partial symbol is never sent. ``tvalid`` is low
while the ports are closed around a reset (`Reset`_), and ``tlast`` is low
whenever ``tvalid`` is.

The symbol tag of a symbol is the number of FFT windows started since reset,
dropped windows included, plus the forward moves of every slip so far, modulo
2^16. It therefore advances by one per received symbol, jumps forward only at
a detected slip or a dropped window, by the number of symbols missed, never
moves backwards, and continues across a lock loss. The frame-sync flag is set while frame sync is established; the
symbol index in frame (0 to 67) and the frame counter (modulo 256) are valid
only while it is set and read zero otherwise.

APB4 access rules
-----------------

Every access is a 32-bit word access at an address with ``paddr[1:0] = 0``.
An access with ``paddr[1:0] != 0`` completes with ``pslverr`` and changes
nothing. Outside a reset every access has exactly one wait state: ``o_pready``
is low in the first cycle of the access phase and high in the second. A
completed access has these outcomes:

.. list-table::
   :header-rows: 1

   * - Access
     - Outcome
   * - Read or write of an unmapped address, including an address inside a
       table window past the table's last word and, in a one-branch build,
       the snapshot window of branch 1
     - ``pslverr``, read data 0, nothing changes
   * - Write of a read-only register, whatever ``pstrb`` is
     - ``pslverr``, nothing changes
   * - Write of a read-write register
     - Only the bytes whose ``pstrb`` bit is set are written. A field with a
       limit is clamped after the bytes are merged.
   * - Write of a W1C register
     - A bit is cleared where the written bit is 1 and its byte's ``pstrb``
       bit is set
   * - Write of a write-only register
     - Only the bytes whose ``pstrb`` bit is set act
   * - Read of a write-only register
     - Read data 0, no error
   * - Table read or write while ``STATUS.STOPPED`` is 0
     - ``pslverr``, read data 0, nothing changes
   * - Table write with ``pstrb`` other than ``4'b1111``
     - ``pslverr``, nothing changes
   * - Continual-pilot table write with an entry not on the third-carrier grid
       (carrier index not a multiple of 3)
     - ``pslverr``, nothing changes
   * - Continual-pilot or TPS table write with an entry above 6,816
     - ``pslverr``, nothing changes
   * - Snapshot read
     - Always allowed, reads the frozen snapshot
   * - Snapshot write
     - ``pslverr``, nothing changes
   * - Access phase in a cycle in which the ports are closed around a reset
       (`Reset`_)
     - No response, nothing changes. An access still held when the ports
       open is served then.

Table words keep only their entry's bits, and the other bits read zero.

Register map
------------

Addresses are byte offsets. Access types: RO read-only, RW read-write, W1C
write one to clear, WO write-only. Fields not listed read zero and ignore
writes. Registers marked *shadowed* are copied into the receiver at the
point described under `Mode changes`_.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x5642_4F46
     - Block identifier
   * - 0x0004
     - ``BUILD``
     - RO
     - build
     - 3:0 ``NUM_BRANCHES``, 15:8 tap cap limit (32), 23:16 iteration cap
       limit (48)
   * - 0x0008
     - ``VERSION``
     - RO
     - 0x0000_0100
     - 7:0 ``MINOR``, 15:8 ``MAJOR`` (release 1.0)
   * - 0x0010
     - ``CTRL``
     - RW
     - 0
     - 0 ``ENABLE``, 1 ``FORCE_MODE``, 2 ``MODE`` (0 2K, 1 8K), 3
       ``FORCE_GUARD``, 5:4 ``GUARD``, 8 ``EST_MODE`` (0 two-dimensional, 1
       one-dimensional, *shadowed*), 9 ``DD_ENABLE`` (*shadowed*), 11:10
       ``CONSTELLATION`` (0 QPSK, 1 16-QAM, 2 64-QAM, 3 reserved and treated
       as 64-QAM, *shadowed*)
   * - 0x0014
     - ``STATUS``
     - RO
     - 0x0000_0001
     - 0 ``STOPPED``, 1 ``LOCK``, 2 ``MODE``, 4:3 ``GUARD``, 5
       ``MODE_VALID``, 6 ``FRAME_SYNC``, 7 ``EST_MODE`` (active), 8
       ``DD_ACTIVE``, 11:9 ``ACQ_STATE``, 13:12 ``BRANCH_OK`` (the branch passes
       the lock ratio and power floor of ``LOCK_CTRL`` and the vote of
       ``LOCK_VOTE``, one bit per branch). From the cycle after ``STOPPED``
       rises until the receiver is enabled again, ``LOCK`` and ``ACQ_STATE``
       read 0.
   * - 0x0018
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 ``LOCK_LOSS``, 1 ``SYM_DROP``, 2 ``TPS_READY``
   * - 0x001C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits as ``IRQ_STATUS``
   * - 0x0020
     - ``EST_CTRL``
     - RW, *shadowed*
     - 0x2000_3000
     - 5:0 ``TAP_CAP`` (0 to 32), 13:8 ``ITER_CAP`` (0 to 48), 29:16
       ``SEARCH_WIN`` (samples, 0 to 8,192). A written value above its limit
       is stored as the limit.
   * - 0x0024
     - ``TAP_THRESH``
     - RW, *shadowed*
     - 0
     - Grid search: 15:0 ``START`` (first threshold on the CIR magnitude,
       units of 2^8 on the carrier scale), 31:16 ``FALL`` (threshold factor
       per iteration, unsigned Q0.16)
   * - 0x0028
     - ``LSE_THRESH``
     - RW, *shadowed*
     - 0
     - 31:0 residual-energy stop threshold of the grid search, units of 2^32
       on the carrier scale
   * - 0x002C
     - ``DD_CTRL``
     - RW, *shadowed*
     - 0x0000_0100
     - 7:0 ``REL_MIN`` (reliability below which a decision is not used as a
       pseudo-pilot), 11:8 ``SWEEPS`` (single-tap LS sweeps in
       one-dimensional mode, 1 to 12; 0 is stored as 1 and larger
       values as 12)
   * - 0x0030
     - ``ACQ_CTRL``
     - RW
     - 0x0000_0408
     - 3:0 ``CFO_RANGE`` (integer carrier-offset search range, 0 to 8
       carriers, larger values stored as 8), 15:8 ``MEAS_SYMBOLS``
       (measurement-only symbols before tracking)
   * - 0x0034
     - ``LOCK_CTRL``
     - RW
     - 0x0804_0A00
     - 15:0 ``THRESH`` (lock ratio in units of 2^-12), 23:16
       ``LOCK_SYMBOLS``, 31:24 ``LOSS_SYMBOLS``. A branch passes when its
       pilot quality times 2^13 is greater than ``THRESH`` times its pilot
       power, which does not depend on the signal level, sixteen times its
       pilot power is at least the recent power of its symbols that pass the
       ratio, the vote and either the floor or a vote of three quarters of
       the pilots, and its continual pilots pass the vote of
       ``LOCK_VOTE`` (the lock section
       of the loops document gives the arithmetic). The reset ``THRESH`` of
       2,560 lies between a 2K signal at 10 dB SNR, the lowest the
       specification names, and a guard-repeated signal without pilots or
       noise alone, so neither of the last two locks at reset.
   * - 0x0038
     - ``CFO_LOOP``
     - RW
     - 0x0000_0804
     - 4:0 ``KP_SHIFT``, 12:8 ``KI_SHIFT`` (PI gains as powers of two)
   * - 0x003C
     - ``SFO_LOOP``
     - RW
     - 0x0000_0A06
     - 4:0 ``KP_SHIFT``, 12:8 ``KI_SHIFT``
   * - 0x0040
     - ``WIN_CTRL``
     - RW
     - 0x0010_0010
     - 11:0 ``MARGIN`` (samples between window start and the earliest tap),
       27:16 ``BACKOFF`` (samples into the guard while no tap list exists)
   * - 0x0044
     - ``SCALE``
     - RW
     - 0
     - 5:0 ``REF_SCALE``, signed shift from FFT block floating point to the
       carrier scale
   * - 0x0048
     - ``TPS_SYNC``
     - RW
     - 0x0000_35EE
     - 15:0 TPS sync word (bits s1 to s16 of the frame, s1 in bit 15). The
       inverted word matches too.
   * - 0x004C
     - ``TABLE_SIZE``
     - RW
     - 0
     - 7:0 ``CP_COUNT`` (0 to 177), 22:16 ``TPS_COUNT`` (0 to 68); larger
       values are stored as the limit
   * - 0x0050
     - ``NOISE_CTRL``
     - RW
     - 0x0000_0004
     - 3:0 ``AVG_SHIFT`` (noise estimate smoothing)
   * - 0x0054
     - ``DD_TAP_THRESH``
     - RW, *shadowed*
     - 0
     - Decision-directed search: 15:0 ``START``, 31:16 ``FALL``, as in
       ``TAP_THRESH``
   * - 0x0058
     - ``DD_LSE_THRESH``
     - RW, *shadowed*
     - 0
     - 31:0 residual-energy stop threshold of the decision-directed search,
       as in ``LSE_THRESH``
   * - 0x005C
     - ``FALLBACK``
     - RW
     - 0
     - 15:0 ``LEVEL`` (grid search), 31:16 ``DD_LEVEL``
       (decision-directed search): residual energy at or above which a
       search that committed taps and did not stop on its LSE threshold
       leaves the symbol with the interpolated estimate, in units of 2^32 on
       the carrier scale in 2K and 2^36 in 8K. 0 turns the rule off.
   * - 0x0060 to 0x0068
     - ``TPS_BITS0`` to ``TPS_BITS2``
     - RO
     - 0
     - Latched TPS bits of the last complete frame. Bit ``s`` of the frame
       (``s`` = symbol index in frame, 0 to 67) is bit ``s mod 32`` of word
       ``s / 32``.
   * - 0x006C to 0x0074
     - ``TPS_MASK0`` to ``TPS_MASK2``
     - RO
     - 0
     - Valid mask of the latched bits, same layout
   * - 0x0078
     - ``FRAME``
     - RO
     - 0
     - 6:0 symbol index in frame, 15:8 frame counter, 16 frame sync, all of
       the newest measured symbol, which runs up to four symbols ahead of the
       symbol on the output (whose fields ``tuser`` carries)
   * - 0x0080
     - ``MER``
     - RO
     - 0
     - 15:0 MER of the last output symbol (1/16 dB), 31:16 bits 15:0 of its
       symbol tag
   * - 0x0084
     - ``OCC_LAST``
     - RO
     - 0
     - 23:0 cycles of the last symbol's job list
   * - 0x0088
     - ``OCC_PEAK``
     - RO
     - 0
     - 23:0 largest ``OCC_LAST`` since reset or counter clear
   * - 0x008C
     - ``LOCK_VOTE``
     - RW
     - 0x0000_0007
     - 3:0 ``VOTE``. A branch passes the lock test only when at least
       ``VOTE`` sixteenths of its continual pilots vote, each on its own
       product with the previous symbol (the pilot document gives the rule).
       0 turns the vote off. The reset value lies between the pilots of a 2K
       signal at 10 dB SNR and noise with a tone on one pilot. The field is
       read with ``THRESH`` when a symbol's lock test starts, so a write
       counts from the next symbol on.
   * - 0x0090
     - ``CNT_SYMBOLS``
     - RO
     - 0
     - Output symbols
   * - 0x0094
     - ``CNT_DROP``
     - RO
     - 0
     - Dropped windows
   * - 0x0098
     - ``CNT_SLIP``
     - RO
     - 0
     - Detected pilot-phase slips
   * - 0x009C
     - ``CNT_SAT``
     - RO
     - 0
     - Carrier normalization saturations, counted per branch (up to twice
       the active carriers of a symbol in the two-branch build)
   * - 0x00A0
     - ``CNT_LOSS``
     - RO
     - 0
     - Lock losses
   * - 0x00A4
     - ``CNT_CLEAR``
     - WO
     - 0
     - Writing bit 0 as 1 with ``pstrb[0]`` set clears every counter,
       ``OCC_PEAK`` and the peak fields of ``TAP_STAT``
   * - 0x00A8, 0x00AC
     - ``TAP_STAT0``, ``TAP_STAT1``
     - RO
     - 0
     - Branch 0 and 1: 6:0 ``TAPS`` and 14:8 ``ITERATIONS`` (taps committed
       and iterations of the tap searches of the last output symbol), 22:16
       ``TAPS_PEAK`` and 30:24 ``ITERATIONS_PEAK`` (largest since reset or
       counter clear)
   * - 0x00B0
     - ``CFO``
     - RO
     - 0
     - Carrier-offset NCO increment, signed, 2π/2^24 per sample
   * - 0x00B4
     - ``SFO``
     - RO
     - 0
     - Sampling-rate offset, signed, 2^-30 per sample
   * - 0x00B8
     - ``WINDOW``
     - RO
     - 0
     - 12:0 accumulated window offset (samples modulo N)
   * - 0x00BC
     - ``TAU_C``
     - RO
     - 0x0000_0010
     - 13:0 interpolation centre delay, signed samples after the window
       start of the next symbol to be interpolated. While ``TAP_CAP`` and
       the cap in use are both 0 it is the back-off centre of the loops
       chapter, which is ``WIN_CTRL.BACKOFF`` once the window has settled and
       while no window runs, so it reads 16 after reset. Otherwise it
       follows the tap list as the loops chapter specifies. It is the grid
       centre. An interpolation that is kept as the estimate uses the
       unclamped centre of the same chapter, which is not readable.
   * - 0x00C0
     - ``SNAP_CTRL``
     - RW
     - 0
     - 0 ``REQ`` (write 1 to request; reads 1 while pending, also while the
       receiver is stopped, until a snapshot is captured), 1 ``READY``
       (read-only, set when the snapshot is captured, cleared by a new
       request)
   * - 0x00C4, 0x00C8
     - ``SNAP_INFO0``, ``SNAP_INFO1``
     - RO
     - 0
     - Branch 0 and 1: 5:0 tap count, 13:8 ``EXP`` (signed block exponent of
       the list's tap values, 0 for an empty list), 31:16 symbol tag of the
       snapshot
   * - 0x00CC
     - ``CNT_FALLBACK``
     - RO
     - 0
     - Output symbols on which at least one branch kept the interpolated
       estimate because a tap search fell back
   * - 0x00D0
     - ``CNT_ALIAS``
     - RO
     - 0
     - Alias trials that reported a result (``o_alias_done`` of ``vb_seq``)
   * - 0x00D4
     - ``CNT_ALIAS_WIN``
     - RO
     - 0
     - Alias trials whose trial vector had the smaller decision error

Counters are 32 bits and saturate at their maximum. When ``CNT_CLEAR`` and a
counted event fall in the same cycle, the counter restarts from the event. A
clear in the cycle of a new ``OCC_LAST`` leaves ``OCC_PEAK`` at the new value,
and the same holds for the ``TAP_STAT`` peaks. ``SNAP_INFO1`` and
``TAP_STAT1`` read zero in a one-branch build, and snapshot words of a tap
index at or above the tap count hold older data.

The tap thresholds are compared on the carrier scale, where a CIR sample of
mantissa ``r`` and inverse-transform exponent ``e`` is worth ``r · 2^e`` and a
unit path reads 8,192 times the number of active carriers. A tap is a
candidate when its magnitude on that scale reaches ``START`` · 2^8, and a
search stops when its residual energy on that scale falls below
``LSE_THRESH`` · 2^32. The exact rounding is given in ``tapest.rst``. So a
setting holds for every symbol whatever exponent its transform took. The
decision-directed thresholds reset to 0, as the grid thresholds do, and are
used only once firmware has set ``CTRL.DD_ENABLE``, which also resets to 0.

``FALLBACK`` is not shadowed. Each search takes the value it finds when it
starts, so a write between the two searches of a symbol applies to the
second. A search falls back when it committed at least one tap, did not stop
on its LSE threshold and ends with a residual energy on the carrier scale at
or above its level times 2^32 (2K) or 2^36 (8K). The exact rounding is given
in ``tapest.rst``. A unit channel puts about 54,560 of these units into the
impulse response in either size, so a level of 546 is 1% of its energy. A
grid search that falls back leaves the branch with the interpolated estimate
of the symbol's estimation mode and no tap job follows. The
decision-directed pass then starts from that estimate. A decision-directed
search that falls back also leaves the branch with the interpolated
estimate, not with the tap estimate of the grid search, whose list its own
taps have replaced. ``CNT_FALLBACK`` counts a symbol when it leaves, once
whichever branches and searches fell back, and, like ``TAP_STAT``, a symbol
discarded after its searches leaves its fallback to the next symbol that
leaves if that symbol runs no grid search.

``TAP_STAT`` is taken when a symbol leaves the output. ``TAPS`` and
``ITERATIONS`` add the grid search and the decision-directed search of that
symbol, so they reach at most 64 and 96, and read 0 for a symbol with
``TAP_CAP`` at 0. Note that a symbol discarded after its grid search leaves
its figures to the next symbol that leaves, if that symbol runs no search.

A snapshot is the tap list of the first tap-vector write (``WRITE_GRID`` or
``WRITE_DD`` of the job list in ``seq.rst``) that starts on a branch after the
request, written whole. Each branch takes exactly one list per request, and
the snapshot becomes readable, with ``READY`` set, only when every branch has
taken its list. It then stays frozen until the next request. The tag in
``SNAP_INFO`` is the output symbol whose estimate the list built. A branch
whose grid search commits no tap or falls back, under a request taken when
that search started, takes an empty list (tap count 0) instead. When a symbol leaves with
``TAP_CAP`` at 0, every branch that has not taken a list takes an empty one
with that symbol's tag. So a request completes within a few symbols whenever
the receiver delivers symbols, and stays pending only while none leave. With
the exponent ``e`` of ``SNAP_INFO`` a snapshot value ``v`` (16 bits, so 2^2
times coarser than the estimator's value) is the path gain
``v · 2^(e + 2) / (8,192 N)``.

Tables
~~~~~~

Tables are RAMs inside the block. Their contents are not changed by reset, so
firmware loads them after power-up. They are read and written only while
``STATUS.STOPPED`` is 1.

.. list-table::
   :header-rows: 1

   * - Window
     - Words
     - Contents
   * - 0x1000
     - 214
     - Reference signs. Bit ``j`` of word ``i`` is ``w_k`` of carrier
       ``k = 32 i + j`` (1 means the pilot is sent as -4/3).
   * - 0x1400
     - 177
     - Continual-pilot carrier indices of 8K mode, ascending, bits 12:0. 2K
       mode uses the entries below 1,705. Every entry is a multiple of 3.
   * - 0x1800
     - 68
     - TPS carrier indices of 8K mode, ascending, bits 12:0. 2K mode uses the
       entries below 1,705.
   * - 0x1C00
     - 256
     - Frequency-interpolation coefficients, bits 15:0 signed Q2.14. Word
       ``4r + t`` holds tap ``t`` of row ``r``, and ``fint.rst`` lists the
       rows.
   * - 0x2000
     - 33
     - Subtraction kernel, bits 17:0 signed, centre at word 16
   * - 0x2400
     - 64
     - Inverse interpolator gain, bits 15:0 unsigned Q2.14. Word ``k`` serves
       taps whose distance from τc falls in bin ``k`` (``tapest.rst``, gain
       correction).
   * - 0x3000, 0x3100
     - 64 each
     - Snapshot of branch 0 and 1 (read-only). Word ``2i`` holds tap ``i``'s
       delay (12:0), word ``2i+1`` its value (15:0 I, 31:16 Q, the 18-bit
       estimate rounded half up to 16 bits and saturated).

Interrupts
----------

Each ``IRQ_STATUS`` bit is set by its event and cleared by writing 1 to it. If
an event and a clearing write of the same bit fall in the same cycle, the bit
stays set. ``o_irq`` is the OR of the status bits that are enabled. The events
are lock loss, a dropped window and a latched TPS frame.

Enable and stop
---------------

After reset ``STATUS.STOPPED`` is 1 and the receiver discards its input.
Writing ``CTRL.ENABLE`` as 1 starts acquisition, and ``STOPPED`` falls in the
next cycle. Writing ``ENABLE`` as 0 stops the receiver:

- If the final equalization pass of a symbol has started, the receiver
  finishes that symbol, then discards the pipeline and sets ``STOPPED``. The
  pass starts 33 cycles before the symbol's first carrier is valid in 2K and
  8K alike when the output is ready, and earlier under backpressure, so a stop
  written just before a symbol appears still lets that whole symbol out and
  ``STOPPED`` follows its last carrier.
- Otherwise it stops at once. Any open window is abandoned, so the stop never
  waits for samples or a symbol boundary. This covers an empty channel and a
  down-converter switched off in mid-window.

Registers and tables keep their contents through a stop, and so does the
equalizer's noise average, so the first symbols after ``ENABLE`` is set again
are weighted with the noise of the last channel. A restart or reset clears
it. A table access before ``STOPPED`` is set completes with ``pslverr``.

Reset
-----

Reset returns every register and all control state to the reset values above,
ends any symbol on the output without completing it, and leaves table
contents unchanged. The reset is registered twice on its way to the units, so
the logic is in reset two cycles later than ``i_rst_n`` is low, for as many
cycles. A reset of one cycle resets the logic for one cycle.

The ports are closed in every cycle in which ``i_rst_n`` is low and in the two
cycles after it rises, so that nothing is accepted or completed while any part
of the logic is in reset or has a reset on its way. For example, with
``i_rst_n`` low in cycles 10 to 12, the logic is in reset in cycles 12 to 14
and the ports are closed in cycles 10 to 14. The outputs in those cycles:

.. list-table::
   :header-rows: 1

   * - Output
     - While the ports are closed
   * - ``o_s_axis_tready``
     - Low. A sample offered then is not taken.
   * - ``o_m_axis_tvalid``, ``o_m_axis_tlast``
     - Low. ``i_m_axis_tready`` is ignored, so nothing leaves the output
       buffer.
   * - ``o_pready``
     - Low. An access phase neither completes nor changes anything, and an
       access still held when the ports open is served then. An access whose
       setup phase is in the first cycle after reset therefore sees two wait
       states, and one in the second cycle the usual one. A table write whose
       first access cycle came before the ports closed lands, although the
       master never sees its ``o_pready``.
   * - ``o_pslverr``, ``o_prdata``
     - 0 from the second closed cycle on
   * - ``o_lock``, ``o_mode``, ``o_guard``, ``o_irq``
     - Their reset values (0, 2K, 1/32, 0) from the second closed cycle on
   * - ``o_m_axis_tdata``, ``o_m_axis_tuser``
     - Not defined

Mode changes
------------

Shadowed fields (``CTRL.EST_MODE``, ``CTRL.DD_ENABLE``,
``CTRL.CONSTELLATION``, ``EST_CTRL``, ``TAP_THRESH``, ``LSE_THRESH``,
``DD_TAP_THRESH``, ``DD_LSE_THRESH``, ``DD_CTRL``) may be written at any time. The receiver copies them when it
starts to estimate an output symbol that is the first symbol of a frame
(symbol index 0), or, while frame sync is not established, the next output
symbol. ``STATUS.EST_MODE`` and ``STATUS.DD_ACTIVE`` show the copied values.
The decision-directed pass runs only if ``TAP_CAP`` is above 0.

Drops and slips
---------------

A window that finds no free sample-buffer half at its start is dropped whole.
``CNT_DROP`` counts it and ``IRQ_STATUS.SYM_DROP`` is set. The symbol tag
jumps by the number of symbols missed, and the kept symbols on both sides stay
in one epoch. Only in the first symbols of tracking, before the timing ramp has
learned the drift, do more than seven windows dropped in a row start an epoch
(loops chapter, "Symbol numbering"). The pilot
store interpolates only between pilots exactly four
tags apart and otherwise holds the nearest pilot of the epoch, so the pilots
before the gap fill the phases that the symbols after it lack. On a static
channel a kept symbol is then estimated as well as without drops, while a
fast-fading channel is not followed across the gap.

A pilot-phase mismatch found in a symbol's measurement pass is a slip (a
symbol dropped or inserted upstream). The receiver resynchronizes the pilot
phase before anything of that symbol is extracted, counts the slip and moves
the symbol tag forward by the phase step (1 to 3). An inserted symbol
therefore moves the tag forward by 3. The epoch is kept, and the pilot store
bridges the missing tags as it bridges dropped windows. A slip also clears the
frame-sync flag until the sync word is found again, so later TPS bits are not
written to wrong positions as valid. A symbol on which no branch passes the
lock test of ``LOCK_CTRL`` is never counted as a slip, so a silent
stretch or one without pilots moves neither ``CNT_SLIP`` nor the tag. Nor is
a mismatch whose phase is not clear, such as one whose best phase energy is
less than 5/4 of the runner-up, or one whose energy winner holds four times
the energy of the weakest class (loops chapter, "Measurement reduction").
Such a symbol counts as bad for lock instead. A refused one still leaves the
run of good symbols towards ``LOCK_SYMBOLS`` as it is (loops chapter,
"Lock").

TPS bits
--------

Each symbol's TPS bit is the sign of the sum over TPS carriers and branches of
``Re(y_l · conj(y_(l-1)))``, where ``y_(l-1)`` is the previous received
symbol: a negative sum gives 1. It is written at the symbol's index in frame
with its mask bit set. The first bit after any gap (drop or slip) is not
valid, because its differential reference is missing. When the symbol with
index 67 has been processed, the 68 bits and the mask are latched into
``TPS_BITS`` and ``TPS_MASK`` and ``IRQ_STATUS.TPS_READY`` is set. Frame sync
is found when bits 1 to 16 of a frame match ``TPS_SYNC`` or its inverse.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - Input sample
     - 12-bit signed I and Q
   * - FFT data
     - 18-bit signed mantissas with one signed block exponent per transform
   * - Carrier scale
     - 18-bit signed. A carrier of unit transmitted amplitude through a unit
       channel reads 2^13 (8,192)
   * - Channel estimate
     - Carrier scale, so H = 1 reads 8,192
   * - Pilot LS value
     - ``(3 · y · s + 2) >>> 2`` saturated to 18 bits, ``s = 1 - 2 w_k``
   * - Output I and Q
     - 12-bit signed, a unit-amplitude point reads 512, saturated to ±2,047
   * - Reliability
     - 8-bit unsigned, 2 LSB per dB of channel power over noise estimate,
       0 to 255
   * - MER
     - 16-bit unsigned, 1/16 dB per LSB

Rounding is round half up (add half an LSB, then shift right arithmetically)
unless a unit chapter says otherwise. Saturation is symmetric, to
±(2^(w-1) - 1) for a w-bit result.

Estimate scale
~~~~~~~~~~~~~~

An interpolated estimate (``H_interp``) is written on the carrier scale. An
estimate built from a tap list (``H1`` or ``H2``) is not, because the tap
values sit at half the mantissa scale of the inverse transform that gave the
list and the forward transform of the tap vector adds its own exponent. The receiver
therefore keeps an estimate exponent ``E`` for every branch and output
symbol:

.. code-block:: text

   E = e_inv + 1 + e_fwd - log2 N  (estimate from a tap list)
   E = 0                           (interpolated estimate)

``e_inv`` is the block exponent of the inverse transform whose search
committed the list (the grid search for ``H1``, the decision-directed search
for ``H2``, or the grid search again when the decision-directed search
commits nothing and ``H2`` is rebuilt from the grid list). ``e_fwd`` is the
block exponent of the forward transform of the tap vector and ``N`` is 2,048
or 8,192. The 1 is the exponent step of the half-scale tap values, which
keeps a full-scale CIR peak from saturating its tap. ``E`` lies between -40
and +30. The equalizer brings every estimate
word ``h`` (each of I and Q) to the carrier scale before it combines the
branches:

.. code-block:: text

   E < 0:   sat18((h + 2^(-E-1)) >>> -E)
   E >= 0:  sat18(h << E)

For example, a single path of gain 0.5 at 2K reads 4,096 on the carrier scale.
With ``e_inv = 8`` and ``e_fwd = 0`` its tap value and its tap-vector
transform hold 2^(11-8-1) · 4,096 = 16,384, and ``E = -2`` returns 4,096. The same estimate
on the carrier scale goes to the decision-directed pass.
