iw_ddc: fine NCO, complex halfbands and carrier multiplexing
============================================================

iw_ddc takes the four 76.8 Msps real streams of the stage-2 decimators and
turns each into a 19.2 Msps complex baseband stream. Per carrier, a CORDIC
rotates every real input sample by the negated phase of a 32-bit NCO, which
mixes the carrier's residual frequency to DC, and conjugates the result when
the stage plan reports an odd number of spectral inversions. A 15-tap FIR
halfband (HB1) decimates to 38.4 Msps. A 43-tap FIR halfband (HB2), shared in
time by the four carriers, decimates to 19.2 Msps and delivers the four-slot
multiplexed stream, one complex sample per clock.

Both halfbands are linear-phase FIR filters, so the unit adds a constant
group delay and no phase distortion across the carrier band. All arithmetic
is on integers and the output is specified bit-exactly below.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - clk_i
     - in
     - logic
     - 76.8 MHz clock
   * - rst_ni
     - in
     - logic
     - asynchronous reset, active low (synchronized release)
   * - valid_i[c]
     - in
     - logic
     - carrier c input sample valid, one sample per clock while running
   * - data_i[c]
     - in
     - logic [15:0], signed
     - carrier c real sample, 8 x the ADC value at unity gain
   * - plan_i[c]
     - in
     - fe_plan_t
     - ok, invert and nco_word of carrier c (stage fields are not used)
   * - restart_i[c]
     - in
     - logic
     - one-clock restart of carrier c
   * - sample_o
     - out
     - mux_sample_t
     - multiplexed output, carrier c in slot c, from registers, with the
       data gated to zero by valid

Notation
--------

Cycle t counts clock cycles from the release of reset, so that the first
cycle with rst_ni high is t = 0. For carrier c and cycle n the input of the
datapath is

.. code-block:: text

   run(n) = valid_i[c] and plan_i[c].ok and not restart_i[c]
   x(n)   = data_i[c] if run(n) else 0

The operator ``>>`` is an arithmetic right shift (floor division by a power
of two) and sat_W(v) clips v to the signed W-bit range
[-2^(W-1), 2^(W-1) - 1].

Fine NCO and mixer
------------------

Phase accumulator
~~~~~~~~~~~~~~~~~

Each carrier has a 32-bit phase register p, cleared by reset:

.. code-block:: text

   p(0)   = 0
   p(n+1) = 0                                   if restart_i[c] in cycle n
   p(n+1) = (p(n) + plan_i[c].nco_word) mod 2^32  otherwise

The accumulator advances in every cycle, whether the carrier runs or not.
Sample x(n) is mixed with phase p(n), the register value in the same cycle.

Quadrant and residual angle
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only the upper 24 bits of the phase are used. The angle is rounded to the
nearest quarter turn, and the residual angle z0 lies in [-1/8, 1/8) turn in
units of 2^-24 turn:

.. code-block:: text

   a  = p(n) >> 8                  (0 .. 2^24 - 1)
   u  = (a + 2^21) mod 2^24
   q  = u >> 22                    (0 .. 3)
   z0 = (u mod 2^22) - 2^21

The input is scaled by 2^4 and rotated by -q quarter turns, exactly:

.. list-table::
   :header-rows: 1

   * - q
     - X0
     - Y0
   * - 0
     - 16 x
     - 0
   * - 1
     - 0
     - -16 x
   * - 2
     - -16 x
     - 0
   * - 3
     - 0
     - 16 x

CORDIC
~~~~~~

Eighteen rotation-mode iterations, i = 0 to 17, rotate (X, Y) by -z0:

.. code-block:: text

   d       = +1 if z_i >= 0 else -1
   X_(i+1) = X_i + d (Y_i >> i)
   Y_(i+1) = Y_i - d (X_i >> i)
   z_(i+1) = z_i - d A_i

A_i is atan(2^-i) / (2 pi) x 2^24 rounded to the nearest integer:

.. list-table::
   :header-rows: 1

   * - i
     - A_i
     - i
     - A_i
     - i
     - A_i
   * - 0
     - 2097152
     - 6
     - 41718
     - 12
     - 652
   * - 1
     - 1238021
     - 7
     - 20860
     - 13
     - 326
   * - 2
     - 654136
     - 8
     - 10430
     - 14
     - 163
   * - 3
     - 332050
     - 9
     - 5215
     - 15
     - 81
   * - 4
     - 166669
     - 10
     - 2608
     - 16
     - 41
   * - 5
     - 83416
     - 11
     - 1304
     - 17
     - 20

X and Y are 21-bit signed registers and z is a 24-bit signed value. X and
Y stay below 2^19 K (about 863,400) in magnitude, so none of them can
overflow for any 16-bit input. The mixer output is carried at 22 bits:

.. code-block:: text

   w_re(n) = X_18
   w_im(n) = -Y_18 if plan_i[c].invert in cycle n else Y_18

so that w(n) is approximately K 16 x(n) exp(-j 2 pi a / 2^24), conjugated
when invert is set, with the CORDIC gain K = 1.646760258. The residual angle
error after eighteen iterations is below 2 pi x 20 / 2^24 rad, and the
truncating shifts add a rounding error of a few 2^-4 input LSB, so every spur
of the mixer stays below -100 dBc for a full-scale input.

Halfband decimators
-------------------

Both filters are equiripple halfbands designed with scipy.signal.remez for a
passband of 7.275 MHz, which holds the carrier's 7.2 MHz half-bandwidth and
four subcarrier spacings of offset margin. The stopband starts where a
component would alias into that passband on decimation: 31.125 MHz for HB1
and 11.925 MHz for HB2. Coefficients are written as symmetric integer tap
lists h[k], with every second tap zero apart from the center. The generator
scripts/gen_ddc_tables.py writes them into rtl/ddc/iw_ddc_coef_pkg.sv.

HB1
~~~

HB1 has 15 taps with 16 fraction bits and a DC gain of exactly 2^16:

.. code-block:: text

   h1[0..14] = -150, 0, 1073, 0, -4381, 0, 19842, 32768,
               19842, 0, -4381, 0, 1073, 0, -150

Each component (real and imaginary separately) is filtered and rounded to a
20-bit word with 2 fraction bits relative to the mixer's input scale, so
y1(n) is approximately 4 K x_mixed(n):

.. code-block:: text

   y1(n) = sat_20((sum_(k=0..14) h1[k] w(n-k) + 2^17) >> 18)

HB2
~~~

HB2 has 43 taps with 18 fraction bits. The factor 2/K is folded into its
coefficients, so its DC gain is 318388, which is 2/K x 2^18 within
7 x 10^-5:

.. code-block:: text

   h2[0..42] = 41, 0, -154, 0, 416, 0, -935, 0, 1859, 0, -3393, 0,
               5851, 0, -9804, 0, 16650, 0, -31488, 0, 100557, 159188,
               100557, 0, -31488, 0, 16650, 0, -9804, 0, 5851, 0,
               -3393, 0, 1859, 0, -935, 0, 416, 0, -154, 0, 41

HB2 runs on every second HB1 output:

.. code-block:: text

   y2(n) = sat_16((sum_(j=0..42) h2[j] y1(n - 2j) + 2^19) >> 20)

Accumulators are wide enough that every sum above is exact, and rounding and
saturation take place only where they are written. HB1 cannot saturate for
any input. HB2 saturates only when the filtered carrier exceeds the 16-bit
range.

Design figures
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Filter
     - Input rate
     - Stopband edge
     - Attenuation (quantized)
     - Passband ripple
   * - HB1
     - 76.8 Msps
     - 31.125 MHz
     - 90.2 dB
     - 2 x 10^-5
   * - HB2
     - 38.4 Msps
     - 11.925 MHz
     - 87.1 dB
     - 3 x 10^-5

Gain and scaling
----------------

For a carrier whose IF component at the input is Re{s exp(j 2 pi f t)}, the
input carries 8 s at frequency f. Mixing a real signal loses a factor of two,
which HB2's coefficients restore together with 1/K, so the output is 8 s at
frequency f - f_nco (with f_nco = nco_word / 2^32 x 76.8 MHz), or its
conjugate when invert is set. The mirror of the real input lands at
-(f + f_nco) and is removed by the halfbands wherever it would alias into
|f| <= 7.275 MHz.

Note that the halfbands leave the band between 7.275 and 9.6 MHz at the
output unprotected. When f_nco is below 9.6 MHz or above 28.8 MHz, part of
the carrier's own mirror falls there with little or no attenuation. It lies
off the active subcarriers and guard bins, but unless 2 f_nco is a multiple of
the subcarrier spacing it is not on the subcarrier grid, so its leakage in the
FFT reaches the outermost active subcarriers. The iw_fe planner therefore
accepts only plans with f_nco between 9.6 and 28.8 MHz, so the whole mirror
band lies in the halfband stopbands for every accepted plan. The table gives
the EVM of a noiseless QPSK carrier at -20 dBFS through the bit-exact
front-end and DDC model (``make fe-sweep``), worst over the 133 accepted
centers of the sweep (both ends of every plan run and a 1 MHz grid inside),
and for the same carrier forced to a lowpass plan at f_nco = 8.5 MHz, which
the planner does not accept.

.. list-table::
   :header-rows: 1

   * - Case
     - EVM, all active subcarriers
     - EVM, outer 16 subcarriers
   * - worst accepted center
     - -63.93 dB
     - -63.47 dB
   * - f_nco = 8.5 MHz, not accepted
     - -53.1 dB
     - -48.3 dB

The rounding noise of the unit is 0.19 LSB^2 per complex output sample, of
which 0.17 LSB^2 comes from the 16-bit output format itself. Following the
extended noise figure of the noise-budget reference thesis (section 3.1, An
Extended Notion of Noise Figure), the share of the DDC is therefore set by
the output format, and the internal widths (G = 4 guard bits in the CORDIC, 2
fraction bits between the halfbands) add about 0.03 LSB^2.

Carrier spacing
---------------

Two enabled carriers must have center frequencies at least 19.2 MHz apart.
The carriers share one IF, so a second carrier can appear in the stage-2
stream of the first, and only the halfbands remove it. At 19.2 MHz the
second carrier's band, with its own offset margin (7.275 MHz either side),
begins exactly at the HB2 stopband edge of 11.925 MHz from the first
carrier's NCO frequency. It then reaches the first carrier's active band
only through a stopband, at least 87 dB down. At a closer spacing its inner
edge falls into the HB2 transition band between 7.275 and 11.925 MHz, which
passes to the output band between 7.275 and 9.6 MHz with as little as 0 dB
attenuation (1.2 dB at 16 MHz, 22.9 dB at 18 MHz). Its symbols are not
aligned with the first carrier's transform window, so that energy leaks into
the outermost active subcarriers, as the carrier's own mirror does at an NCO
frequency below 9.6 MHz (Gain and scaling).

Between 19.2 and 38.4 MHz a part of the second carrier lies between 26.475
and 31.125 MHz, where HB1 is still in its transition band. HB1 folds it into
the HB2 transition band, and it lands in the output band between 7.275 and
9.6 MHz, never on an active subcarrier, at least 54.6 dB down through both
filters. The attenuations are computed from the frequency responses of the
quantized coefficients above.

Timing and multiplexing
-----------------------

A free-running two-bit slot counter is cleared by reset, so that
sample_o.carrier = t mod 4 in cycle t. The output in cycle t belongs to
carrier c = t mod 4 and carries

.. code-block:: text

   sample_o.data = y2_c(t - 35)         when sample_o.valid is high
   sample_o.data = 0                    when sample_o.valid is low

The latency is 35 cycles from data_i to sample_o. Because of it, carrier c
is decimated on the input cycles n with n mod 4 = (c + 1) mod 4, and its HB1
runs on n mod 2 = (c + 1) mod 2. The decimation phase is tied to the slot
counter, not to the restart of the carrier.

Valid and settling
------------------

Each carrier has a run counter r, cleared by reset, that counts the cycles of
uninterrupted running:

.. code-block:: text

   r(0)   = 0
   r(n+1) = min(r(n) + 1, 133)   if run(n)
   r(n+1) = 0                    otherwise

sample_o.valid in cycle t (slot c) is r_c(t) >= 133. The output of cycle t
depends on the inputs of cycles t - 133 to t - 35, so a valid sample never
depends on a cycle in which the carrier was stopped, restarted or without a
plan. The first valid sample of a carrier comes 134 to 137 cycles after its
restart pulse, when run is high throughout. When valid_i or plan_i.ok is low
in cycle n, the carrier's slots are invalid from cycle n + 1 for at least 133
cycles.

Restart
-------

restart_i[c] clears, at the end of the cycle in which it is high, the phase
register and the run counter of carrier c, and nothing of the other carriers.
The other three carriers' outputs are bit-identical to a run without the
restart. Samples of carrier c still in the CORDIC, the delay lines of both
halfbands and the filter pipelines are not flushed. They only reach outputs
that the run counter already marks as invalid, whose data are zero.

Implementation
--------------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - iw_ddc_coef_pkg
     - generated CORDIC angles and halfband coefficients
   * - iw_ddc_mixer
     - per carrier: input register, phase accumulator, quadrant rotation,
       18 pipelined CORDIC iterations, conjugation
   * - iw_ddc_hb1
     - per carrier: 16-sample delay line, real and imaginary parts computed
       on alternate clocks by one set of constant multipliers
   * - iw_ddc_hb2
     - shared: an even-phase line of 84 and an odd-phase line of 42
       samples, shifting every clock with the carriers interleaved, one
       carrier per clock, pre-add, multiply, adder tree
   * - iw_ddc
     - slot counter, run counters, output register and checks

Every stage of the pipeline holds at most one adder or constant multiplier
and a multiplexer, for the 13.0 ns clock.

Each HB1 delivers an even-phase sample every four clocks, and the four
carriers take turns, so one even-phase and one odd-phase sample arrive in
every clock. HB2 shifts them into two shared lines. The k-th older
even-phase sample of the carrier in turn sits 4k - 1 entries down the even
line, and its centre-tap sample sits at the end of the odd line, 42 entries
down. The taps are therefore fixed wires, and neither line needs an enable,
a clear or a carrier multiplexer.

Each HB1 operand has its own toggling real/imaginary select, not decoded
from the slot counter, because one decoder would drive several thousand
loads. Each constant multiplier adds the shifted operand for every non-zero
digit of the constant's non-adjacent (signed-digit) form, which needs a
fifth fewer partial products than its binary form. The sign of a negative
coefficient swaps its positive and negative digits, and the positive digits
are added first, so the products are signed and the adder trees only add.
Every side-tap product register is as wide as its coefficient needs (27 to
38 bits in HB2, 31 to 38 bits in HB1), and each adder level is one bit
wider than the level before, so every sum is exact and no bit above it is
built. The HB2 delay lines are packed vectors, because synthesis took the
unpacked even line for a RAM of 128 words.

The CORDIC angle narrows from stage to stage. With |z_0| <= 2^21 and
|z_(i+1)| <= max(A_i, |z_i| - A_i), stage i + 1 holds z in as many bits as
that bound needs (23 bits down to 7), and the upper bits of the 24-bit value
are sign copies. Each stage writes a subtraction as an addition between
inversions, so it holds one adder per word. The quarter-turn step leaves X0
or Y0 at zero, so X1 and Y1 are each 16 x or -16 x. The first iteration
therefore registers both values and selects one for each word by the
quadrant and the sign of z0, with no adder.

The phase accumulator is split into two 16-bit halves with the upper half
one clock behind, so nco_word passes only a 16-bit adder before a register.
The angle is taken from the upper half and a delayed copy of the lower half,
which gives exactly p(n). The run inputs of a clock (valid_i, plan_i.ok and
restart_i) reach only the valid register, and the data register is zeroed
behind it, which keeps their fanout off the input path.

Assertions check that sample_o.carrier follows the slot counter, that every
toggle matches the slot counter, that every narrowed angle stage holds the
full-width result, that no valid sample is given to a carrier whose plan was
not ok, and that the output is never unknown.

Synthesis at the slow corner (``make synth-unit SYN_UNIT=ddc``) gives the
figures below. The worst setup slack is +5.04 ns, on the phase accumulator
of a mixer.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells
     - Flops
   * - iw_ddc_mixer, each of four
     - 14,081 to 14,262
     - 1,184
   * - iw_ddc_hb1, each of four
     - 5,897 to 5,989
     - 1,125
   * - iw_ddc_hb2
     - 39,224
     - 7,188
   * - iw_ddc, own logic
     - 228
     - 67
   * - iw_ddc, whole
     - 119,897
     - 16,491

Verification
------------

The unit testbench (make test-ddc) drives one carrier per slot, each with a
wanted tone and an interferer of equal amplitude (9,600) placed in a stopband
of HB1 or HB2, for 8,192 output samples per carrier. All frequencies lie on
the grid of the 8,192-point transform, so the spectrum is free of leakage. A
second run restarts carrier 1 at cycle 12,001. A third run drives every
carrier with a full-scale square wave a few grid steps from its NCO
frequency. Its fundamental is 4/pi times full scale, so the output phasor
turns slowly beyond both limits of both parts. The test checks:

* every output sample of the three runs bit-exactly against a model written
  from this page (valid, slot and data),
* frequency, gain, the worst in-band image or alias and the worst other
  in-band spur of each carrier, with numpy,
* that the three other carriers are bit-identical with and without the
  restart, and that carrier 1 is invalid until it has settled,
* that in the third run every carrier reaches both saturation limits in
  both parts.

.. list-table::
   :header-rows: 1

   * - Result
     - Limit
     - Measured
   * - frequency error, every carrier
     - half a bin (1,172 Hz)
     - 0 Hz
   * - gain, every carrier
     - 0.01 dB
     - -0.0004 to 0.0002 dB
   * - worst in-band image or alias
     - -74 dBc
     - -89.2 dBc (carrier 2, HB2 alias)
   * - HB1 image and alias rejection
     - -74 dBc
     - -90.9 to -100.4 dBc
   * - any other in-band spur (mixer, rounding)
     - -90 dBc
     - -98.4 dBc
   * - noise in the band, with the input rounding of the stimulus
     - none
     - 0.26 to 0.28 LSB^2
   * - first valid sample after restart
     - 134 to 137 cycles
     - 136 cycles
   * - other carriers across a restart
     - bit-identical
     - bit-identical
   * - output samples at each limit, every carrier and part
     - at least one
     - 2,011 to 2,179

The top-level cases of ``make coverage`` reach every line (159) and every
branch (46) of rtl/ddc. The function that bounds the CORDIC angle is
evaluated only at elaboration and is excluded.

HB1 cannot saturate from the unit's inputs, so its saturation is tested on
iw_ddc_hb1 alone (make test-ddc-hb1-saturation). The test drives the mixer
word directly with 22-bit values up to full scale, set against the signs of
the taps, and compares every output with the HB1 equation above as the
bit-exact model (dv/model/iwmodel/ddc.py) computes it. Both parts reach both
limits, and input levels that put the output just inside and just past a
limit are included.

.. list-table::
   :header-rows: 1

   * - Result
     - Limit
     - Measured
   * - HB1 outputs against the model, both limits reached in both parts
     - bit-exact
     - 2,175 of 2,175, each limit reached 24 to 40 times
