Equalizer and output
====================

iw_eq equalizes every resource element (RE) that iw_chest delivers with a
one-tap MMSE, computes its reliability, and holds the admitted symbols in a
buffer of 2,048 REs that drains through the AXI4-Stream master. It accepts one
RE per clock with no back-pressure, and the output stall only decides whether
a new symbol finds room.

Equalizer
---------

For an RE with received value y, channel estimate h and the noise variance
sigma^2 that it carries (re_t.noise_var), all as integers of the stream
formats, the equalizer forms

.. math::

   P = h_r^2 + h_i^2, \qquad D = P + \sigma^2, \qquad
   N = y\, h^* = (y_r h_r + y_i h_i) + j (y_i h_r - y_r h_i)

and outputs I and Q as 512 N / D, rounded to 12 bits and saturated to
-2,048 .. 2,047. Before saturation, each output part is within one LSB of
512 Re{N} / D and 512 Im{N} / D. When D is zero the output is zero.

The quotient is formed without a divider. D is normalized by its leading-zero
count to a mantissa M in [1, 2) with 17 fraction bits, and N is shifted by the
same count. A 64-entry seed table indexed by the six bits below the leading
one of M gives a first reciprocal estimate, which two Newton-Raphson steps
r' = r (2 - M r) refine. The seed of entry i is 2^17 / (1 + (i + 0.5) / 64),
rounded, and is generated into rtl/eq/iw_eq_recip_pkg.sv by
scripts/gen_recip.py. The shifted numerator, cut to 18 significant bits, is
then multiplied by the reciprocal. Each pipeline step holds at most one
multiplier of about 18 by 18 bits, one adder or one shifter, and the equalizer
has a latency of 14 clocks from re_i to the buffer write.

Reliability
-----------

The reliability is an 8-bit approximation of 64 + 8 log2(P / sigma^2), that is
64 at an SNR of 0 dB and one step per 0.38 dB. It uses a piecewise-linear
logarithm of a positive integer x:

.. math::

   e = \lfloor \log_2 x \rfloor, \qquad
   m = \lfloor 8 x / 2^e \rfloor - 8, \qquad
   L(x) = 8 e + m

so that m holds the three bits below the leading one of x (zero-padded when x
is below 8). The reliability is then:

- 0 when P is zero, which means that the RE carries no information,
- 255 when P is not zero and sigma^2 is zero,
- otherwise 64 + L(P) - L(sigma^2), limited to 1 .. 255.

The reliability never falls when P grows or sigma^2 shrinks. It differs from
64 + 8 log2(P / sigma^2) by less than two steps inside the range.

Output buffer
-------------

The buffer is a one-port RAM of 1,024 words, two REs per word, each RE holding
I, Q and the reliability. Writes take priority over reads, and since at most
one RE arrives per clock a write is needed at most every second clock, so the
read side can still fetch one word every second clock. Words are read ahead
into a four-entry output register, which drives the AXI4-Stream port and can
deliver one RE per clock. The carrier, frame, data symbol index and gap flag
of each admitted symbol are held in a four-entry descriptor queue. The
subcarrier index v is counted at the read side (0 .. 767, skipping 384), and
the pilot flag is derived from v and the data symbol index m as the waveform
places the pilots: v mod 12 = 1 + 3 (m mod 4), or v one of the 16 continual
pilot positions. Assertions check that the pilot flag and v of every input RE
agree with this, and that every job is 768 REs long with tag.last on the
last.

Admission
---------

A data symbol is admitted or refused at its first RE (tag.first), in the clock
in which that RE is at the input, and the decision holds for all 768 REs of
the job.

.. list-table::
   :header-rows: 1

   * - Condition at the first RE
     - Decision
     - Event
   * - tag.epoch differs from epoch_i of the carrier
     - discarded
     - none
   * - epoch current and at most 1,280 REs reserved
     - admitted, 768 REs reserved
     - admit_o
   * - epoch current and more than 1,280 REs reserved
     - refused, discarded
     - drop_o

The reserved count rises by 768 at each admission and falls by two whenever a
word is read from the buffer into the output register, so it counts REs that
are in the equalizer pipeline or in the buffer, and the output register holds
at most four more. An admitted symbol is delivered whole even if its carrier
restarts while it streams, and a discarded one leaves no trace in the buffer.
A decision for one carrier never changes the symbols of another.

admit_o and drop_o pulse in the clock in which the first RE is at the input.
delivered_o pulses in the clock of the transfer that carries tlast, on the bit
of that symbol's carrier.

Gap flag
--------

Each carrier has a gap flag that is set when one of its symbols is refused for
lack of space, and when gap_set_i of the carrier is high. The next symbol
admitted for the carrier takes the flag into its descriptor, and the flag is
cleared. A gap_set_i in the clock of an admission of the same carrier is taken
by the admitted symbol. The gap bit of tuser is set on every transfer of a
symbol that took the flag, and of a symbol whose first RE has re_t.stale set.
The stale bit leaves the carrier's flag unchanged. Symbols of a stale epoch
that are discarded do not set the flag, because iw_csr accounts for them.

Output stream
-------------

Symbols leave in the order of admission, each as 768 transfers in increasing
v with tlast on the last, so symbols of different carriers never interleave.
tdata and tuser are laid out as the interface section gives them. The output
register does not change while m_axis_tvalid_o is high and m_axis_tready_i is
low.

Stalls with m_axis_tready_i low for at most 256 clocks in any 1,024
consecutive clocks refuse no symbol, because the port then drains 0.75 RE per
clock on average, and four carriers deliver at most 4 x 768 REs in 4,608
clocks (0.67 RE per clock). Longer stalls fill the buffer, and symbols are
then refused whole, counted through drop_o and flagged through the gap flag.

Verification
------------

``make test-eq`` runs one testbench with three parts. The reciprocal is driven
with every mantissa, the MMSE pipeline with 20,494 vectors that cover the full
input range and its extremes, and the whole unit with four carriers whose jobs
stream at one RE per clock. A Python check compares the outputs with numpy and
with the reliability definition above. The unit part runs these phases:

.. list-table::
   :header-rows: 1

   * - Phase
     - Output stall
     - Purpose
   * - spec-aligned, spec-spread
     - 256 clocks in every 1,024
     - four carriers with aligned and with spread symbol boundaries, no
       symbol may be refused
   * - full-rate
     - none
     - output rate with tready high
   * - gap-at-admission
     - none
     - gap_set_i in the clock of each first RE, alternately of the admitted
       carrier and of the next one
   * - random
     - tready low with probability 0.2, idle clocks between REs
     - gap_set_i pulses, gap flags
   * - long-stall
     - 9,000 clocks
     - whole-symbol refusals, gap flags
   * - retune-0, retune-400, retune-767
     - 256 clocks in every 1,024
     - epoch of carrier 1 changed at the first, the 401st and the last RE of
       its job, with the other three carriers running

Each refusal must happen with more than 1,280 REs held (admitted and not yet
transferred), and each admission with at most 1,286 held, which allows for
the output register. After every phase the buffer is drained and its
reservation must be zero.

.. list-table:: Results with seed 1
   :header-rows: 1

   * - Figure
     - Value
   * - reciprocal error, all 131,072 mantissas
     - at most 1.98 LSB of 2^-17 (relative 1.7e-5)
   * - MMSE output error before saturation
     - at most 0.52 LSB
   * - reliability, RTL against the definition
     - no mismatch
   * - reliability against 64 + 8 log2(P / sigma^2)
     - within 1.67 steps
   * - buffer peak under the specified stalls, aligned boundaries
     - 1,482 REs, no refusal
   * - output rate with tready high
     - 0.998 RE per clock
   * - refusals under 9,000-clock stalls
     - 20 symbols, all whole, gap flags as specified
