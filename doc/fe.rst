Front end (iw_fe)
=================

iw_fe takes the real ADC stream at 307.2 Msps and gives each carrier a real
stream at 76.8 Msps in which the carrier lies alias-free, together with the
stage plan that iw_ddc needs to bring it to baseband. Every carrier passes two
decimate-by-two stages, each a lowpass halfband, a highpass halfband or the
down-converting bandpass of the stepwise decimation method (Renfors and
Kupiainen, "Versatile building blocks for multirate processing of bandpass
signals", sections 2 to 4). Stage 1 sees the same input for every carrier and
is built once. Its three outputs (lowpass, bandpass, highpass) run at
153.6 Msps, two samples per clock. Stage 2 is built per carrier, selects one
stage-1 output and delivers one sample per clock. A planner per carrier chooses
both stages from the programmed center frequency.

Every filter is built from first-order allpass sections, three per polyphase
branch. The coefficients are designed and quantized by
``scripts/gen_filters.py``, which writes ``rtl/fe/iw_fe_coef_pkg.sv``.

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
     - asynchronous reset, active low, released synchronously
   * - adc_data_i
     - in
     - logic [3:0][11:0]
     - four signed ADC samples per clock, lane 0 the oldest
   * - cfg_i
     - in
     - carrier_cfg_t [3:0]
     - applied configuration, enable and center_freq are used
   * - restart_i
     - in
     - logic [3:0]
     - one-clock restart pulse per carrier
   * - valid_o
     - out
     - logic [3:0]
     - carrier c has a settled stage-2 sample on data_o[c]
   * - data_o
     - out
     - logic [3:0][15:0]
     - stage-2 output, signed, 8 x the ADC value at unity passband gain
   * - plan_o
     - out
     - fe_plan_t [3:0]
     - stage plan of each carrier

Sample numbering
----------------

Clock k is the k-th rising edge of clk_i at which rst_ni is high, starting with
k = 0. The ADC samples taken at clock k are x[4k + l] for lane l. All samples
before x[0] count as zero, and every register of iw_fe is zero after reset.
Sample values are held as integers in units of 1/64 ADC LSB, so a stage-1
input is X[n] = 64 x[n].

Arithmetic
----------

Four operators are used. For an integer p and a shift s:

* trunc(p, s) divides p by 2^s and truncates toward zero (magnitude
  truncation), so trunc(-5, 1) = -2.
* floor(p, s) = floor(p / 2^s), so floor(-5, 1) = -3. For s <= 0 it is the
  exact product p 2^(-s).
* round(p, s) = floor((p + 2^(s-1)) / 2^s), rounding to nearest with ties
  toward plus infinity.
* sat(v, w) clamps v to the signed w-bit range.

The quantizer that ends a recursion is always trunc, because it makes the
magnitude of the state fall strictly under zero input, so no limit cycle can
exist. The look-ahead loop also floors the terms of its product to its guard
bits, which the decay condition under Allpass sections allows for. Every other
narrowing uses round. Every sum is computed exactly before it is quantized.

Allpass sections
----------------

All sections realize A(z) = (a + z^-1) / (1 + a z^-1) at the rate of their
branch, with a = C / 2^14 for the integer coefficient C of the table below.
Section words are 20-bit signed values in 1/64 ADC LSB (six fraction bits).
Within a branch the three sections are cascaded in table order, section 0
first.

The serial section computes one output per sample:

.. code-block:: text

   y[n] = sat(trunc(C X[n] + 2^14 X[n-1] - C y[n-1], 14), 20)

The look-ahead section is used where a branch runs at two samples per clock.
The recursion is unfolded once, so each loop spans two samples. The loop sum
keeps G = 6 guard bits below the section word (GuardW in the coefficient
package):

.. code-block:: text

   v[n] = 2^14 C X[n] + (2^28 - C^2) X[n-1] - 2^14 C X[n-2]
   V[n] = round(v[n], 28 - G)
   P[n] = sum of floor(d_i y[n-2] 2^(e_i), 28 - G) over the digits d_i 2^(e_i) of C^2
   y[n] = sat(trunc(V[n] + P[n], G), 20)

The digits d_i (plus or minus one) at positions e_i are the canonic
signed-digit form of C^2, the unique form with no two adjacent nonzero
digits. A digit at e_i >= 28 - G gives an exact term, and each digit below
that position gives a term floored to the guard grid. The terms C^2,
2^28 - C^2 and 2^14 C are the exact products of the quantized coefficient
and are formed in the RTL from C itself. Without its quantizers the section
has exactly the transfer function of the serial section. Sample n and sample
n + 1 arrive in the same clock, so the even and odd samples form two
independent loops, each holding one shift-add multiply by C^2 and one add
of 28 bits. v[n] is formed over two clocks as 2^14 C (X[n] - X[n-2]) +
(2^28 - C^2) X[n-1] + 2^(27 - G), which is the same integer before the
rounding. The first clock registers the difference X[n] - X[n-2] and the
product of X[n-1], and the second adds the product of the difference and
the rounding offset and registers V[n].

The loop register holds y[n-2] as a base b and a one-bit increment c, with
y[n-2] = b + c. The loop multiplies both parts, so the increment that the
truncation may add is not computed inside the loop. A floored term of b + c
is taken from b and corrected by one bit: floor((b + c) / 2^r) is
floor(b / 2^r) plus one when c is set and the low r bits of b are all ones,
and floor(-(b + c) / 2^r) is the bitwise complement of floor(b / 2^r) plus
one when c is clear and the low r bits of b are zero. These correction bits
are formed from the quotient at the end of the previous step, beside the
saturation, and are held with b and c, so the loop starts with the tree. An
output register takes b + c one clock later.

Each floored term is low by less than one guard LSB, so with k floored
digits and zero input P[n] lies within k guard LSB below a^2 y[n-2] 2^G,
on the side toward minus infinity. Truncation toward zero then lowers
|y| from every nonzero value, and no limit cycle exists, when

.. code-block:: text

   C^2 2^G + k 2^28 <= 2^(28+G)

for every loop. G = 6 is the fewest guard bits for which every halfband
coefficient meets it. The largest coefficient, 15179, floors k = 6 digits
and allows up to 9.07.

Section forms
~~~~~~~~~~~~~

Three section forms realize these two recursions. Each sum is the same
integer in every form, so the forms are bit-exact with the equations above.

.. list-table::
   :header-rows: 1

   * - Form
     - Used in
     - Loop
     - Clocks per loop
   * - serial
     - stage-1 bandpass
     - C y[n-1] subtracted from the registered feed-forward term
       C X[n] + 2^14 X[n-1]
     - 1
   * - look-ahead
     - stage-1 halfband
     - P[n] added to the registered V[n]
     - 1
   * - single-multiplier
     - stage 2
     - bandpass: d = y[n-1] - X[n] is registered in the first clock of a
       step, and 2^14 X[n-1] - C d is quantized in the second. Halfband:
       as the serial form, with C taken from the halfband table
     - 2 (bandpass), 1 (halfband)

Every constant multiply is a sum of shifted copies of its input, one term
per nonzero digit of the constant in canonic signed-digit form. The terms
are generated from the integers of the coefficient table, so a new table
needs no change to the RTL. Each multiply is written as one multi-operand
add, which synthesis builds as a carry-save tree with a single
carry-propagate add. The addend of a loop (the registered feed-forward term)
is one more operand of that add, so a loop holds one tree and one
carry-propagate add before its quantizer. A section that serves both the
halfband and the bandpass gates the terms of each digit position with its
mode, so both coefficients share one tree.

All three forms share one quantizer (iw_fe_quantize), which truncates the
loop sum toward zero and then saturates it to 20 bits. A negative quotient
with a nonzero remainder is incremented, and the range checks are made on
the quotient before that increment, so they do not wait for its carry. The
quantizer also gives its result as the base and increment that the
look-ahead and serial loops hold. The increment is set only with a negative
base, so b + c never wraps. The serial section multiplies b and c like the
look-ahead section, and its output is b + c.

.. list-table::
   :header-rows: 1

   * - Form
     - Clocks from section input to output
   * - serial
     - 2
   * - look-ahead
     - 4
   * - single-multiplier
     - 2 (bandpass, per step), 1 (halfband)

Coefficients
------------

.. list-table::
   :header-rows: 1

   * - Filter
     - Branch
     - Section 0
     - Section 1
     - Section 2
   * - halfband
     - 0
     - 1021
     - 6906
     - 12768
   * - halfband
     - 1
     - 3639
     - 10048
     - 15179
   * - fourth-band
     - 0
     - 281
     - 4806
     - 11779
   * - fourth-band
     - 1
     - 859
     - 6522
     - 13545
   * - fourth-band
     - 2
     - 1792
     - 8388
     - 14845
   * - fourth-band
     - 3
     - 3225
     - 10110
     - 15809

Each halfband section of stage 1 is a look-ahead loop. The table gives the
nonzero canonic signed digits of each constant (``make fe-filters``). The
loop adds V[n] and one term per digit of C^2, of which those below
position 22 (below 2^-6 in a^2) are floored.

.. list-table::
   :header-rows: 1

   * - Branch, section
     - C
     - Digits of C
     - Digits of C^2 (loop)
     - Floored loop digits
     - Digits of 2^28 - C^2
   * - 0, 0
     - 1021
     - 3
     - 5
     - 5
     - 6
   * - 0, 1
     - 6906
     - 5
     - 8
     - 6
     - 9
   * - 0, 2
     - 12768
     - 4
     - 6
     - 3
     - 6
   * - 1, 0
     - 3639
     - 5
     - 8
     - 6
     - 9
   * - 1, 1
     - 10048
     - 4
     - 5
     - 3
     - 5
   * - 1, 2
     - 15179
     - 7
     - 9
     - 6
     - 8

The halfband is H(z) = (A0(z^2) + z^-1 A1(z^2)) / 2 with the complementary
highpass (A0(z^2) - z^-1 A1(z^2)) / 2. The fourth-band prototype is
H(z) = (A0(z^4) + z^-1 A1(z^4) + z^-2 A2(z^4) + z^-3 A3(z^4)) / 4, and the
bandpass is this filter translated by replacing z^-1 with jz^-1.

Stage 1
-------

Halfband. The even input samples feed branch 0 and the odd ones branch 1,
with e[m] = X[2m] and o[m] = X[2m-1], both through look-ahead sections. With
p0 and p1 the branch outputs:

.. code-block:: text

   lowpass   L[m] = sat(round(p0[m] + p1[m], 1), 20)
   highpass  H[m] = sat(round(p0[m] - p1[m], 1), 20)

Bandpass. The four branches run at one sample per clock through serial
sections. Their inputs are taken straight from the lanes:
s0[q] = X[4q], s1[q] = X[4q+1], s2[q] = X[4q-2] and s3[q] = X[4q-1]. Two
registers follow each section, so a bandpass branch takes twelve clocks like
a halfband branch, and the next section's products are driven from a
register rather than from the loop output. With g0 to g3 the branch outputs:

.. code-block:: text

   P[2q]   = sat(round((-1)^q (g0[q] - g2[q]), 1), 20)
   P[2q+1] = sat(round((-1)^q (g1[q] - g3[q]), 1), 20)

The sign (-1)^q is the 1, 0, -1, 0 mixing sequence of the quarter-rate
structure. Only real arithmetic is used. A real tone at f in the bandpass
passband appears at f - F/8 with unity gain, where F is the stage input rate.

Samples m = 2k and m = 2k + 1 of all three outputs depend on ADC clocks up to
k and are produced together, on the stage-1 outputs in clock k + 14.

Stage 2
-------

Each carrier selects one stage-1 output U, the one named by its plan
(stage1). Stage 2 uses the same filters and the same coefficients at half
the rate, and scales the result to the 16-bit output with three fraction
bits:

.. code-block:: text

   lowpass   z[r] = sat(round(p0[r] + p1[r], 4), 16)    p0 from U[2r], p1 from U[2r-1]
   highpass  z[r] = sat(round(p0[r] - p1[r], 4), 16)
   bandpass  z[2q]   = sat(round((-1)^q (g0[q] - g2[q]), 4), 16)
             z[2q+1] = sat(round((-1)^q (g1[q] - g3[q]), 4), 16)

with s0[q] = U[4q], s1[q] = U[4q+1], s2[q] = U[4q-2] and s3[q] = U[4q-1]
for the bandpass. The indices m of U and q count from reset, so the
bandpass sign does not depend on when the carrier was restarted.

A plan uses either the halfband or the bandpass at stage 2, so each carrier
holds only the twelve sections of the bandpass, all in the single-multiplier
form. For a halfband plan, the sections of bandpass branches 0 and 1 take the
halfband coefficients of branches 0 and 1 and step every clock, branch 1 reads
U[2r-1] instead of U[4q+1], and branches 2 and 3 stay idle. For a bandpass
plan, every section steps in the clocks that select the pair U[4q], U[4q+1].
Each section holds its own mode and step registers, loaded from the plan and
the stage-1 pair phase one clock ahead, so no select drives every section of
a carrier. The mode register lags the plan by one clock, which is harmless
because a new plan starts from cleared sections with zero input.

Word widths
-----------

.. list-table::
   :header-rows: 1

   * - Point
     - Width
     - Fraction bits
     - Note
   * - ADC input
     - 12
     - 0
     - signed
   * - section input and output, stage-1 outputs
     - 20
     - 6
     - saturated, four times ADC full scale
   * - serial and single-multiplier section sum
     - 36
     - 20
     - exact
   * - single-multiplier difference d
     - 21
     - 6
     - exact
   * - look-ahead difference X[n] - X[n-2]
     - 21
     - 6
     - exact
   * - look-ahead feed-forward v[n]
     - 50
     - 34
     - exact
   * - look-ahead V[n] and loop sum V[n] + P[n]
     - 28
     - 12
     - six guard bits
   * - coefficient C
     - 15
     - 14
     - unsigned, below 1
   * - data_o
     - 16
     - 3
     - saturated, 8 x ADC value

Latency, restart and settling
-----------------------------

The timing below is given in clocks as numbered above, so a value "in clock
k" is the one sampled at rising edge k.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - stage-2 output z[r] on data_o[c]
     - clock r + 27, for every plan
   * - new plan on plan_o[c] after a restart in clock t
     - clock t + 4
   * - first clock of valid_o[c] after a restart in clock t
     - clock t + 517, if the plan is ok
   * - stage-2 input after a restart in clock t
     - U[m] for m >= 2 (t - 10), earlier samples read as zero

restart_i[c] clears every register of carrier c's stage 2, and stage 1 never
stops. The stage-2 input is held at zero until the new plan is loaded, so
after a restart in clock t the carrier behaves as a stage 2 started from zero
state whose input samples U[m] are zero for m < 2 (t - 10). Note that this
boundary lies before the restart because the stage-1 samples already in
flight are used. valid_o[c] is low from clock t + 1 and rises in clock
t + 517 when the plan is ok. It stays low while the plan is not ok. data_o[c]
is zero while valid_o[c] is low.

Planner
-------

Frequencies are handled in units of 307.2 MHz / 2^32, the unit of
center_freq. The stage input rate is F1 = 2^32 at stage 1 and F2 = 2^31 at
stage 2. The carrier half-bandwidth with offset margin is
BW = 101,711,872 (7.275 MHz). The design edges are fp1 = 927 x 2^20 and
d1 = 84 x 2^20 at stage 1, with fp2 = fp1 / 2 and d2 = d1 / 2 at stage 2.

A filter holds the carrier at stage s, with input frequency g, when its row
below holds (all bounds inclusive):

.. list-table::
   :header-rows: 1

   * - Filter
     - Condition on g
     - Output frequency
   * - lowpass
     - BW <= g <= fp_s - BW
     - g
   * - bandpass
     - F_s/8 + d_s + BW <= g <= 3 F_s/8 - d_s - BW
     - g - F_s/8
   * - highpass
     - F_s/2 - fp_s + BW <= g <= F_s/2 - BW
     - F_s/2 - g, inverted

The output frequency of stage 2 is the residual r. Stage 2 accepts a filter
only if, besides its row, F2/16 <= r <= 3 F2/16 (9.6 to 28.8 MHz). The
stage-2 output is real, so the carrier's own mirror lies at -2r after the
fine NCO, and only inside this range does the whole mirror band fall in the
stopbands of the DDC halfbands (see the DDC page).

Stage 1 takes the first filter, in the order lowpass, bandpass, highpass,
that holds the carrier and whose output frequency stage 2 accepts. Stage 2
then takes the first accepted filter in the same order. With the present
edges no center frequency needs the second or third stage-1 filter because
the first one fails at stage 2, but the rule is kept so that the planner stays
correct for other edges.

If no plan exists, the plan has error set and the carrier stays off.
Otherwise ok is set, stage1 and stage2 name the filters, invert is set when
exactly one stage is highpass, and nco_word is 4 r, which is the residual as
a fraction of 76.8 MHz times 2^32. A disabled carrier has ok and error low.
Whenever ok is low, every other field of the plan is zero.

The planner is recomputed only on restart_i[c], using cfg_i of that clock.
After a restart in clock t, plan_o[c] is zero in clocks t + 1 to t + 3 and
carries the new plan from clock t + 4 until the next restart. A second
restart cancels a computation in flight. The planner is pipelined over three
compare-and-subtract steps (stage 1, stage 2, output) with no divide.

Accepted plans
~~~~~~~~~~~~~~

The table lists every run of center words below 2^31 with one plan, as
printed by ``make fe-sweep``. Words above 2^31 have no plan. A run ends where the named edge is
reached, either an edge of a filter row (the stage and filter are given) or
the residual limit.

.. list-table::
   :header-rows: 1
   :widths: 16 22 8 8 8 16 22

   * - Center (MHz)
     - Center words
     - Stage 1
     - Stage 2
     - Invert
     - Residual (MHz)
     - Ends set by
   * - 9.6 to 27.4875
     - 134,217,728 to 384,303,104
     - LP
     - LP
     - 0
     - 9.6 to 27.4875
     - residual 9.6, stage-2 LP upper
   * - 29.625 to 47.175
     - 414,187,520 to 659,554,304
     - LP
     - BP
     - 0
     - 10.425 to 27.975
     - stage-2 BP lower and upper
   * - 49.3125 to 62.25
     - 689,438,720 to 870,318,080
     - LP
     - HP
     - 1
     - 27.4875 to 14.55
     - stage-2 HP lower, stage-1 LP upper
   * - 62.25 to 65.8875
     - 870,318,081 to 921,174,016
     - BP
     - LP
     - 0
     - 23.85 to 27.4875
     - stage-1 LP upper, stage-2 LP upper
   * - 68.025 to 85.575
     - 951,058,432 to 1,196,425,216
     - BP
     - BP
     - 0
     - 10.425 to 27.975
     - stage-2 BP lower and upper
   * - 87.7125 to 101.625
     - 1,226,309,632 to 1,420,820,480
     - BP
     - HP
     - 1
     - 27.4875 to 13.575
     - stage-2 HP lower, stage-1 BP upper
   * - 101.625 to 104.2875
     - 1,420,820,481 to 1,458,044,928
     - HP
     - HP
     - 0
     - 24.825 to 27.4875
     - stage-1 BP upper, stage-2 HP lower
   * - 106.425 to 123.975
     - 1,487,929,344 to 1,733,296,128
     - HP
     - BP
     - 1
     - 27.975 to 10.425
     - stage-2 BP upper and lower
   * - 126.1125 to 144.0
     - 1,763,180,544 to 2,013,265,920
     - HP
     - LP
     - 1
     - 27.4875 to 9.6
     - stage-2 LP upper, residual 9.6

The overlap edges of the filters are these. At stage 1 (center frequency)
the lowpass/bandpass overlap is 51.975 to 62.25 MHz and the
bandpass/highpass overlap is 91.35 to 101.625 MHz, and the lowpass and the
bandpass win respectively. At stage 2 (stage-2 input frequency) the filters
do not overlap: the lowpass ends at 27.4875 MHz and the bandpass begins at
29.625 MHz, and the bandpass ends at 47.175 MHz and the highpass begins at
49.3125 MHz. The lowest accepted residual is 9.6 MHz (at 9.6 and 144.0 MHz),
set by the mirror limit, and the highest is 27.975 MHz (at 47.175, 85.575 and
106.425 MHz), set by the stage-2 bandpass edge. The upper mirror limit of
28.8 MHz is not reached by any plan.

Centers without a plan
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Center frequency (MHz)
     - Reason
   * - below 9.6
     - the residual would be below 9.6 MHz, and the carrier's mirror would
       pass the DDC halfbands
   * - 27.4875 to 29.625, 47.175 to 49.3125, 65.8875 to 68.025,
       85.575 to 87.7125, 104.2875 to 106.425 and 123.975 to 126.1125
       (ends excluded)
     - the stage-2 input falls between two stage-2 filters, and no other
       stage-1 filter holds the carrier
   * - above 144.0
     - the residual would be below 9.6 MHz

Filter design
-------------

``make fe-filters`` runs ``scripts/gen_filters.py``, which designs both
filters in double precision by minimax over the stopband with SciPy's SLSQP
and analytic gradients, then quantizes them. The halfband has its passband
edge at fp = 927/4096 of its input rate. The fourth-band filter is designed
on its own: its stopband is the band that aliases into the bandpass output,
0.125 + d to 0.375 - d and 0.375 + d to 0.5 of the input rate, since the band
around 3/8 folds onto itself. Its design starts at a wide transition
(d = 160/4096) and steps d down, each design seeding the next, from four
starts (one fixed, three random), all of which reach the same optimum. It then
steps d down by one unit while the double-precision design keeps 78 dB, and
the narrowest d whose quantized design keeps 74.5 dB, alone and in the
chains, is taken (0.5 dB is left for the rounding of the data words).

A stage-1 bandpass followed by a stage-2 halfband has two alias paths that
land on the same output frequency for every input tone: the image that taking
the real part leaves in the bandpass (its stopband beyond 3/8) and the alias
of the halfband. Their levels add. The design therefore weights the
fourth-band stopband beyond 3/8 by three (about 9.5 dB), which costs it 0.2
dB elsewhere. The fourth-band filter is quantized by single and paired LSB
steps while its weighted attenuation improves.

The halfband coefficients are chosen together with their look-ahead
constants. Among the sets within ten LSB of the double-precision design
whose response, evaluated in double precision with the quantized
coefficients, keeps 78 dB, the set is taken whose worst loop constant C^2
has the fewest canonic signed digits, then the fewest digits over all six
loops, then the highest attenuation. The generator screens the sets on a
coarse stopband grid and raises the digit limit from one until a set keeps
78 dB on the fine grid, which happens at nine. No set within reach keeps
78 dB with eight digits in every loop. The generator then takes the fewest
guard bits that meet the decay condition, and computes the alias
attenuation of all nine chains from the quantized responses, with every
input tone carried through both stages. The fourth-band transition and the
halfband passband edge are unchanged by the new halfband, so the planner
edges are too.

.. list-table::
   :header-rows: 1

   * - Figure (``make fe-filters``)
     - Value
   * - halfband passband edge fp
     - 0.2263
   * - fourth-band passband edges (d = 84/4096 = 0.0205)
     - 0.1455 and 0.3545
   * - halfband alias attenuation, double / quantized
     - 78.67 / 78.02 dB
   * - fourth-band alias attenuation, double / quantized
     - 78.25 / 76.93 dB
   * - fourth-band beyond 3/8, double / quantized
     - 87.86 / 86.46 dB
   * - chains, quantized (BP-LP and BP-HP worst)
     - 75.93 dB
   * - look-ahead loop guard bits
     - 6
   * - band coverage fp - 1/8 - d
     - 0.0808

The specification asks that any carrier under 10 percent of a stage's input
rate fit one filter, which needs fp - 1/8 - d >= 0.1. The structure does not
reach this. At 78 dB a halfband with three sections per branch is a degree-13
elliptic filter whose passband edge cannot pass about 0.2265. The fourth-band
filter with three sections per branch loses about 1.3 dB per 0.001 of d and
falls to 78 dB at d = 0.0202 (63.7 dB at d = 0.010). Reaching 10 percent would
need d = 0.0015 and fitting the 14.55 MHz carrier band (9.47 percent of the
stage-2 input rate) would need d = 0.0068. The coverage is therefore 8.08
percent, and the six windows above have no plan. More sections per branch
would be needed.

Verification
------------

Proofs
~~~~~~

The proofs run under ``make formal`` at reduced widths. Each property is
also checked as concurrent SVA at full width in the test-fe-sections
testbench, except the decay of the single-multiplier section, which follows
there from its clock-by-clock equality with the serial section.

.. list-table::
   :header-rows: 1

   * - Job
     - Property
     - Widths
     - Depth
   * - formal-fe-unfold
     - the look-ahead section equals the serial form of the same quantized
       recursion, one sample per step, from any common state
     - 8-bit words, a = 7/8, one guard bit (both digits of C^2 below the
       guard floored)
     - unbounded, 2-induction
   * - formal-fe-unfold-bmc
     - the same, from any common state
     - 8-bit words, a = 7/8, one guard bit
     - 24 clocks
   * - formal-fe-exact
     - with inputs scaled so that nothing rounds, the look-ahead section
       equals the original serial allpass y[n] = a x[n] + x[n-1] - a y[n-1]
     - 20-bit words, a = 5/8, one guard bit, inputs 4-bit values times 2^12
     - 2 clocks (4 samples) from reset, bmc depth 7
   * - formal-fe-decay
     - from any state and with zero input, every register of the serial
       section is zero after 30 clocks and of the look-ahead section after
       20 clocks
     - 8-bit words, a = 7/8, three guard bits (the fewest that meet the
       decay condition for 7/8)
     - bmc depth 32
   * - formal-fe-decay-single
     - from any state and with zero input, every register of the
       single-multiplier section is zero after 32 clocks as a halfband
       section and after 30 clocks as a bandpass section
     - 8-bit words, halfband a = 7/8, bandpass a = 5/8
     - bmc depth 34
   * - formal-fe-single
     - the single-multiplier section equals the serial section of the same
       coefficient, clock by clock, as a bandpass section stepping every
       other clock and as a halfband section stepping every clock
     - 8-bit words, bandpass a = 7/8, halfband a = 5/8
     - 9 clocks from reset, bmc depth 9

At full width the bounds follow from the magnitude of a. With 20-bit words
the serial section with the largest coefficient (15809) is zero at most 360
clocks after its input, and the look-ahead section (15179) after 100 clocks.

Tests
~~~~~

Stimulus and expectations come from numpy and scipy.signal, the planner
rules above and the bit-exact transaction model (dv/model/iwmodel/fe.py).

.. list-table::
   :header-rows: 1

   * - Target
     - Check
     - Result
   * - test-fe-alias
     - swept-tone alias attenuation of every stage choice, stage 1 at its
       own output and stage 2 behind a stage-1 halfband, target 74 dB
     - stage 1 LP 77.35, BP 76.77, HP 77.45 dB; stage 2 LP 77.01,
       BP 76.77, HP 77.38 dB; pass
   * - test-fe-alias-chain
     - the same through the whole chain of eight plans, target 74 dB
     - BP-LP 76.11 dB, the other seven 76.77 to 77.60 dB; pass
   * - test-fe-planner
     - 430 restarts: every threshold and one word either side at both
       stages, the residual limits of every stage-2 filter, the
       lowpass/bandpass overlap edge, all nine stage combinations,
       out-of-range words, a disabled carrier, a cancelled computation,
       plan and valid timing
     - pass
   * - test-fe-sweep
     - noiseless EVM of a QPSK carrier at -20 dBFS through the bit-exact
       front-end and DDC model at both ends of every plan run (and the
       plan of the word just outside), target -38 dB
     - 18 accepted centers, worst -64.06 dB; pass
   * - fe-sweep
     - the same with a 1 MHz grid inside every run, outside CI
     - 133 accepted centers of 149, worst -63.98 dB; pass
   * - test-fe-model
     - stage-1 outputs, data_o, valid_o and plan_o of four carriers with
       retunes, an error plan and full-scale bursts, clock by clock
       against the bit-exact model
     - 55,243 samples equal; pass
   * - test-fe-sections
     - the section properties as concurrent SVA at full width, with the
       single-multiplier section against the serial section in both modes
     - 4,030 exact trials, decay within 265 clocks (serial, bound 360)
       and 81 clocks (look-ahead, bound 100); pass
