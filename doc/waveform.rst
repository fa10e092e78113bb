Waveform
========

Iwaki-OFDM receives up to four carriers of one CP-OFDM waveform. Every carrier
is defined at complex baseband and placed on the real IF stream by its center
frequency. All figures below are exact, and the reference model, the
testbench and the RTL use them as written here.

Numerology
----------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Sample rate per carrier
     - 19.2 Msps complex
   * - Transform size N
     - 1,024
   * - Subcarrier spacing
     - 18.75 kHz
   * - Cyclic prefix
     - 128 samples (1/8 of N)
   * - Symbol length
     - 1,152 samples, 60 µs
   * - Active subcarriers
     - 768, FFT bins k = -384 .. +384 without k = 0
   * - Carrier half-bandwidth with offset margin
     - 7.2 MHz plus four subcarrier spacings, 7.275 MHz

Subcarriers are indexed by v = k + 384, so v runs from 0 to 768 and v = 384 is
the null DC bin. The FFT bin of subcarrier v is (v - 384) mod 1,024.

A symbol is generated from its subcarrier values X(v) as

.. math::

   x[n] = \frac{1}{\sqrt{768}} \sum_{v \ne 384} X(v)\, e^{j 2 \pi (v - 384) n / 1024},
   \qquad n = -128 .. 1023

so that unit-power subcarrier values give unit mean sample power. The first 128
samples (n < 0) are the cyclic prefix.

Frame
-----

A frame is the synchronization symbol S, the reference symbol R and then N_D
data symbols D_0 .. D_(N_D - 1). N_D is set per carrier and must be a multiple
of 4 from 4 to 252. Frames follow each other without gaps.

Pilot sign sequence
-------------------

The sign sequence p(i) is a PRBS. With w_0 .. w_10 all one and
w_i = w_(i-9) xor w_(i-11) for i >= 11, p(i) = w_(i+11). The sequence starts
0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 0.

Synchronization symbol S
------------------------

S is QPSK on the even subcarriers, so its two halves in time are identical.

.. math::

   X_S(v) = (1 - 2 p(v)) + j (1 - 2 p(v + 1)) \quad \text{for even } v \ne 384,
   \qquad X_S(v) = 0 \text{ otherwise}

Reference symbol R
------------------

R is a Zadoff-Chu sequence of root u = 77 and length 769 on the active
subcarriers.

.. math::

   X_R(v) = Z(v) = e^{-j \pi u v (v + 1) / 769} \quad \text{for } v \ne 384

A shift of s subcarriers multiplies Z by a linear phase of u s / 769 turns per
subcarrier, which looks like a time shift of that fraction of the symbol. For
root 77, differences of 2, 4, 6 and 8 subcarriers look like shifts of 0.200,
0.401, 0.601 and 0.801 of the symbol, so a coherent sum over five adjacent
subcarriers cancels every wrong candidate of the integer offset search.
Root 128 was rejected because a difference of 6 subcarriers then looks like a
shift of 1.3 samples and two candidates tie.

Data symbols
------------

Data symbol m (m = 0 .. N_D - 1) carries:

- scattered pilots at the subcarriers with v mod 12 = 1 + 3 (m mod 4),
  64 per symbol, which over four symbols fill the grid v = 1, 4, 7 .. 766,
- 16 continual pilots at v = 9, 81, 129, 177, 228, 276, 324, 363, 405, 444,
  492, 540, 591, 639, 687 and 759, which lie off the grid and symmetric about
  DC,
- data on every other active subcarrier.

A pilot at v has the value (4/3)(1 - 2 p(v)) in every symbol. Data values are
any QAM constellation normalized to unit mean power.

Placement on the IF stream
--------------------------

A carrier with baseband signal s(t) and center frequency f_c is received as
the real signal Re{s(t) e^(j 2 pi f_c t)}, sampled at 307.2 Msps by a 12-bit
two's complement ADC. s(t) is the band-limited interpolation of the carrier's
19.2 Msps samples, so a carrier occupies at most 9.6 MHz either side of its
frequency. The specified operating range is:

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
   * - Center frequency f_c
     - any value for which a stage plan exists (see the front end)
   * - Spacing of two carriers' centers
     - 19.2 MHz or more
   * - Carrier frequency offset
     - -4 to +4 subcarrier spacings (±75 kHz)
   * - Sampling clock offset
     - -50 to +50 ppm
   * - Composite RMS level at the ADC
     - -24 to -12 dBFS

A level in dBFS is the RMS of the real IF signal relative to that of a
full-scale sine, so a sine of amplitude 2,048 LSB is 0 dBFS.
