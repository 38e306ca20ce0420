Register file (vb_regs)
=======================

``vb_regs`` is the APB4 slave of the block. It holds the configuration
registers, samples status and statistics from the receiver, keeps the
interrupt status and stores the firmware tables and the channel snapshot. The
register map and the access rules are in ``interface.rst``. This chapter
covers what cannot be seen at the ports: timing, storage and the choices that
``interface.rst`` leaves to the implementation.

Access timing
-------------

Every access takes exactly one wait state. In the first cycle of the access
phase the address is decoded, the outcome is decided, a register write is
applied and a table read is started. In the second cycle ``o_pready`` is high
with the registered response. So a register write is visible to the receiver
in the cycle after the first access cycle, and a read returns the value the
register had in that first cycle. ``o_pready`` is gated with ``i_rst_n`` so
that it is low during reset even in the first reset cycle. The access decode
is gated with ``i_rst_n`` too. A master that is not reset with the block can
hold an access phase through reset, and since the tables have no reset, that
access would otherwise write its table word in every reset cycle.

No APB port reaches a RAM or register-file pin in the same cycle. The macros
need 50 ps of hold at the fast corner, more than a port path gives, so the
table and snapshot requests are registered first. Address, table, snapshot
branch and write data are taken in the setup phase, where APB4 already holds
them, and assertions check that the master keeps them until the access
completes. A read strobe registered from the setup phase starts the RAM read
in the first access cycle, and the write strobe, registered from the decision
of that cycle, writes the table word at the end of the second. A table write
is therefore seen by the receiver one cycle later than a register write. When
``CTRL.ENABLE`` is set again before a stop has completed, ``STATUS.STOPPED``
is 1 for a single cycle, and a table write decided in that cycle lands in the
first cycle of the run. It then keeps the reference-sign RAM port, which no
receiver unit reads that early.
A table write whose first access cycle is out of reset lands even when reset
comes in the second cycle, in which the master sees no ``o_pready``. The
read strobe has no reset, so a setup phase in the last reset cycle is served
like any other. A register that drives a macro pin directly still misses the
macro's hold before the clock tree is built, and is left to the hold repair of
the layout.

Status fields (``STATUS``, ``FRAME``, ``CFO``, ``SFO``, ``WINDOW``, ``TAU_C``)
are not registered here. They are read straight from the receiver's ports.

``ID``, ``BUILD`` and ``VERSION`` are constants of the address decode and have
no flops. ``VERSION`` gives the release of the register map and the
behaviour behind it, major number in 15:8 and minor number in 7:0, so this
release reads 0x0000_0100 (1.0). We raise the minor number for additions that
leave every existing field as it was, and the major number for anything
else, so firmware only needs to check ``MAJOR``.

Tables
------

.. list-table::
   :header-rows: 1

   * - Table
     - Storage
     - Receiver port
   * - Reference signs (214 x 32)
     - One ``vb_ram_sp`` per reader (``NUM_BRANCHES + 1``), 6,848 bits each,
       so each maps to an ASAP7 ``fakeram7_256x32`` macro
     - ``i_sign_addr[p]`` / ``o_sign_word[p]``, data the cycle after the address
   * - Coefficients (256 x 16)
     - One ``vb_ram_1r1w`` of 64 x 64 per branch, a row of four taps per word
       (word ``4r + t`` in bits ``16t+15:16t`` of row ``r``), written one tap
       at a time through the write mask, in one ``fakeregfile_128x64``
     - ``i_coef_row_addr[b]`` / ``o_coef_row[b]``, a row of four taps (tap 3
       in bits 63:48) the cycle after the address
   * - Continual-pilot positions (177 x 13)
     - Flops
     - ``o_cp_table``, every entry at once
   * - TPS positions (68 x 13)
     - Flops
     - ``o_tps_table``, every entry at once
   * - Subtraction kernel (33 x 18)
     - Flops
     - ``o_kernel``, every entry at once
   * - Inverse interpolator gain (64 x 16)
     - Flops
     - ``o_gain``, every entry at once
   * - Snapshot (per branch 2 x 32 x 45)
     - One ``vb_ram_1r1w`` per branch, 2,880 bits, in one
       ``fakeregfile_128x64``
     - Written by the tap estimator

All replicas of a RAM table are written together from APB. APB owns the RAM
ports only during a table access, which is only accepted while
``STATUS.STOPPED`` is 1, and the receiver reads them only while it runs. APB
reads go through replica 0. Table contents have no reset.

Continual-pilot entries are checked for the third-carrier grid on bits 12:0
with a base-4 digit sum, because 4 is 1 modulo 3, and entries of both position
tables are compared with 6,816. We register both checks from ``i_pwdata`` in
the setup phase with the write data, which keeps them off the path to the
access outcome. Write
data bits above the entry width are ignored, and reads return them as zero.

Snapshot
--------

Every branch has its own snapshot port. Writing ``SNAP_CTRL.REQ`` raises
``o_snap_req[b]`` on every branch, and it stays high on a branch until that
branch has reported a list for the request. The tap estimator decides at the
start of a tap-vector write whether to capture it, so a request that arrives
in the middle of a write waits for the next one. A captured write presents
each tap (``i_snap_wr[b]`` with index, delay and value) and then reports the
list complete (``i_snap_done[b]`` with the tap count and ``i_snap_exp[b]``, the
list's exponent). The symbol tag is
``i_snap_tag``, the output symbol whose estimate is being built, taken at the
report. Writes go to the bank that APB does not read. When every branch has
reported, the banks swap, ``SNAP_INFO`` takes the new counts and tags, ``REQ``
falls and ``READY`` rises. A read therefore always sees one complete list per
branch.

A branch that has reported ignores its port until the swap, so a second
tap-vector write of the same symbol (``WRITE_DD`` after ``WRITE_GRID``) or of
a later symbol, while the other branch has not reported yet, does not touch
the captured list. In a two-branch build the lists of the two branches can
therefore come from different symbols, and each ``SNAP_INFO`` word gives the
tag of its own list. A branch whose grid search commits nothing reports an
empty list from the tap estimator (``i_snap_done[b]`` with a count of 0). With
the copied tap cap ``i_tap_cap_active`` at 0 no search runs, so ``vb_regs``
counts ``i_evt_symbol_out`` as an empty report from every branch still
needed, with the tag of the symbol that left. An empty list is shown with
exponent 0. Values are rounded from 18 to 16 bits as they are written:
``(v + 2) >> 2``, saturated to ±32,767.

A new request while one is pending restarts the capture. A request in the cycle
in which the last branch completes wins, and that list is not shown. Words of
a tap index at or above the tap count hold older data.

In a one-branch build the window at 0x3100 is unmapped (``pslverr``) and
``SNAP_INFO1`` reads zero.

Counters and interrupts
-----------------------

Counters saturate at 2^32 - 1. ``CNT_SAT`` adds ``i_sat_count`` on every
``i_evt_sat``. When ``CNT_CLEAR`` and an event fall in the same cycle, the
counter restarts from the event, so it reads 1 (or the saturation count)
afterwards. In the same way a clear in the cycle of a new ``OCC_LAST`` leaves
``OCC_PEAK`` at the new value. ``CNT_ALIAS`` counts every ``i_evt_alias_done``
and ``CNT_ALIAS_WIN`` those with ``i_evt_alias_wins`` high. A trial that is
discarded before its result is not counted, and a win counts whether or not
the loops still hold the armed list.

Each branch has a sum of taps and iterations for the symbol in progress.
``i_search_done[b]`` with ``i_search_grid[b]`` loads it with that search's
``i_search_taps[b]`` and ``i_search_iterations[b]``, a search-done without it
adds them, and ``i_evt_symbol_out`` copies the sums into ``TAP_STAT``, updates
the peaks and clears the sums. A search never ends in the cycle a symbol
leaves, because the output step follows the searches, and an assertion checks
it.

``IRQ_STATUS`` bits are set by ``i_evt_lock_loss``, ``i_evt_drop`` and
``i_tps_valid``. An event wins over a clearing write in the same cycle.
``o_irq`` is combinational from the status and enable flops.

``MER`` latches ``i_mer`` and the low 16 bits of ``i_mer_tag`` on
``i_mer_valid``. ``OCC_LAST`` latches ``i_occ_last`` on ``i_occ_valid``.
``TPS_BITS`` and ``TPS_MASK`` latch on ``i_tps_valid``.

Configuration outputs
---------------------

Every register field has its own ``o_cfg_`` port, driven straight from the
register. ``o_cfg_constellation`` turns the reserved code 3 into 64-QAM, while
the register reads back 3. Shadowing of the estimation fields is done in
``vb_seq``. Clamped fields (``TAP_CAP``, ``ITER_CAP``, ``SEARCH_WIN``,
``CFO_RANGE``, ``SWEEPS``, ``CP_COUNT``, ``TPS_COUNT``) are clamped after the
byte strobes are merged, so a partial write is clamped on the merged value.

Verification
------------

The register map is verified at the top level from ``interface.rst``.
``make test-regs_stat`` runs ``dv/unit/regs_stat``, a two-branch testbench of
the tap statistics and of snapshot completion. Its model follows the register
map and the snapshot rules above, cycle by cycle, and every APB read of
``TAP_STAT``, ``SNAP_INFO`` and ``SNAP_CTRL`` and every cycle of
``o_snap_req`` is compared with it. The stimulus is random: search results
(a grid search, then at most one more, per symbol), symbols leaving, counter
clears, requests, reports with random counts and exponents, and ``TAP_CAP``
switching between 0 and 8. The run must reach 100 swaps, 20 empty reports by
``TAP_CAP`` 0 and 20 new peaks, and it ends with a reset in traffic and reads
from the first cycle after it. The unit is linted with Verilator ``-Wall`` and
slang in both builds.
