FFT engine (vb_fft)
===================

Each branch has one ``vb_fft``. It holds the sample buffer, into which the
window of each symbol is captured, and the transform memory, on which a
memory-based radix-2^2 engine runs forward and inverse transforms of 2,048 or
8,192 points. The engine handles one radix-2^2 butterfly of four points per
clock. Mantissas are 18 bits with one block exponent per transform. The other
units see the result through the client port, in natural order, four
consecutive indices per beat.

The build parameter ``N_MAX`` is the 8K size (8,192). The 2K mode is always
``N_MAX/4``. The formal proofs build the engine at 64 and 128 points.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_cap_valid``, ``i_cap_sample``
     - in
     - One window sample (``cplx12_t``) per asserted cycle
   * - ``i_cap_start``
     - in
     - Asserted with the first sample of a window
   * - ``i_cap_half``
     - in
     - Half granted for the window, sampled with ``i_cap_start``
   * - ``i_cap_abort``
     - in
     - Ends the capture in progress. A sample or start in the same cycle is ignored
   * - ``o_cap_done``
     - out
     - One-cycle pulse in the cycle after the last sample of the window
   * - ``i_start``
     - in
     - One-cycle job start, only while ``o_busy`` is low
   * - ``i_inverse``, ``i_mode``
     - in
     - Direction and size of the job
   * - ``i_src_sample``, ``i_src_half``, ``i_src_set``
     - in
     - First pass reads sample-buffer half ``i_src_half`` (1) or transform set ``i_src_set`` (0)
   * - ``o_busy``, ``o_done``
     - out
     - Busy from the cycle after ``i_start`` through the one-cycle ``o_done``
   * - ``o_exp``
     - out
     - Signed block exponent of the result (value = mantissa * 2^exp), valid from ``o_done``
   * - ``o_result_set``
     - out
     - Set holding the result, valid from ``o_done``
   * - ``i_tm_req``, ``o_tm_rsp``
     - in/out
     - Client port (``tm_req_t``, ``tm_rsp_t``), used only while ``o_busy`` is low

``i_mode`` has two more uses besides the job. It is sampled with
``i_cap_start`` to set the window length (2,048 or 8,192 samples), and it
selects the index mapping of the client port. The sequencer must therefore
keep ``i_mode`` at the mode of the data it moves through the client port, and
must capture at most one size at a time.

Job parameters must stay stable from ``i_start`` to ``o_done``. The first pass
always writes the set other than ``i_src_set``, and the passes then alternate,
so an 8K job (seven passes) leaves its result in ``!i_src_set`` and a 2K job
(six passes) leaves it in ``i_src_set``. ``o_result_set`` reports it either way.

Capture
-------

A window's sample ``t`` (0 to N-1) is written to bank ``t[L-1:L-2]`` of the
half, at bank address ``t[L-3:0]``, where L is log2 of the size. The first pass
then reads its four points ``j``, ``j+N/4``, ``j+N/2`` and ``j+3N/4`` from the
four banks of one half in one cycle. Capture and transform use separate halves,
so a window can be captured while the other half is transformed. An assertion
checks that capture never writes the half that a transform in progress reads.
A new ``i_cap_start`` during a capture restarts the window.
Exactly N samples are written from the start. The resampler can give two
samples in consecutive cycles, so a sample can arrive in the cycle of
``o_cap_done``. It belongs to no window and is not written, and a testbench
that collects a window must end it at the last write, not at ``o_cap_done``.

Each half also records the peak magnitude of its window (see below), which sets
the first pass's shift. Reset clears these peaks and leaves the RAM contents
alone, so a window captured before a reset must be captured again before it is
transformed.

Arithmetic
----------

This section is the exact definition that the reference model follows.

Passes
~~~~~~

A transform of ``N = 2^L`` points has ``floor(L/2)`` radix-4 passes and, for
odd L, one radix-2 pass last. Both shipped sizes have odd L, so 8K runs six
radix-4 passes and one radix-2 pass, and 2K runs five and one.

Radix-4 pass ``p`` (from 0) works on sub-blocks of length ``N/4^p``. With
``h = L - 2 - 2p``, butterfly ``c`` (0 to N/4 - 1) takes the four points whose
index has base-4 digit ``m`` (0 to 3) inserted at bit ``h`` into ``c``:
``n_m = ((c >> h) << (h + 2)) | (m << h) | (c mod 2^h)``. Its position in the
sub-block is ``q = c mod 2^h``. The radix-2 pass pairs ``n`` with ``n + 1``
and handles two pairs per cycle, ``{n, n+1}`` and ``{n+4, n+5}``, where ``n``
has bits 0 and 2 clear. Every pass writes its outputs to the positions it read
(decimation in frequency, in place), so after the last pass position ``n``
holds bin ``k`` with the base-4 digits of ``k`` reversed. For L = 13 the
position bits are ``n[12:11] = k[1:0]``, ``n[10:9] = k[3:2]`` and so on down to
``n[2:1] = k[11:10]``, and ``n[0] = k[12]``.

Input shift
~~~~~~~~~~~

Before each pass the mantissas are shifted by ``s``. Let ``P`` be the peak of
the data the pass reads, the largest of ``|re|`` and ``|im|`` over all points,
where a negative value ``v`` counts as ``-v - 1`` (ones' complement, which the
hardware gets by inverting bits). With ``B`` the bit length of ``P`` (0 for
P = 0),

* a radix-4 pass uses ``s = B - 14`` and the radix-2 pass uses ``s = B - 15``,
* every pass but the first clamps ``s`` at 0 from below.

The first pass therefore shifts left when the data is small, for example by 3
for full-scale 12-bit samples. A positive shift rounds half up,
``a = (v + 2^(s-1)) >>> s``, and a shift of 0 or less is ``a = v << -s``. The
rule keeps ``|a|`` within 2^14 for a radix-4 pass and 2^15 for the radix-2
pass, so no later step can overflow 18 bits, and nothing saturates anywhere in
the engine. An assertion checks this headroom in simulation.

The peak that a pass uses comes from:

* the sample-buffer half, for the first pass of a job that reads samples,
* the peak of everything the previous pass wrote, for every later pass,
* the transform set's client peak, for the first pass of a job that reads a set.

The client peak of a set restarts at the first client write after the engine
last wrote that set and then takes the maximum over later client writes. A
client that prepares a set for a transform must write every group of it
(guard bins as zero), because entries left over from the previous transform
are not in the peak. A simulation assertion checks that every group was
written. When a job reads a set that a transform wrote and no client touched,
such as the IFFT of a fresh FFT result, the peak is that of the last pass
output.

Butterfly
~~~~~~~~~

A radix-4 pass forms, from the shifted points ``a0`` to ``a3`` (all sums in
exact integer arithmetic),

.. code-block:: text

   b0 = a0 + a2        b1 = a1 + a3
   b2 = a0 - a2        b3 = -j (a1 - a3)
   y0 = b0 + b1        y1 = b2 + b3
   y2 = b0 - b1        y3 = b2 - b3

and writes ``z_k = y_k * W(k q 2^(LMAX - h - 2))`` to position ``n_k``, where
``LMAX = log2(N_MAX)`` and ``W(m)`` is the twiddle of index ``m`` in the
``N_MAX``-point table. The product for k = 0 is ``y0`` itself. For k = 1 to 3,

.. code-block:: text

   re(z) = (re(y) re(W) - im(y) im(W) + 2^15) >>> 16
   im(z) = (re(y) im(W) + im(y) re(W) + 2^15) >>> 16

The radix-2 pass forms ``a0 + a1``, ``a0 - a1``, ``a2 + a3`` and ``a2 - a3``
with no twiddle and no rounding after the input shift.

Twiddles
~~~~~~~~

``W(m)`` approximates ``exp(-j 2 pi m / N_MAX)`` with real and imaginary parts
scaled by 2^16 (so 1.0 reads 65,536). The generated table
``vb_fft_twiddle_rom`` holds, for ``m = 0 .. N_MAX/8``,
``C[m] = floor(65536 cos(2 pi m / N_MAX) + 0.5)`` and
``S[m] = floor(65536 sin(2 pi m / N_MAX) + 0.5)``, written by
``scripts/gen_twiddle.py``. An index is split into quadrant
``Q = m[LMAX-1:LMAX-2]`` and residue ``r = m mod N_MAX/4``. For
``r <= N_MAX/8`` we take ``c = C[r]`` and ``s = S[r]``, otherwise ``c = S[N_MAX/4 - r]``
and ``s = C[N_MAX/4 - r]``. Then

.. list-table::
   :header-rows: 1

   * - Q
     - re(W)
     - im(W)
   * - 0
     - c
     - -s
   * - 1
     - -s
     - -c
   * - 2
     - -c
     - s
   * - 3
     - s
     - c

The hardware forms each 18 x 18 product as two 18 x 9 partial products, split
at bit 9 of the twiddle, and adds them in the next stage. This is exact and
does not change the result.

Inverse and exponent
~~~~~~~~~~~~~~~~~~~~

The inverse transform swaps the real and imaginary parts of every point as the
first pass reads it and as the last pass writes it, and otherwise runs exactly
the forward transform. This gives ``x[n] = sum_k X[k] exp(+j 2 pi n k / N)``
without a 1/N factor.

The exponent is the sum of the input shifts of all passes, with input data
taken as integers (exponent 0). When a job reads a set that holds an earlier
result, the client adds the earlier exponent itself. For example, a full-scale
64-QAM window of 12-bit samples gives shifts -3, 3, 1, 1, 1, 1, 0 and an
exponent of 4 at 8K. The exponent stays within -14 to +20, inside the 6-bit
``o_exp``.

Transform memory and client port
--------------------------------

The transform memory has two sets of four banks, 2,048 words of 36 bits each,
one ``vb_ram_sp`` per bank. A pass reads one set and writes the other, so no
single-port bank is read and written in one cycle. Position ``n`` is stored in
bank ``D(n) mod 4`` at bank address ``n[LMAX-3:0]``. ``D(n)`` is the digit sum
of ``n``, counting the bit that the radix-2 pass changes (bit 0 when L is odd)
as a digit of its own and the base-4 digits above it, for L = 13 the sum
``n[0] + n[2:1] + n[4:3] + ... + n[12:11]``. The bank address drops the top
digit, which changes the bank in every case, so bank and address together name
one position.

The mapping keeps every beat in four different banks:

* the four points of a radix-4 butterfly differ in exactly one base-4 digit,
* the radix-2 pass points ``n, n+1, n+4, n+5`` add 0, 1, 2 and 3 to the sum,
* four consecutive natural indices differ in the top position digit,
* the first pass reading natural order from a set reads positions that differ in bits 0 and 2 (for odd L), which again add 0, 1, 2 and 3.

The client port maps group ``g`` of the current ``i_mode`` to natural indices
``4g`` to ``4g+3`` and those to their digit-reversed positions, so clients
always see natural order (time order after an IFFT, bin order after an FFT).
Lane ``i`` of ``wdata`` and ``rdata`` is index ``4g+i``. In 2K mode only
groups 0 to 511 exist, and the upper group bits are ignored. A read returns
``o_tm_rsp.valid`` and the data exactly ``TM_RD_LAT`` (3) cycles after the
request. A write takes effect in time for a read issued in the next cycle.
The client port must be quiet while a transform runs, which an assertion
checks.

Timing
------

Every pass issues one butterfly per cycle. The read takes four cycles from the
issue to the butterfly input, and the butterfly six more (shift, two radix-2
stages, partial products, product sum, rounding sum). After the last issue of a
pass the engine waits 13 cycles, until the last write and its peak have
landed, and then spends one cycle computing the next shift.

.. list-table::
   :header-rows: 1

   * - Size
     - Cycles from ``i_start`` to ``o_done`` inclusive
     - Measured by
   * - 8K
     - 14,436 (7 passes of 1 + 2,048 + 13, plus start and done)
     - ``make test-fft``
   * - 2K
     - 3,158 (6 passes of 1 + 512 + 13, plus start and done)
     - ``make test-fft``

Accuracy
--------

The specification asks for an SQNR of at least 65 dB on the 8K forward
transform of full-scale random QAM against NumPy. The run below uses 64-QAM
with 12-bit components of amplitude 2,047 through the sample buffer for the
forward transforms, and 64-QAM with 18-bit components of amplitude 131,071
through the client port for the inverse. The SQNR is the reference energy over
the error energy against NumPy in double precision, seed 1.

.. list-table::
   :header-rows: 1

   * - Transform
     - Worst SQNR
     - Transforms
     - Measured by
   * - 8K forward
     - 68.91 dB
     - 3
     - ``make sqnr``
   * - 8K inverse
     - 68.68 dB
     - 2
     - ``make sqnr``
   * - 2K forward
     - 70.19 dB
     - 2
     - ``make sqnr``
   * - 2K inverse
     - 70.11 dB
     - 2
     - ``make sqnr``

Most of the error comes from the headroom rule. It reserves 4 sqrt(2) of
growth per radix-4 pass, while random data grows by about 2 in RMS, so the
mantissas use about two bits less than they could.

Verification
------------

The unit testbench (``make test-fft``) runs thirteen transforms: random,
small-signal and uniform windows, an impulse, full-scale DC, a single bin, an
alternating full-scale pattern at the most negative 18-bit value, and an
all-zero set, in both sizes and both directions, from the sample buffer and
from client-written sets. Two jobs read the result of the job before them,
started in the cycle after its ``o_done``. Two windows are captured while the
other half is being transformed, one job is hit by a reset in mid-transform
before it runs normally, a capture is aborted, and the client port is checked
by writing every group of both sets in shuffled order and reading them back,
in both sizes, with the response latency checked on every read. Its
``check.py`` compares every output with NumPy in double precision. The bound
on the error norm is worked out from the arithmetic: every rounding of half an
LSB and every twiddle error of half of 2^-16 per component passes through the
remaining sub-transforms, whose norm is the square root of their length. The
outputs are also compared bit for bit with a NumPy fixed-point model written
from this document (``dv/unit/fft/fft_model.py``). That model was written
together with the design and is not independent of it. It pins down the
definition above and does not replace the reference model.

``formal/fft_banks`` proves with SymbiYosys (abc pdr, unbounded) at 64 and
128 points that the pass sequencer never puts two points of a read or write
beat in one bank, that a pass never reads and writes one set, that all
positions stay in range, that the client mapping never puts two lanes in one
bank, and that bank and address name a unique position. The 128-point build
has the radix-2 pass that the 64-point build lacks. The same bank properties
run as concurrent assertions in ``vb_fft_tmem`` during simulation.
