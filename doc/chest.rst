Channel estimator
=================

iw_chest takes the bin stream of the shared FFT and hands the equalizer one
resource element per clock, each with its received value, its channel
estimate and the carrier's noise variance. On the write side it stores every
R and data symbol, estimates the scattered pilots by least squares, and
measures the common phase, the delay change and the noise on the continual
pilots. A job engine reads stored symbols back three symbols later,
interpolates the pilots in time and in frequency, and streams the estimates
out. The stream formats are those of the internal streams chapter, and the
waveform is that of the waveform chapter.

Conventions
-----------

Phases are in units of 2^-16 turn and wrap modulo one turn. Window offsets W
are the tag's win_offset, in samples with 8 fraction bits, and differences
of two offsets are taken modulo 2^16 as signed numbers. For a bin v the
transform index is k = v - 384.

The estimator treats the bins of symbol n of a carrier as

.. math::

   Y_n(v) = H(v)\, X_n(v)\, e^{j 2 \pi \Phi_n}\, e^{j 2 \pi k W_n / 1024} + N_n(v)

where Phi_n is the common phase of the symbol in turns. A window that starts
one sample later (W one larger, as after a positive slip) therefore turns bin
k by k/1024 of a turn. The fraction of win_offset must follow the same sign,
because every rotation below uses the full offset difference, integer and
fraction.

A right shift written ``>>> s`` rounds half up, that is floor(x / 2^s + 1/2).
Every narrowing to 16 bits saturates.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - bin_i
     - in
     - bin_t
     - bins from iw_fft, 777 per symbol, v = -4 .. 772
   * - rsearch_i
     - in
     - rsearch_t
     - integer offset result, one pulse after each R
   * - cfg_i
     - in
     - carrier_cfg_t x 4
     - applied configuration (n_data, interp_set)
   * - restart_i
     - in
     - 4
     - one-clock restart pulse per carrier
   * - epoch_i
     - in
     - epoch_t x 4
     - current epoch per carrier
   * - meas_o
     - out
     - track_meas_t
     - loop measurements to iw_sync
   * - re_o
     - out
     - re_t
     - resource elements with estimates to iw_eq
   * - noise_var_o
     - out
     - 4 x 32
     - averaged noise variance per carrier
   * - job_queue_max_o
     - out
     - 8
     - high-water mark of waiting jobs since reset

Write side
----------

A bin is accepted when it is valid and its tag's epoch equals the carrier's
current epoch. Bins of a stale epoch are dropped on arrival. A symbol counts
as written when its bin v = 772 (tag.last) has been accepted after its bin
v = -4 (tag.first) and all bins in between.

Symbol-delay memory
~~~~~~~~~~~~~~~~~~~

Every R and data symbol is stored whole (v = -4 .. 772) in the next of the
carrier's five slots, which are used in turn. S is not stored. Two bins share
one 64-bit word, word w = (v + 4) div 2, the even v + 4 in the low half, so a
slot takes 389 words. The word address is 2,048 c + 389 s + w for carrier c
and slot s. With each slot the estimator keeps a valid bit and the symbol's
kind, frame, data index, win_offset and bin_shift. A slot's valid bit is
cleared when a new symbol starts to fill it and set when that symbol is
written.

Scattered pilots
~~~~~~~~~~~~~~~~

On data symbol m the pilot bins are the v with v mod 12 = 1 + 3 (m mod 4). Grid
position g = (v - 1) / 3 (0 .. 255) holds the pilot of v = 1 + 3 g, and its
pilot phase r = g mod 4 tells on which symbols (m mod 4 = r) it is sent. The
least-squares estimate of each component is

.. math::

   P = (3\, s(v)\, Y + 2) \gg 2, \qquad s(v) = 1 - 2 p(v)

which is Y divided by the pilot value, rounded.

Pilot table
~~~~~~~~~~~

The table holds, per carrier and grid position, four entries selected by the
frame parity f mod 2 and the block parity b mod 2, where b = m div 4 for a
data symbol (floor division). The reference job writes the virtual symbol
m = r - 4, so its entries have b = -1 and block parity 1. The entry address
is 1,024 c + 512 (f mod 2) + 256 (b mod 2) + g, and an entry holds the 16-bit
real and imaginary parts of the estimate.

Validity is kept per entry group rather than per entry. A group is the 64
entries of one carrier, frame parity, block parity and pilot phase r, which
one data symbol (or one quarter of a reference job) fills completely. Each
group has a stamp of valid bit, frame and block number (b + 1, so 0 for the
reference). A data symbol sets the stamp of its group when it is written. A
reference job sets the four stamps of block 0 when it starts. A restart clears
the carrier's sixteen valid bits. A pilot is used only when its group's stamp
matches the frame and block that the job expects, so entries left from an
earlier frame of the same parity, from a dropped symbol or from a failed
reference are never used.

The table has one write port. Reference-job writes take it first, and a
write-side pilot that meets one waits in a one-entry hold register and is
written in the next clock without a reference write. Pilots are at least 12
clocks apart and reference writes at most one in three, so the hold register
never has to take a second entry. A job read of an address that is written
in the same clock takes the written value.

Continual pilots
~~~~~~~~~~~~~~~~

The sixteen continual pilots v_i (i = 0 .. 15) are those of the waveform
chapter, i < 8 below DC. For every stored symbol the estimator keeps the
carrier's last continual-pilot bins Y(v_i) and the energy sums of the two
bands, E_U = sum over i >= 8 of |Y(v_i)|^2 and E_L = sum over i < 8 of
|Y(v_i)|^2, with E = E_U + E_L. For a data symbol n whose previous stored
symbol n - 1 is D_(m-1) of the same frame, or R of the same frame with a
passed check, it forms

.. math::

   P_i = Y_n(v_i)\, Y^*_{n-1}(v_i) \, e^{j 2 \pi \alpha_i}, \qquad
   \alpha_i = -\frac{k_i\, (W_n - W_{n-1})}{1024} + \rho_i

with k_i = v_i - 384 and the offsets W in samples. The first term removes the
known ramp of the window offset difference, slips and fraction. rho_i is
zero between two data symbols. Between R and D0 the previous bins are R's,
and rho_i = arg Z(v_i) + p(v_i) / 2 turns removes the known ratio of the
pilot value to the Zadoff-Chu value.

From the sums U = sum over i >= 8 of P_i, L = sum over i < 8 of P_i and
S = U + L:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Definition
   * - common phase increment dPhi
     - arg S
   * - delay change d (samples, 8 fraction bits)
     - round((arg U - arg L) x 706 / 2^16), the angle difference taken as a
       signed 16-bit number; 706 / 2^16 is 1,024 / (2 x 185.625) samples per
       turn at 8 fraction bits, 185.625 being the mean |k_i|
   * - loop increment
     - dPhi - 64 q D modulo 2^16, with q the bin shift of symbol n and
       D = 1,152 + ((W_n - W_(n-1) + 128) >>> 8) the sample distance of the
       two windows, the difference taken modulo 2^16 because W wraps at 256
       samples and rounded to whole samples because W carries the drift
       fraction (the drift between two symbols is below 0.06 sample)
   * - cumulative phase
     - Phi_n = Phi_(n-1) + dPhi when T_S passes, else Phi_(n-1) + 64 q D,
       with Phi of R equal to 0
   * - tracked offset
     - T_n = T_(n-1) + (W_n - W_(n-1)) + d when T_S, T_U and T_L pass, else
       T_(n-1) + (W_n - W_(n-1)), with T of R equal to W of R

The cumulative phase keeps the bin-shift rotation 64 q D because the
interpolation must undo the real phase difference between two symbols. It is
stored with the symbol's tracked offset for the job engine.

The tracked offset follows the signal where the window offset follows the
timing loop. The loop integrates the drift slowly, so between two of its
corrections the window offset misses part of a sampling clock offset (at
50 ppm up to 0.06 samples per symbol), and pilots turned by window offsets
alone would carry that error into the interpolation. The tracked offset adds
each measured delay change d, so it holds the delay between two symbols of a
frame to the accuracy of the continual-pilot measurement from the first data
symbol on. It is a 16-bit sum in the units of W and wraps like W.

R's continual-pilot bins are captured while R streams at all five candidate
shifts, Y_R(v_i + s) for s in -4, -2, 0, 2, 4 (80 values). On a passed
rsearch_i for that R the sixteen values for s = q' become the previous bins
of D0, because D0 is read with the new bin shift. On a failed check the
previous bins are marked invalid, so D0 starts a new common phase (Phi = 0)
and sends no measurement.

The energies of the pair R to D0 are those of the bins used for S. E_n is
summed over D0's bins as they stream. E_(n-1), E_U,(n-1) and E_L,(n-1) are
summed over R's bins as R streams, at R's own bin shift, while the previous
bins of D0 are the copy at s = q'. With q' nonzero the two sets of R bins
differ, but every R bin holds a Zadoff-Chu value of unit magnitude, so both
sets carry the energy of the channel over the same band, and they differ only
by the change of |H| over q' bins. Noiseless, 2 |S| / (E_n + E_(n-1)) is then
2 (4/3) / (1 + 16/9) = 0.96 for every q', and the same in each band, well
above the threshold. The cases ``full``, ``wrap`` and ``rback`` (q' = 2) and
``rfail`` (q' = -2) of ``make test-chest-NAME`` measure D0 after such a copy.

Every carrier has its own capture, so the R symbols of other carriers may
stream, back to back or at any alignment, before a carrier's search result
arrives. The copy of the sixteen values takes at most about 50 clocks after
the result is taken. The result and its copy must be done before the
carrier's D0 starts to stream, which is at least 823 clocks after R's last
bin (R waits 3,072 clocks for the transform and D0 none, in a period of
4,672 clocks with the 16-sample step). The search result comes a few clocks
after R's last bin. A later result leaves D0 without a previous symbol, as
after a failed check. The next R of the same carrier, which
overwrites the capture, comes a whole frame later.

Measurements
~~~~~~~~~~~~

Every data symbol that has a valid previous symbol is measured, and its pair
gets three coherence tests with the same fraction:

.. list-table::
   :header-rows: 1

   * - Test
     - Passes when
   * - T_S
     - 2 |S| > 9/16 (E_n + E_(n-1))
   * - T_U
     - 2 |U| > 9/16 (E_U,n + E_U,(n-1))
   * - T_L
     - 2 |L| > 9/16 (E_L,n + E_L,(n-1))

The comparisons are strict, so a pair without energy (ADC input zero) fails
them. For a signal power P and a noise power N per pilot, 2 |S| / (E_n +
E_(n-1)) is about P / (P + N), while for noise alone |S| is small against the
energies. The fraction 9/16 is chosen so that a test passes at the operating
point and seldom on noise alone. T_S decides the common phase. The delay
change d takes the angles of U and L, so it needs both band tests, because a
band whose pilots are lost (a notch on one band edge) gives an angle of noise
and a slope that is nearly uniform over +-1.38 samples.

A measured pair takes dPhi into its cumulative phase only when T_S passes,
and d into its tracked offset only when T_U and T_L pass as well, as given
in the table above. A pair that fails T_S takes the bin-shift turn 64 q D,
the turn of a loop increment of zero, because the angles of a pair without
signal would otherwise turn the pilots of the neighbouring symbols in the
interpolation. The rest of its measurement step is that of any measured
pair.

The carrier keeps two bits for the loops, the T_S result and the result of
T_U and T_L of its last measured pair. meas_o pulses, with from_ref low and
phase_inc the loop increment, when T_S passes for this pair and for the last
measured pair. Its delay is d when T_U and T_L pass for this pair and for
the last measured pair, and zero otherwise, and a zero delay moves neither
the window nor the loop. The two bits are then updated. A restart sets both,
so the first pair after an acquisition measures at once, and a symbol that
is not measured leaves them. The carrier and epoch of a pulse are those of
the symbol. D0 after a failed check, and a data symbol whose previous data
symbol is missing, are not measured and take the cumulative phase of their
previous symbol (or 0 at D0). Their tracked offset is
T_(n-1) + (W_n - W_(n-1)), or W_n at D0.

Two consecutive passes are asked of the loops because noise alone passes a
single test now and then, and a long fade would otherwise send false
measurements that move the phase loop by up to 2^17 and its window rate by
up to 0.02 sample per symbol each. A Monte Carlo (``make test-chest-fade``)
gives the pass rates of the single test on 200,000 pairs of sixteen pilots:
99.96 % at a pilot SNR of 5.5 dB, which is a data SNR of 3 dB, 77 % at 2 dB
and 0.29 % for noise alone. Over a run of four million noise-only symbols,
one pair passes at a rate of 2.7e-3 and two consecutive pairs at 6.5e-6 for
sixteen pilots, and 5.8e-2 and 3.5e-3 for one band of eight. The price is one
measurement, the first pair after a fade.

After every passed R, once the reference job has read R, meas_o pulses with
from_ref high, phase_inc zero and delay the absolute window delay of R

.. math::

   A = \sum_{g=1}^{255} G_R(g)\, G_R^*(g-1), \qquad
   \text{delay} = \operatorname{round}(\arg A \cdot 4 / 3)

with G_R(g) the reference pilots written by the job and arg A in 2^-16 turn,
saturated to 16 bits. It is the slope of R Z* in samples with 8 fraction
bits. A window placed 16 samples early in the prefix of a single-ray channel
reads -16.0 (-4,096).

Two meas_o pulses never fall in one clock, and a measurement of a stale epoch
is not sent.

The CORDIC serves, in this order of priority, the continual-pilot rotations,
the measurement of a written symbol and the reference sum. The reference sum
waits in a one-entry register and is taken in the first clock in which the
CORDIC is idle, no rotation waits and no measurement is pending. Continual
pilots are at least 39 bins apart and a rotation takes 34 clocks, so at most
one rotation waits behind the one in progress, and a measurement takes about
105 clocks. The sum therefore waits about 175 clocks at most, far less than
the 804 clocks that separate two reference sums when two reference jobs run
back to back. It does not wait for the end of a symbol that is being written.
The measurement of a symbol ends at most about 180 clocks after its last bin
(134 clocks were seen in the chest unit tests), before the next symbol can
start 247 clocks after it. The six products of a continual pilot (four for
P_i and two for the energy) share one multiplier, one product per clock, and
are complete eight clocks after the pilot's previous bins are read. The
spacing of the continual pilots leaves room for that.

Noise variance
~~~~~~~~~~~~~~

Between two data symbols of one frame the noise of the pair is

.. math::

   \hat\sigma^2 = \max\bigl(0,\; E_n + E_{n-1} - 2 |S|\bigr) / 32

which is the mean of |Y_n - Y_(n-1) e^(j theta)|^2 / 2 over the sixteen
pilots for the best common rotation, rounded to the nearest integer (half
up). The pair R to D0 gives no noise value because the two symbols carry
pilots of different amplitude. The carrier's average is
N <- N + ((sigma^2 - N) >>> 4). noise_var_o[c] is N, saturated to 32 bits,
and every RE of a job carries the value of its carrier at the job's start.

Every measured pair updates the average, except a pair that fails T_S and
whose energies differ by more than a factor of two, that is
E_n > 2 E_(n-1) or E_(n-1) > 2 E_n. Such a pair straddles a fade edge, one
good symbol and one faded. Its noise term is about 16 P + 32 N, so its
sigma^2 is about P / 2 + N, and at a pilot SNR of 30 dB a single faded symbol
would raise N many times over for tens of symbols. Leaving out every pair
that fails T_S instead would bias N low at low SNR, because the pairs that
fail there are those with the most noise, so only the unbalanced ones are
left out. A pair inside a fade is balanced and gives the noise alone. After a
restart the first pair that is not left out loads N directly.
``make test-chest-fade`` fades one and three data symbols in mid-frame at a
pilot SNR of 30 dB and requires every NOISE_VAR read after the fade to stay
within 1 dB of the value before it. It measured 0.09 dB after the single
symbol and 0.26 dB after the three.

A pair that passes T_S always updates the average. A pair at the edge of a
fade of one band only (the upper pilots good, the lower ones lost) passes T_S
with balanced energies, and its term is about P / 4 for the eight lost
pilots, so such an edge raises N as a fade edge of both bands would.

The noise term of a strong carrier is a small difference of two large
numbers. At a pilot SNR of 50 dB it is about 10^-5 of E_n + E_(n-1), and
with the converter's quantization alone 10^-7. The energies are exact sums
of integer products, and |S| is taken without rounding of the products, so
the term is computed in CORDIC units as described under CORDIC. Against the
estimator computed in double precision from the same bins, NOISE_VAR is
within 1 LSB^2 for carriers at levels equivalent to -24 to -12 dBFS with 0
to 145 LSB^2 of noise per bin, with whole-sample window steps and at -12 dBFS
also with the window offset drifting by 15/256 sample per symbol (50 ppm),
so that the pilots are turned by angles that are not multiples of the table's
steps (``make test-chest-noise``, whose limit is the larger of 1 LSB^2 and
2 %). The largest continual pilot of that test, at the -12 dBFS end, is 6,356
LSB.

CORDIC
~~~~~~

The angles and the rotations of the measurement come from one iterative
CORDIC shared in time. It has 40-bit signed x and y, a 16-bit angle, and 16
iterations with the arctangents atan(2^-i) of the generated table. A first
step turns the vector by half a turn when x < 0 (vectoring) or when the angle
lies in [1/4, 3/4) turn (rotation), so the iterations converge. The products
P_i enter whole with two guard fraction bits, the band sums are vectored
unshifted, and the reference sums enter sign-extended. Each micro-rotation
rounds its shifted terms half up by the bit below the shift. Angles are
exact to about 2^-14 turn. Each iteration takes two clocks (shift, then
add), so a pass occupies the CORDIC for 34 clocks.

A pass scales the magnitude by K = 1.6468, so the vectoring of S returns
K^2 |S| with K^2 = 2.711819, in units of a quarter product LSB because of the
guard bits. Rather than scaling that magnitude back, the band energy sums
E_U,n + E_U,(n-1) and E_L,n + E_L,(n-1) are multiplied by K^2 / 2 into the
same units. The constant is 5,823,587,704 / 2^32 (1.35590967), applied least
significant bit first: each of 33 steps adds 8 times the energy sum when the
step's bit of the constant is set and then halves, truncating, so the result
is in quarter product LSB. The two bands are scaled side by side in the 33
clocks from the start of the upper pass, sharing the bit of the constant, and
the total is the sum of the two scaled bands, ready long before the sum pass
ends, so no clock is added to the measurement. The difference of the total and the
magnitude of S is the noise term in CORDIC units, and it is brought back to
LSB^2 with 2 / K^2 as 48,334 / 2^16, whose rounding scales only the noise
term. The three coherence tests compare the vectored magnitudes of S, U and
L with floor(9 x / 16) of the matching scaled energies x.

Jobs
----

Triggers
~~~~~~~~

Each written symbol of a carrier (S, R or data, current epoch) is one stream
position. A data symbol at position p triggers its data job when the symbol at
position p + 3 has been written and its measurement step has finished. The
last three data symbols of a frame are therefore triggered by the next frame's
S, R and D0. A passed rsearch_i whose frame and epoch match the carrier's last
written R triggers a reference job for that R. A failed one triggers nothing.

Jobs wait in one queue in trigger order (eight entries) and run one at a time.
The queue takes one entry per clock, a data trigger first when both come in
the same clock. job_queue_max_o is the highest number of waiting entries seen
since reset, not counting the running job. A job whose epoch is stale when it
reaches the head is discarded, and so is a job whose slot no longer holds a
written symbol.

Data job
~~~~~~~~

A data job for D_m of frame f reads the stored bins v = 0 .. 768 and, for each
grid position g with pilot phase r, up to two pilots of the frame:

- the earlier pilot from m_e, the latest symbol not after m with
  m_e mod 4 = r (m_e < 0 is the reference entry),
- the later pilot from m_l = m_e + 4, when m_e < m.

The weight of the later pilot is w = (m - m_e) / 4, so 1/4, 1/2 or 3/4 and 0
when the symbol carries the pilot itself. The later pilot is dropped
(w = 0) when m_l > N_D - 1 or its group stamp does not match, and the earlier
one is dropped (w = 1) when its stamp does not match, so a failed reference
holds the later pilot. When neither is valid the grid value is zero.

Each pilot from symbol n' is turned to symbol n by

.. math::

   \theta = (\Phi_n - \Phi_{n'}) + \operatorname{round}(k_g (T_n + 256 X_n - T_{n'}) / 4)

in 2^-16 turn with T in 8-fraction-bit samples and k_g = 3 g - 383, which
undoes the common phase, the slips and the measured drift between the two
symbols. X_n is the window correction of the next section, in whole samples,
and is zero for every symbol windowed after R's correction. The reference
entry uses T of R. The grid value is
G(g) = (1 - w) P_e e^(j 2 pi theta_e) + w P_l e^(j 2 pi theta_l).

The setup of a data job is pipelined over nine clocks, counted from the clock
that takes the queue head until the job waits for the read phase of the
symbol memory. The queue head is registered when it is taken, and its slot
is checked and Phi_n is looked up in the next clock. The four pilot phases
then pass three steps, one phase per clock: the pilot symbols m_e and m_l
with their stamp blocks, the lookups of their Phi, W and stamps, and the
differences and weights.

Windows placed before R's correction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first data symbols of an acquisition are windowed from the correlator's
detection alone. The framer steps out the error that R's measurement finds
only in the first period that starts after that measurement has been entered
(synchronization chapter, Timing loop). These windows keep the framer's 8
samples of extra lead plus the error of the detection, up to about 90 samples
in all after an early detection, and the interpolation sets are designed for
a window 16 samples before the useful part. iw_sync marks their
symbols with tag.uncorrected (internal streams chapter). Each of them is
interpolated as if its window had been placed from R. Its pilots and grid are
turned to a window X_n whole samples later, the frequency interpolation runs
on that grid, and the estimate is turned back by the same X_n, so h belongs to
the stored bins as for any other symbol.

When meas_o sends the from_ref pulse of the R of frame f, with delay D_R, the
estimator keeps for the carrier and the frame parity f mod 2 the placement

.. math::

   P_f = T_R - D_R - 4096 \pmod{2^{16}}

with T_R the tracked offset of that R (its win_offset) and D_R as sent, after
saturation. P_f is the tracked offset of a window that lies exactly 16
samples before the useful part by R's measurement, carried to the symbols of
frame f by the tracked offsets. It replaces the entry of frame f - 2. An R
whose from_ref pulse is not sent (a failed check, a stale epoch, a restart
while its job or its sum is under way) makes no entry.

A data job for D_m of frame f uses

.. math::

   X_n = \left\lfloor (P_f - T_n + 128) / 256 \right\rfloor

when the symbol's tag has uncorrected set and the entry of frame parity
f mod 2 holds frame f when the job is triggered. The sum P_f - T_n + 128 is
taken modulo 2^16 as a signed number, so X_n lies in -128 .. 127 samples. Every other data job uses X_n = 0. X_n enters the turn
theta of both pilots of every grid position and the turn back after the
frequency interpolation, and nothing else: the stored bins, the pilot table,
the continual-pilot measurements and meas_o do not change.

A restart clears both entries of the carrier, including an entry made in
the clock of the restart. A failed R search in acquire
restarts the carrier, so no window of that acquisition is turned. A failed R
check in track leaves no entry for its frame, and an uncorrected symbol of
that frame, which exists only when the first R's correction has not been
entered by then, keeps X_n = 0. The entry of an R is made at most about 250
clocks after its reference job ends, and that job is triggered by R's search
result and waits at most for the backlog of four aligned carriers, while the
data job of D0 is triggered only when D3 has been written, more than 13,000
clocks after R.

Stale estimates
~~~~~~~~~~~~~~~

The interface chapter defines when the estimate of a data symbol is stale
(under Output stream). The estimator finds it from the symbols it has written,
because a symbol dropped at the transform never reaches it.

Every stored symbol carries a gap count of two bits, kept by the measurement
step with the previous symbol of the carrier. R has count 0. A data symbol
D_m whose previous stored symbol belongs to the same frame takes the count of
that symbol, plus one unless that symbol is its predecessor (R for D_0,
D_(m-1) otherwise). A data symbol without a previous stored symbol in its frame
has count 1, because the frame's R is missing. The count is stored with
the symbol's phase and tracked offset. Two symbols of a frame have the same
count exactly when no symbol between them is missing, because a run of
missing symbols adds one and the symbols that a job compares are at most
three positions apart.

During the setup of a data job, pilot phase r is stale when one of the
following holds, with c the count of D_m:

- the earlier pilot is a data symbol (m_e >= 0) and its stamp does not match
  or its count differs from c,
- the earlier pilot is the reference entry and c is not 0,
- the later pilot is selected (m_e < m and m_l <= N_D - 1) and its stamp does
  not match or its count differs from c.

A reference entry whose stamp does not match while c is 0 comes from a
failed check of a written R and is not stale. The job is stale when any of
its four pilot phases is, and then every RE of the job carries the stale
bit (re_t.stale), which iw_eq turns into the gap flag of the symbol.

Frequency interpolation
~~~~~~~~~~~~~~~~~~~~~~~

Delays are counted from the start of the transform window, so a single-ray
channel lies at 16 samples, the window advance. The timing places the first
path there, so the sets below cover echoes up to 24, 48 and 112 samples after
the first path. Each set s has a centre delay
c_s. The grid is turned by the centre before the filter and the estimate is
turned back after it, so a row only has to pass delays within plus or minus
its half-width. For output bin v let g0 = floor((v - 1) / 3),
d = v - 1 - 3 g0 (0, 1 or 2) and k = v - 384. The estimate is

.. math::

   h(v) = e^{-j 2 \pi (c_s + X_n) k / 1024}
          \sum_{t=-5}^{6} c_{s,e,d}(t)\, G(g_0 + t)\, e^{j 2 \pi c_s k_{g_0+t} / 1024}

with the coefficient row chosen by the set s = cfg_i[c].interp_set, the edge
case e and d. The turn of the grid is added to both pilot angles, theta_e and
theta_l, as (c_s / 4) k_g mod 256 in units of 2^-8 turn, which is exact
because every centre is a multiple of 4 samples. In the middle of the band
all taps lie in 0 .. 255. For g0 = -1 .. 4 and g0 = 250 .. 255 one-sided rows
are used whose taps lie inside the grid. The rows and the turn table are
generated by scripts/gen_chest_tables.py and listed in
rtl/chest/iw_chest_tables_pkg.sv. Every grid value passes the rotator and
carries its gain of 1.6468, so the listed rows include the factor 1/1.6468.

.. list-table::
   :header-rows: 1

   * - Set
     - Taps
     - Centre c_s
     - Design
     - Noise gain
   * - 0
     - 2
     - 16
     - linear interpolation, linear extrapolation at the edges
     - 0.71
   * - 1
     - 12
     - 20
     - Wiener, delays uniform in 0 .. 40 samples, pilot SNR 30 dB
     - 0.22
   * - 2
     - 12
     - 32
     - Wiener, delays uniform in 0 .. 64 samples, pilot SNR 30 dB
     - 0.33
   * - 3
     - 12
     - 64
     - Wiener, delays uniform in 0 .. 128 samples, pilot SNR 30 dB
     - 0.51

The noise gain is the sum of the squared coefficients of a row, averaged over
the 768 active bins, that is the factor by which the filter scales white
noise on the grid. A Wiener row uses the grid positions g0 - 5 .. g0 + 6 that
exist, the nearest first up to the set's tap count, so the taps move inward
at the band edges. Coefficients have 14 fraction bits. The accumulated sum is
rounded by 12 bits, keeping two guard bits, and saturated to 18 bits. It is
then turned back by e^(-j 2 pi i / 1024) with i = (c_s + X_n) k mod 1024,
rounded by 16 bits and saturated to 16 bits. The factor is the table value
e^(-j 2 pi (i div 4) / 256) times the fine step e^(-j 2 pi (i mod 4) / 1024),
both with 14 fraction bits, and the product is rounded by 14 bits. The fine
steps are 16,384, 16,384 - 101j, 16,383 - 201j and 16,381 - 302j. Because
every centre is a multiple of 4, i mod 4 is (X_n k) mod 4, and the fine step
is 16,384 whenever X_n = 0.

Output
~~~~~~

A data job sends 768 REs in increasing v, skipping v = 384, one per clock with
one idle clock at DC. Each RE carries the stored bin y, the estimate h, the
pilot flag (scattered pilots of D_m and the continual pilots), the noise
variance and the job's stale bit. Its tag is the symbol's tag with kind D, first set at v = 0 and last
at v = 768. REs of two jobs never interleave. A data job takes about 820
clocks from start to its last RE, and the next job starts after it.

Reference job
~~~~~~~~~~~~~

A reference job reads the stored R bins in order (v = -4 .. 772, 777 clocks).
The R was stored with the old bin shift, so its subcarrier u sits at v = u +
q'. For every grid position, G_R(g) = Y_R(v_g + q') Z*(v_g) is written to the
carrier's entry of frame parity f mod 2 and block parity 1, one write in three
clocks. Z*(v_g) is applied as a rotation by the generated angle table, and the
CORDIC gain is removed by a constant shift-add of 1/1.6468. The job then
hands A to the measurement step for the from_ref pulse.

Restart and epochs
------------------

restart_i[c] clears the carrier's slot valid bits, pilot-group stamps, its
queued jobs, its pending triggers, the stored continual-pilot bins and phases,
the noise average and the placements of R, all in that clock. Bins, rsearch pulses and jobs of a
stale epoch are discarded where they arrive. A job that is already running
for the output finishes (iw_eq may have admitted it). Its slot is not
rewritten while it runs, because the restarted carrier writes its first new
symbol at least one symbol period later, and the slot pointer is not reset.

The engine compares a job's epoch with the carrier's current epoch when it
takes the job from the queue and again in the next clock, before the job sets
any stamp, so a restart in the clock after the pop drops the job. A reference
job whose carrier restarts while it runs goes on to its end but writes no
pilot and sends no sum. A reference sum whose carrier restarts while it waits
or while the CORDIC vectors it is vectored to the end and sends nothing. Its
from_ref pulse is decided in the clock after the pass, so a pulse of the old
epoch appears on meas_o at the latest in the clock of the restart and never
after it, and the sum changes no state of the new epoch.

Memory ports
------------

.. list-table::
   :header-rows: 1

   * - Memory
     - Form
     - Use
   * - symbol delay, 4 x 2,048 x 64
     - one-port
     - write on even clocks of a free-running toggle, read on odd clocks;
       a two-word write buffer takes the word that completes at the other
       phase
   * - pilot table, 4,096 x 32
     - two-port
     - job reads at most one per clock (two in three during a data job);
       one write per clock, reference job first, write side through the
       hold register
   * - continual-pilot store, 512 x 32
     - two-port
     - Word {carrier, set, pilot}. Sets 0 to 4 hold R's capture at the five
       shifts and set 5 the previous continual pilots. The port reads once
       per continual-pilot bin and serves the copy otherwise. Writes come
       from the capture first, then from the current pilot one clock after
       its read, then from the copy, whose word waits in a one-entry hold
       register while the port is taken.

The symbol memory is read by the running job only. A job reads a slot that
is not rewritten for at least two written symbols after its trigger, more than
4,000 clocks, which covers the job backlog of four carriers with aligned
frames.
