Shared transform (iw_fft)
=========================

iw_fft transforms the symbols of all four carriers in one 1,024-point
pipeline. Each carrier writes its framed samples into one of its own two
symbol buffers. A scheduler hands completed symbols to the transform in the
order in which they completed, and a reorder buffer turns the bit-reversed
transform output into the bin stream of doc/streams.rst, with the carrier's
bin shift applied.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Function
   * - clk_i
     - in
     - logic
     - 76.8 MHz clock
   * - rst_ni
     - in
     - logic
     - asynchronous reset, active low
   * - sym_i
     - in
     - sym_sample_t
     - framed time-domain samples, carrier c in slot c
   * - bin_shift_i
     - in
     - bin_shift_t [4]
     - bin shift q of each carrier
   * - restart_i
     - in
     - logic [4]
     - one-clock restart pulse of each carrier
   * - epoch_i
     - in
     - epoch_t [4]
     - current epoch of each carrier
   * - bin_o
     - out
     - bin_t
     - reordered bins, 777 per symbol
   * - drop_o
     - out
     - logic [4]
     - one-clock pulse, a completed symbol was dropped
   * - drop_data_o
     - out
     - logic [4]
     - with drop_o, when the dropped symbol was a data symbol

Symbol buffers
--------------

Every carrier owns two buffers of 1,024 x 32 bits (eight one-port RAMs in
all). A buffer is in one of four states: free, filling, ready or reading. Only
a filling buffer is written and only a reading buffer is read, so a buffer is
never written and read in the same clock.

A sample of sym_i is accepted when valid is set, tag.epoch equals epoch_i of
tag.carrier in the same clock, and restart_i of that carrier is low in the same
clock and in the next one. Other samples are ignored. The
carrier's samples are counted from the one with tag.first, which is written
at address 0, and each further accepted sample of that carrier is written at
the next address.

* At tag.first the carrier claims a free buffer, the lower-numbered one when
  both are free. A symbol that is still filling when a new tag.first arrives
  is discarded and its buffer is reused for the new symbol.
* The 1,024th sample completes the symbol. If it carries tag.last the buffer
  becomes ready, otherwise the symbol is discarded and the buffer is freed.
  Samples after the 1,024th and before the next tag.first are ignored.
* A tag.last on an earlier sample discards the symbol.
* The symbol's tag is taken from its tag.first sample.

If neither buffer is free at tag.first, the symbol is not stored. When its
1,024th sample arrives with tag.last, the symbol counts as dropped: drop_o of
the carrier pulses for one clock, two clocks after that sample is on sym_i,
and drop_data_o pulses with it when tag.kind of the symbol is D. A discarded
partial symbol raises neither.

Scheduler
---------

Ready buffers are served oldest first. Age is the clock in which the buffer
became ready, and buffers that became ready in the same clock are ordered by
carrier number, lowest first. A buffer becomes ready two clocks after the
1,024th sample is on sym_i.

When the transform input is free, the oldest ready buffer is read from the
next clock on, one sample per clock at addresses 0 to 1,023. In the clock in
which address 1,023 of one buffer is read, the next buffer is chosen, so
symbols enter the transform back to back. The buffer is freed after its last
read. The wait of a symbol is counted from its first ready clock to the clock
in which address 0 is read.

Every carrier delivers one sample per four clocks at most, in its own slot,
and a symbol is at least 1,024 samples long. Two completed symbols of one
carrier are therefore at least 4 x 1,024 clocks apart, and any other carrier
can have at most one symbol ahead of a new one. The wait is then at most
3 x 1,024 clocks, and the buffer is free again at most 4 x 1,024 clocks after
it became ready. At the load of four carriers with 1,151-sample symbol
periods (a slip on every symbol) the carrier's other buffer is always free at
tag.first, so drop_o never pulses.

Restart
-------

restart_i of carrier c frees the carrier's filling and ready buffers and
removes its ready symbols from the scheduler. A buffer of carrier c that is
being read is read to its end, and its symbol leaves the transform with the
epoch it was stored with. The other carriers are not affected.

Transform
---------

The transform is a radix-2 single-delay feedback pipeline with decimation in
frequency, fed in natural order, one sample per clock. Stage s (s = 0 to 9)
holds a feedback delay of L = 512 / 2^s samples. The odd stages also apply
the trivial factor -j in the radix-2^2 manner, so general complex multipliers
follow only stages 1, 3, 5 and 7. The pipeline never stalls. It runs every
clock, and a valid and a first flag travel with the data, also through the
feedback delays. On idle clocks a butterfly writes zeros into its delay, so
that every delay holds known words when the first symbol after reset arrives.
The valid and first flags read from a RAM delay are held low until every word
of that delay has been written once after reset, so no flag is taken from a
word that was never written.
The delays of 512, 256, 128 and 64 samples are two-port RAMs,
the shorter ones are registers. The read word of a RAM delay is registered
before the butterfly because the macro read takes about half a clock. To keep
the delay at exactly L, the RAM is read two addresses ahead of the write
address, which needs L of at least 3.

The arithmetic is defined on the array x[0..1023] of one symbol. The
hardware processes the same flow graph, and its output in clock order is
x[0], x[1], ..., x[1023] after the last stage.

Internal values are 18-bit signed two's complement with two fraction bits, so
x = 4 d for an input sample d (real and imaginary part alike). Stage s, with
L = 512 / 2^s, takes every block of 2L elements starting at a multiple of 2L,
and for i = 0 to L - 1 forms from a = x[base + i] and b = x[base + i + L]:

* for odd s, b is replaced by -j b (re' = im, im' = -re) when
  (base + i) mod 4L is 2L or more,
* the exact 19-bit sum a + b and difference a - b,
* x[base + i] = f(a + b) and x[base + i + L] = f(a - b).

For even s, f(u) = sat18(floor((u + 1) / 2)) per part. Only a difference
of 2^17 - 1 and -2^17 reaches the limit, where 2^17 becomes 2^17 - 1. For
odd s, f(u) = sat18(u).

After stages 1, 3, 5 and 7 every element x[p] is multiplied by the twiddle
W(p) of that stage, with M = 4L and L the stage's delay:

* n3 = p mod L, k2 = floor(p / L) mod 2, k1 = floor(p / 2L) mod 2,
* e = n3 (k1 + 2 k2),
* W = wr + j wi with wr = floor(16384 cos(2 pi e / M) + 0.5) and
  wi = floor(-16384 sin(2 pi e / M) + 0.5),
* re = sat18(floor((xr wr - xi wi + 8192) / 16384)),
* im = sat18(floor((xr wi + xi wr + 8192) / 16384)).

Twiddles are 16-bit signed with 14 fraction bits, so 1.0 is 16384 and is
exact. The tables are generated by scripts/gen_twiddles.py into
rtl/fft/iw_fft_twiddle_pkg.sv, one table of M entries per multiplier, indexed
by p mod M.

After stage 9 each element is rounded to the 16-bit output,
y = sat16(floor((x + 2) / 4)) per part, and y at array position p is
transform bin bitrev10(p). Saturation limits a w-bit result to -2^(w-1) and
2^(w-1) - 1.

Scaling
-------

The five even stages halve their outputs, so the bins are the DFT of the input
samples scaled by 2^-5. No other stage shifts. For a complex tone of
amplitude A the bin reaches 32 A, so tones up to A = 1,023 are transformed
without saturation, and every intermediate value is then at most the final
one. The noise-like OFDM signal keeps its RMS value through the transform.

.. list-table::
   :header-rows: 1

   * - Point
     - Width
     - Rounding
     - Saturation
   * - input to stage 0
     - 18 bit, 2 fraction bits
     - none (shift left by 2)
     - none
   * - even stage outputs
     - 18 bit
     - halve, round half up
     - 18 bit
   * - odd stage outputs
     - 18 bit
     - none
     - 18 bit
   * - multipliers after stages 1, 3, 5, 7
     - 18 x 16 bit, 14-bit shift
     - round half up
     - 18 bit
   * - output
     - 16 bit
     - 2-bit shift, round half up
     - 16 bit

Reorder buffer and bin shift
----------------------------

The reorder buffer holds two banks of 1,024 bins (two-port RAMs). Symbols
alternate between the banks. Element p of the transform output is written at
address bitrev10(p), so the bank holds the bins in natural order. The clock
after element 1,023 is written, the bank is read for v = -4 to 772, one
address per clock, at

   bin = (v - 384 + q) mod 1,024

where q is bin_shift_i of the symbol's carrier in the clock in which element
1,023 is written, which is the clock before v = -4 is read. A bin appears on
bin_o two clocks after its address is read, so bin_o shows v = -4 three clocks
after q is sampled.

bin_o carries valid, v, the bin value and the symbol's tag with
tag.bin_shift = q, tag.first set at v = -4 and tag.last set at v = 772. The
777 bins of a symbol leave on consecutive clocks. Symbols enter the transform
at least 1,024 clocks apart, so they leave at least 247 clocks apart, and the
read of one bank always ends before the next symbol but one is written into
it.

Latency
-------

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Clocks
   * - tag.last of a symbol on sym_i
     - buffer ready
     - 2
   * - buffer ready, transform idle
     - address 0 of the buffer read
     - 1
   * - address 0 of the buffer read
     - v = -4 on bin_o
     - 2,088
   * - bin_shift_i sampled
     - v = -4 on bin_o
     - 3

With an idle transform the first bin of a symbol therefore leaves 2,091 clocks
after its last sample arrived.

Assertions and proofs
---------------------

The RTL asserts that no buffer is written and read in the same clock, that
a buffer is claimed only by its own carrier, that the scheduler never starts
a buffer that is not ready, that the pipeline tag queue never overflows or
underflows, and that a reorder bank is never written while it is read.

The scheduler and buffer control (iw_fft_sched) take the transform length as
a parameter and are proved with SymbiYosys for four carriers. The input rules
of the proof are:

* reset is asserted in the first clock only,
* a valid sample of carrier c comes only in slot c of a free-running
  four-slot counter,
* the samples of a symbol fill consecutive slots of its carrier, with
  tag.first on the first and tag.last on the N-th, unless a restart cuts the
  symbol,
* two tag.first of one carrier are at least 4 (N + 1) clocks apart,
* epoch_i of a carrier changes only with its restart_i, restarts can come in
  any clock, and samples of another epoch can come in any slot.

Under these rules the following properties are checked:

* every symbol that becomes ready is read exactly once, unless its carrier is
  restarted before it is read, and each carrier's symbols are read in the
  order in which they became ready,
* a symbol's read starts at most 3 N clocks after it became ready,
* no symbol is dropped,
* no buffer is written by a sample of another carrier, and the tag of the
  buffer being read names the carrier that owns the buffer,
* no buffer is written and read in the same clock, and only a ready buffer is
  started.

.. list-table::
   :header-rows: 1

   * - Run
     - Transform length N
     - Method
     - Depth
   * - formal-fft-sched-bmc2
     - 2
     - bounded model check from reset
     - 32 clocks
   * - formal-fft-sched-bmc4
     - 4
     - bounded model check from reset
     - 28 clocks
   * - formal-fft-sched-cover2
     - 2
     - cover, a transform of every carrier starts
     - 24 clocks

At N = 2 the 32 clocks cover three and a half symbol periods, three symbols
of every carrier. At N = 4 the 28 clocks cover one and a half symbol
periods. No unbounded proof is claimed.

The same properties are asserted in the Verilator testbench of iw_fft_sched
(N = 16, 400,000 clocks of random traffic with restarts and stale samples)
and, for the buffer properties, in every run of iw_fft.

Tests
-----

The unit testbench (dv/fft) drives iw_fft from stimulus written by a Python
script and checks the bin log against numpy.fft (scaled by 2^-5) and against
the bit-exact transform model. The error figure is the error power over the
777 output bins relative to the symbol's whole spectrum, for symbols within
the scaling limit. The scheduler test runs four carriers, first with their
boundaries on consecutive clocks and then with random slips (1,151 to 1,153
samples), for 64 symbols each.

.. list-table::
   :header-rows: 1

   * - Target
     - Content
     - Result (seed 1)
   * - test-fft-transform
     - tones on 23 bins across the whole range, OFDM, full-scale noise and
       full-scale tones, bin shifts 0, 3, -16 and 15
     - -71.2 dB against numpy.fft, worst symbol -69.6 dB
   * - test-fft-sched
     - 256 symbols on four carriers
     - all delivered once and in order, worst wait 3,070 clocks
   * - test-fft-shift
     - bin shift changed one clock before, at and after the latch
     - q and bins as latched
   * - test-fft-restart
     - restarts mid-symbol, with stale samples, and with a symbol queued
     - partial and queued symbols discarded, others delivered
   * - test-fft-drop
     - one carrier at one sample per clock behind three queued symbols
     - 3 symbols dropped with drop_o and drop_data_o
   * - test-fft-sched-props
     - iw_fft_sched at N = 16 with the proof properties as assertions
     - 18,066 symbols, no assertion fails
