Synchronization (iw_sync)
=========================

iw_sync finds the synchronization symbol S of each carrier in the multiplexed
stream, removes the fractional frequency offset, cuts the stream into tagged
FFT windows, resolves the integer frequency offset on the reference symbol R
and closes the frequency and timing loops. All four carriers share one
datapath, and every carrier has its own state, selected by the slot of the
sample or by the carrier in a tag.

Sample indices n and j below count the valid samples of one carrier on
sample_i, starting at 0 with the first valid sample after the carrier's
restart. Arithmetic shifts (>>>) round toward minus infinity unless a
rounding is stated.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - clk_i, rst_ni
     - in
     - logic
     - clock and active-low asynchronous reset
   * - sample_i
     - in
     - mux_sample_t
     - multiplexed stream from iw_ddc, carrier c in slot c
   * - cfg_i
     - in
     - carrier_cfg_t [4]
     - applied configuration
   * - plan_i
     - in
     - fe_plan_t [4]
     - stage plans, only ok is used
   * - restart_i, epoch_i
     - in
     - logic [4], epoch_t [4]
     - restart pulses and current epochs
   * - bin_i
     - in
     - bin_t
     - tap of the FFT output
   * - meas_i
     - in
     - track_meas_t
     - loop measurements from iw_chest
   * - sym_o
     - out
     - sym_sample_t
     - framed, derotated and tagged windows
   * - bin_shift_o
     - out
     - bin_shift_t [4]
     - bin shift q per carrier
   * - rsearch_o
     - out
     - rsearch_t
     - integer offset result, one pulse per R
   * - status_o
     - out
     - sync_status_t [4]
     - carrier status
   * - frame_detected_o, rsearch_fail_o, lock_loss_o, slip_o, data_start_o,
       restart_req_o
     - out
     - logic [4] each
     - event pulses, one clock each

Delay lines
-----------

Each carrier has a 1,024 x 32 one-port RAM that holds its last 1,024 samples
at full width. When sample n arrives, the RAM is read at the addresses of
samples n - 1,024 and n - 512 and then written with sample n, in the three
clocks after the sample's slot. The sample n - 1,024 feeds the framer, so the
framed stream runs exactly 1,024 samples behind the correlator. This delay
gives the detector time to finish before R arrives at the framer.

Correlator
----------

The correlator works on samples rounded to 12 bits,
r[n] = sat12((x[n] + 8) >>> 4) per component, where x is the 16-bit sample.
Samples from before the carrier's restart count as zero. For every valid
sample n it updates two exact running sums:

.. math::

   P[n] = \sum_{m=n-511}^{n} r[m]\, r^*[m-512], \qquad
   E[n] = \sum_{m=n-1023}^{n} |r[m]|^2

P is 35 bits signed per component and E is 34 bits unsigned. For S the phase
of P is pi times the carrier frequency offset in subcarrier spacings, and
|P| reaches E/2 on the plateau.

One set of adders serves the four carriers in turn. The sums of a sample's
carrier are read one clock before the add, so the carrier select is not in
the adder path. This needs samples of one carrier to be at least four clocks
apart, which the multiplexed stream guarantees, because then the sample in
the adder never writes the sums that are being read. The rule is asserted at
the input (sample_spacing_a) and at the read (sum_spacing_a). A restart in
the clock of the read gives zero sums.

Metric and threshold
~~~~~~~~~~~~~~~~~~~~

The detector compares the normalized correlation magnitude |P| / (E/2) with
the threshold t = det_threshold / 65,536. The comparison is made without a
divider on normalized values:

#. k = max(bitlen(E) - 16, 0), where bitlen is the position of the leading
   one plus one and bitlen(0) = 0.
#. E' = E >> k, P' = P >>> k per component.
#. T = (E' x det_threshold) >> 16.
#. Sample n is eligible when n >= 1,023, E >= 65,536, the older half holds
   enough energy, 8 E_old >= 3 E_new, and 4 (P'_re^2 + P'_im^2) >= T^2.

For E < 65,536, including E = 0, k is 0, so E' = E and P' = P. Such a
sample is never eligible, but an open run still filters its P' (plateau rule
below). Because |P| <= E/2, P' fits 17 bits signed at every k.

E_new is the energy of the newer 512 samples of E and E_old = E - E_new. When
S follows silence, the older half holds less energy than the newer one while
the plateau builds up, and the normalized metric would cross the threshold
about 66 samples earlier than after data. The balance condition makes the
leading edge, and with it the first sample of the smoothed power, start
where it starts after data, and it never binds when the two halves carry
signal of equal power.

A value of 0x6000 (t = 0.375) is recommended. Noise alone gives |P| / (E/2)
near 0.044, and S at 3 dB SNR gives about 0.6 on the plateau.

Plateau rule
~~~~~~~~~~~~

S has a 129-sample plateau followed and preceded by 512-sample slopes, so a
run of eligible samples is formed and the plateau center is found inside it.
Each carrier keeps one run:

- An eligible sample while no run is open opens a run with first = last = n.
- An eligible sample in an open run sets last = n.
- A run closes at the 64th consecutive sample that is not eligible. It is a
  detection if last - first >= 63 and the peak defined below lies no more
  than 727 samples before the closing sample. The estimated plateau center
  is c = peak - 72.
- A run is abandoned without a detection when n - first reaches 1,535. A
  constant tone would otherwise hold a run open forever.
- A run gives a detection only if the 64 samples before its first sample
  were counted after the hold-off and none of them was eligible. A run that
  opens earlier is followed to its close as usual but gives no detection.

The peak is found on the correlation power smoothed by a first-order filter
over the samples of the run. With Q = |P[first]|^2 / 2 at the first sample and

.. math::

   Q[n] = Q[n-1] + \frac{|P[n]|^2 - Q[n-1]}{64}

for every later sample of the run up to the one before the closing sample,
eligible or not, the peak is the first sample at which Q is largest. For a
noiseless plateau between slopes of equal power, Q peaks 71 to 73 samples
after the plateau center, and the lag of 72 places c on the center. At 3 dB
SNR the lag is the same on average.

The filter starts at half the first sample's power because a filter that
has followed the rising slope stands at about half to three quarters of its
input. When the data before S is much stronger than S, the balance condition
and the threshold hold the run back until 70 to 170 samples before the
plateau center, where |P[first]|^2 is already close to the plateau's power.
A filter started at the full first power would often not rise above its
start, and c would come up to 161 samples early after data 20 dB stronger
than S. A filter started one step from zero would lag the plateau and come
up to 28 samples late there. Both figures are from the model of
``make test-model-detect``, run with its options --start 1 --shift-limit 2
and --start 0.015625. In a run that opens on the slope as usual, about 320
samples before the center, the start value has decayed by e^-5 at the peak
and does not move it.

The middle of the run, first + ((last - first) >> 1), is not used as the
center, because its two ends are threshold crossings on the slopes, where
the sum P holds the most terms that do not belong to S. After silence those
terms are zero, but after data the leading edge crosses where the random
product of the data with the first half of S happens to leave it, with a
standard deviation of 16 samples noiseless. The trailing edge follows S
with R, whose
product with S is the same in every frame and delays the crossing by 16
samples. The middle of the run after data is therefore 12 samples late on
average and up to 31 samples late noiseless, and up to 54 samples late at
3 dB SNR (the model of ``make test-model-detect``, run with its option
--centre middle). Near the plateau the foreign terms are few, and the
smoothed peak does not depend on the data before S.

In the RTL, |P|^2 is formed from P' of each sample and scaled by 4^(k - k_0),
where k_0 is the shift k of the run's first sample, so that a change of k
inside the run does not step Q. A difference k - k_0 outside -3 to +3 is
taken as the nearest end. Q is held in 32 bits without fraction, the
quantity filtered is |P'|^2 4^(k - k_0) / 64, rounded toward zero, the
start value is (|P'|^2 / 64) >> 1, and every step
(|P'|^2 4^(k - k_0) / 64 - Q) >>> 6 is rounded toward minus infinity. Because
|P| <= E/2 and E' < 2^16, |P'|^2 stays below 2^31, so the quantity fits Q at
k - k_0 = 3 without saturation. Q and
the peak are updated in a stage after the run logic. The run state, Q and
the peak of a sample's carrier are read one clock before the run logic, as
the running sums are (run_spacing_a). Both are safe because two samples of
one carrier are at least four clocks apart. The bound of 727 samples keeps
the age of a detection, n - c, below 800 samples.

The rule on quiet samples keeps a plateau that the hold-off cut from being
taken as whole. A run that opens at n = 1,023 has lost its start, and at
3 dB SNR the metric of a plateau whose leading slope straddles the hold-off
often crosses the threshold only a few samples after it. Such a run looks
whole, but the noise that kept its first samples below the threshold is not
balanced at its trailing edge, and the middle of the run lies late by half
the part of the plateau that was cut (33 to 63 samples in the directed
case, more for a longer cut). The smoothed peak of such a run is less
affected, because Q starts from a sum that is already on the slope, but it
is not where the peak of a whole run would be either. A run that opens
after 64 quiet samples is one that would also have opened if the carrier
had been running. A window that late makes R look like a shifted Zadoff-Chu
sequence, and the integer offset search would pass a wrong shift. The
carrier is detected on the next S instead. Every run after the first
follows at least 64 samples that were not eligible, because that is how the
run before it closed, so the rule binds only after a restart and after an
abandoned run.

For the fractional offset the run filters P' as it filters the power. With
F = P'[first] at the first sample of the run, one step of the filter from
zero, and

.. math::

   F[n] = F[n-1] + P'[n] - (F[n-1] \ggg 6)

per component for every later sample of the run up to the one before the
closing sample, eligible or not, the value of F at the peak sample is kept
for the fractional offset. P' is taken at its own shift k, without the
scaling by 4^(k - k_0). F is held in 24 bits signed and stays within
plus or minus 2^22, because |P'| < 2^16.

A sum of P' over the whole run would reach into the trailing slope, where P
pairs the second half of S with the start of R. R is the same in every
frame, so these products turn the angle by the same amount at every
detection. The frequency loop starts from zero at a detection and removes
such an error only over several frames, while the data symbols windowed
before that carry its intercarrier interference. With such a sum, single
data symbols of frame 0 of the noiseless two-ray carriers in
``make test-top-random`` and ``make test-top-random-more`` came to -37.90 to
-36.54 dB. The peak lies 72 samples after the plateau center, so the filter
holds mostly plateau samples there. The products with R reach only its last
8 samples, and the samples more than 136 samples before the peak, where P
pairs S with the data before it, keep less than e^-2 of the filter's weight
together. At 3 dB SNR the filtered value spreads no more than a sum over the
run would.

F starts one step from zero, so the first sample of the run counts no more
than any other. When the data before S is much stronger than S, the run
opens late on the slope, as described above, where P still holds products of
that data with S and its angle can be 0.06 spacings off. A start at
64 P'[first], the weight of a whole filter length, still counted as three to
six samples at the peak, and noiseless two-ray carriers after data 15 dB
stronger came up to 0.0021 spacings off in ``make test-sync-unit``.

Hold-off
~~~~~~~~

No sample is eligible before n = 1,023, so the sums are complete before the
first decision after a restart. While iw_ddc holds valid low after a restart,
n does not advance. With the plateau rule above, the first detection after a
restart comes from a run that opens at n = 1,087 or later.

Timing point
~~~~~~~~~~~~

The plateau center lies 959 samples after the first useful sample of S. The
detector places the framer 24 samples earlier than the estimate c, because
c spreads by about 10 samples (one standard deviation) at 3 dB SNR, and the
windows of R and of the data symbols that precede R's measurement must stay
clear of the next symbol. The framer therefore takes sample c + 41 as the
first sample of the R period, and R's window starts 40 samples before R's
useful part. The timing loop enters 16 of the extra 24 samples as a known
correction at R, so the period before the first data symbol is 1,168
samples and D0's window starts 24 samples before its useful part, as far as
the detection can tell. R's own measurement arrives two to four symbols
later, and the next period removes the rest of the error in one step,
including the 8 samples of lead that the first data symbols keep.

The double-precision model of the rule (``make test-model-detect``) gives
the following lateness of c, where a positive value shortens the lead of R
and of D0 by as many samples. Noiseless, c is 1 to 2 samples early after
data and 1 sample early after silence. At 3 dB SNR on a flat channel, over
200 trials each, c is 0.4 samples early on average after data, with 99 % of the trials no more
than 28 samples late and 5 trials more than 24 samples late, the latest 33. After silence the
mean is 0.5 samples early and 1 trial of 200 is 27 samples late. A trial
more than 24 samples late starts D0's window up to 6 samples into its
useful part, until R's measurement moves it. The earliest trials are 55 and
58 samples early, which leaves R's window 95 to 98 samples before its
useful part.

On the carriers whose S follows data of equal power, ``make test-sync-unit``
places R from 38 to 41 samples before its useful part, so D0 lies 22 to 25
samples before its useful part, clear of the next symbol and inside the
range where interpolation set 1 reaches -41 dB or better on a flat channel
(-51.5 dB at 16 and at 24 samples, -52.8 dB at 28, -45.9 dB at 32 and
-36.9 dB at 40, from scripts/gen_chest_tables.py). After data 10 to 23 dB
stronger than S, the same test places R 30 to 41 samples before its useful
part on the flat channel and 15 to 42 samples on the two-ray channel, where
D0's window then starts up to 1 sample into its useful part until R's
measurement moves it.

Fractional offset
~~~~~~~~~~~~~~~~~

The angle theta of the run's F at the peak is taken by a 16-iteration vectoring
CORDIC shared by the four carriers. Only a detection in search sends a
request, and theta is stored only while the carrier is in acquire, so a
result that arrives after a restart is dropped. Each iteration takes two
clocks, the variable shift in the first and the additions in the second, so
theta is ready 34 clocks after the CORDIC takes a request. Requests of
several carriers are taken in turn, which delays the last of four by at most
105 clocks more. A detection places the framer at position age + 87, and the age
n - c of a detection is below 800 samples, so more than 260 samples (1,040
clocks) remain before R's period starts. theta is in units of 2^-16 turn,
and the fractional offset is theta / 32,768 subcarrier spacings, unambiguous
from -1 to +1. It appears as status frac_offset. The derotator word is
W_frac = theta x 128 (2^-32 cycle per sample).

Framer
------

After a detection the framer counts the carrier's samples in periods of 1,152
(1,151 or 1,153 on a slip). Position p = 0 is the first sample of the cyclic
prefix. A window is the samples p = 112 to 1,135, 16 samples before the end of
the prefix, and every sample of a window leaves on sym_o. The other 128
samples of a period are dropped.

The frame is S, R and then n_data data symbols, where n_data is cfg_i.n_data.
The first period after a detection is R of frame 0, because the detected S
has already passed the framer. Frames follow without gaps, and the frame
counter wraps at 256.

A slip changes only the length of a framer period and never the stream that
the correlator reads, because the correlator is ahead of the framer. A slip
therefore cannot move a detection. A slip at the start of an S period in
track moves the expected position of the S check together with the window.
The period that a detection places ends without a step, because the loops
of the carrier are cleared at the detection and take no measurement before
track (placed_period_no_step_a).

.. list-table:: Tag of a framed sample
   :header-rows: 1

   * - Field
     - Value
   * - carrier
     - c
   * - epoch
     - epoch_i[c]
   * - kind
     - SymS, SymR or SymD
   * - frame
     - frame counter, 0 for the first frame after a detection
   * - data_index
     - m for data symbol D_m, 0 for S and R
   * - win_offset
     - -((tau - K) >>> 16) at p = 112, modulo 2^16
   * - bin_shift
     - 0, set by iw_fft
   * - uncorrected
     - set when the first R after a detection had started its window, and its
       from_ref measurement had not been entered, at p = 0 of the period
   * - first, last
     - set at p = 112 and p = 1,135

The window of every symbol is delivered while the carrier is in acquire or
track. data_start_o[c] is asserted with the first sample of each data symbol
on sym_o. In the restart clock of carrier c it is also asserted when the
first sample of a data symbol of the previous epoch reaches the output,
although the epoch compare keeps that sample off sym_o, because the events of
a restart clock are counted for the symbols before the restart (interface
chapter, Counters). A first sample of an older epoch that reaches the output
in a later clock asserts nothing.

A framed sample leaves on sym_o in the slot of its carrier, exactly 4,132
clocks after it arrived on sample_i, so sample j leaves 36 clocks after
sample j + 1,024 of the same carrier arrived.

Derotator
---------

Every sample that the framer counts is rotated by the carrier's phase
accumulator, a 32-bit register phi in units of 2^-32 turn:

.. math::

   \phi_j = \phi_{j-1} + W, \qquad y[j] = x[j]\, e^{-j 2 \pi \phi_j / 2^{32}}

phi is cleared at a detection. The word W = W_frac + freq_loop is summed a
clock ahead, loaded at p = 0 of every period and held until the next, so a
new word never takes effect inside a window. At a detection W_frac is loaded in time for p = 0 of
R, so all of R is derotated by the new word.

The rotation is a CORDIC with a quarter-turn pre-rotation by the two top bits
of the angle, followed by 16 micro-rotations (i = 0 to 15) on 21-bit values
with three fraction bits. The angle is the top 20 bits of -phi_j. The CORDIC
gain of 1.64676 is removed by a multiplication with 19,898 / 2^15, and the
result is rounded to 16 bits with saturation. The error against the exact
rotation is below 2 LSB per component.

States
------

.. list-table::
   :header-rows: 1

   * - State
     - Entered
     - Action
   * - off
     - restart with cfg enable low or plan not ok
     - nothing is produced; the carrier goes to search as soon as cfg enable
       is set and the plan is ok, which after an apply is a few clocks after
       the restart
   * - search
     - restart with cfg enable and plan ok, or from off as above
     - a detection pulses frame_detected and enters acquire
   * - acquire
     - detection
     - R and the data symbols are framed, R's integer offset is awaited
   * - track
     - R passes in acquire
     - S and R of every frame are checked, loops run

A restart of carrier c (restart_i[c], with cfg_i and epoch_i already new)
clears every state of the carrier, the bin shift and the status. restart_i is
registered before it reaches the state, so the clear takes effect one clock
after the pulse and the status shows the old carrier for that clock. No item
of the old epoch is passed on in between, because the epoch compares in the
correlator, framer and loops drop such items from the restart clock on. A
restart request (restart_req_o) stops the framer at once and leaves the
carrier in search, where it ignores detections until restart_i arrives.

Checks in track
~~~~~~~~~~~~~~~

S check. While the framer is in the S period of frame 1 or later, a run that
closes as a detection at sample n with age a = n - c passes the check when
abs(p - 63 - a) <= 96, where p is the framer position of sample n - 1,024.
The check fails when no run passed by p = 1,135. A pass pulses
frame_detected. The F of a passing run is not sent to the CORDIC, so theta,
frac_offset and W_frac keep the values of the detection that started
acquire, and in track only the frequency loop follows the offset.

R check. R passes when candidate 0 wins the integer offset search with the
margin. R fails when it loses, and also when no result for R has arrived by
p = 0 of the next S.

Only a passed R check sets the carrier's failure count to zero. A passed S
check leaves the count as it is, because the S check sees timing alone and a
carrier whose frequency has run off still passes it while every R check
fails. Every failed check, S or R, adds one, and a failure in track pulses
rsearch_fail only for R. When the count reaches fail_limit (0 acts as 1),
lock_loss and restart_req are pulsed together, and with rsearch_fail when an
R reached it. A failure does not change the framing or the bin shift.

A result that arrives after p = 0 of the next S is dropped, so a late R
counts as a failed R and never clears the count. Two failures of one carrier
never meet in one clock, because an integer offset result waits a clock when
it meets a sample of its carrier. A restart clears the count, and a check in
the carrier's restart clock is not counted. The count is 0 when track is
entered, because a detection clears it and the R that enters track passes.
A failed S check has no event or counter of its own, so a loss of lock can
follow fewer rsearch_fail pulses than fail_limit.

.. list-table:: Outcomes of the check rule in track, from frame 1 on
   :header-rows: 1

   * - Case
     - Count after each check
     - Lock lost
   * - R fails in every frame, S passes
     - one more after each R, unchanged after each S
     - at the R of frame fail_limit
   * - one frame faded from the start of its S, its S and R fail
     - 1 after its S, 2 after its R, 2 after the next S, 0 after the next R
     - at the faded S for fail_limit 1, at the faded R for 2, never for 3
       or more, which includes the reset value of FAIL_LIMIT
   * - one frame faded from inside its S, that S, its R and the next S fail
     - 1, 2 and 3, then 0 after the next R
     - as above for fail_limit 1 and 2, at the next S for 3, never for 4 or
       more
   * - S fails in every frame, R passes
     - 1 after each S, 0 after each R
     - at the first failed S for fail_limit 1, never for 2 or more

In acquire, a failed R search or a missing result at p = 0 of the next S
pulses rsearch_fail and restart_req.

Integer offset search
---------------------

The search runs on every R bin stream of a carrier in acquire or track with
the current epoch. The bins arrive as Y(v'), v' = -4 to 772. For each
candidate s in -4, -2, 0, 2, 4 the search forms segment sums over five
subcarriers and adds their squared magnitudes:

.. math::

   C_s(g) = \sum_{v = 5g}^{\min(5g+4,\,768)} Y(v + s)\, Z'^*(v), \qquad
   T_s = \sum_{g=0}^{153} |C_s(g)|^2

Z'(v) = round(2047 Z(v) e^{-j 2 pi 40 (v - 384) / 1024}), 12 bits per
component, with Z'(384) = 0. The ramp matches the 40-sample lead of R's window
at acquisition. In the RTL each product is summed at full precision,
C_s is taken >>> 12 to 18 bits, and T_s is accumulated in 44 bits. Each
complex product takes three real multiplications, c (a + b) - b (c - d) and
c (a + b) - a (c + d) for Y = a + jb and Z' = c + jd, with c + d and c - d
formed once as the reference enters the taps. The reference table is read
in a clock of its own, because its decoder has hundreds of loads. The segments of the five
candidates end in different clocks, so one squarer and one score adder serve
all of them. The squared magnitude is summed in its own clock before it is
added to the score.

The winner is the candidate with the largest T (the lower s on a tie), and
the check passes when T_best >= 2 T_second. The result leaves on rsearch_o
18 clocks after R's last bin on bin_i, with the carrier, epoch and frame of R.

.. list-table:: Result
   :header-rows: 1

   * - State
     - pass
     - shift
     - Effect
   * - acquire
     - margin met
     - winner
     - q += shift, enter track
   * - acquire
     - margin missed
     - 0
     - rsearch_fail, restart_req
   * - track
     - candidate 0 won with the margin
     - 0
     - failure count cleared
   * - track
     - otherwise
     - 0
     - rsearch_fail, failure count raised

bin_shift_o changes in the clock of the rsearch_o pulse.

Margin
~~~~~~

dv/sync/rsearch_margin.py models the search in floating point at 3 dB SNR,
with the fractional estimate error and window placements from -24 to 104
samples before the useful part, which covers the spread of the detection
at 3 dB SNR. Over 300 trials per case none picked a wrong shift.

.. list-table::
   :header-rows: 1

   * - Offset (spacings)
     - Flat, min margin
     - Two-ray, min margin
   * - -4
     - 4.64 dB
     - 4.22 dB
   * - -3
     - 4.88 dB
     - 4.19 dB
   * - 0
     - 4.83 dB
     - 4.14 dB
   * - +3
     - 4.55 dB
     - 4.11 dB
   * - +4
     - 4.65 dB
     - 4.45 dB
   * - uniform -4 to +4
     - 4.70 dB
     - 4.29 dB

Tracking loops
--------------

The loops take meas_i pulses of carriers in track whose epoch is current.
A shift value of 15 disables its path. Every sum wraps at its width.

Frequency loop
~~~~~~~~~~~~~~

For a measurement with from_ref low, e = phase_inc (2^-16 turn per symbol) is
scaled to the word as u = e << 6, a gain of 1.125 against the exact
2^16 / 1,152:

.. math::

   I \leftarrow I + (u \ggg k_i), \qquad F = I + (u \ggg k_p)

with k_i = freq_ki_shift and k_p = freq_kp_shift. F is freq_loop (32 bits).
Because a measurement arrives two to four symbols after its symbol, k_i of 3
or more is needed for stability. A value of k_i = 4 with the proportional
path off is recommended.

Timing loop
~~~~~~~~~~~

The loop keeps tau, the delay of the signal behind the current window, and
rho, the drift in samples per symbol, both in 32 bits with 24 fraction bits.

- At p = 0 of every period the predicted delay tau + rho decides a window
  step s, and then tau += rho - s. With w = floor(tau + rho + 0.5), s is
  zero while -0.5 <= tau + rho < 0.5, plus or minus one (a slip) while
  |w| < 12, and w clipped to plus or minus 96 otherwise. In the first
  period that starts after the correction of the R that follows a
  detection has been entered, s is w clipped to plus or minus 96 whatever
  its size. A positive s makes the period 1,152 + s samples and moves the
  window s samples later. Any non-zero step pulses slip_o.
- The step after the first R removes the error that its measurement finds
  in one period, instead of one sample per symbol, so every data symbol
  that starts after the measurement is windowed in place. The error after a
  detection is often close to twelve samples (11 to 12 on the two-ray
  channel), and a threshold on its size alone would let a fraction of a
  sample decide between one step and eleven slips. Sampling drift alone never reaches twelve samples
  between two R measurements, so in track only single slips occur, and an
  error under twelve samples from a later R is removed by single slips on
  consecutive periods. A step of up to 96 samples keeps the window start
  (p = 112) inside the next period and the FFT load within its bound,
  because a period of 1,056 samples is still 4,224 clocks.
- At p = 112 of R, tau is saved as tau_R. At p = 112 of the R that follows a
  detection (the carrier is in acquire), tau and K are first raised by 16.0,
  so tau_R includes that part of the framer's extra lead, and the step at the
  end of that R period is +16.
- A measurement with from_ref low and delay d (8 fraction bits) gives
  err = -(d << 16), then rho += err >>> time_ki_shift and
  tau += err >>> time_kp_shift. iw_chest has already removed the window
  offset difference of the two symbols, so d is the error of the prediction.
- A measurement with from_ref high gives
  corr = ((-d - 4,096) << 16) - tau_R, then tau += corr and K += corr. After
  a detection, corr is the detection's own error plus the 8.0 of the
  framer's lead that was not entered.

iw_chest reports delays as phase slopes, so a later signal reads negative and
a window 16 samples early reads -16.0 (-4,096). K is the sum of the
corrections from R. It is left out of win_offset, because such a correction
changes the estimate and not the window, which moves only through the slips
that follow.

The variable shifts of a measurement take a clock of their own, so tau, rho,
I and F change three clocks after the meas_i pulse. The epoch is compared
only on entry, because a restart that arrives while a measurement is in
flight clears the carrier one clock after the update. The step
tau += rho - s is applied one clock after the period start reaches the
loops, with rho read at its arrival. A step and a measurement of one carrier
in the same clock are both applied. These delays are small against the two
to four symbols that a measurement already lags its symbol.

A step moves the window and tau by the same amount, win_offset follows it,
and iw_chest removes it from later measurements, so neither loop sees a
jump. win_offset is the negative of tau - K because tau is the delay of the
signal behind the window, while win_offset counts the window's own delay. Recommended shifts
are 2 for time_kp_shift and 6 for time_ki_shift.

Sampling clock offset
~~~~~~~~~~~~~~~~~~~~~

A sampling clock offset of eps moves the signal by 1,152 eps samples per
symbol (0.0576 at 50 ppm), and the window follows it by single slips. With
time_ki_shift of 6, rho takes about 100 data symbols to converge, and until
it has, win_offset misses part of the drift between two symbols. The interpolation
of iw_chest therefore turns pilots by its tracked offset, which adds the
measured delay changes to the window offset differences (channel estimator
chapter), and the loop only decides where the window lies. Without the
tracked offset a carrier at 50 ppm loses about 10 dB of EVM on the last data
symbols of a frame, whose pilots are held from three symbols earlier.

The reference for a carrier with a sampling clock offset is a receiver with
exact timing, frequency and channel (dv/model/iwmodel/ideal_rx.py). Its
windows lie 16 samples before the true useful parts, the residual carrier is
removed exactly, and each bin is divided by its exact diagonal term, so its
EVM is the floor set by the intercarrier interference of the offset and by
any channel noise. The EVM of a carrier within the specified offset of
+-50 ppm is to be no more than 1 dB above that floor.

Fades
~~~~~

A data symbol sends a loop measurement only when its continual pilots and
those of the last measured symbol pass the coherence test of iw_chest, and
its delay only when both bands pass (channel estimator chapter,
Measurements). During a fade the loops therefore receive nothing, apart from
noise alone that passes twice in a row, about once in 150,000 pairs, and I,
F and rho keep their values, because they change only on a measurement. The
first measurement after the signal returns is that of its second pair. The framer goes on framing, and the step
at every period start still adds rho to tau, so the windows follow the held
drift and the derotator the held frequency. The S and R checks of the faded
frames fail and count. When the signal returns before the count reaches
fail_limit, R passes with the held frequency and clears the count, and the
loops go on from their held values. A fade of one frame fails two checks when
it starts with an S and three when it starts inside one, so a carrier keeps
its lock through every fade of up to one frame at fail_limit 4 or more, and
through one that starts with an S at fail_limit 3. A fade that fails
fail_limit checks before an R passes loses lock, and the carrier acquires
again after the restart that restart_req asks for.

Status
------

.. list-table::
   :header-rows: 1

   * - Field
     - Content
   * - state
     - off, search, acquire or track
   * - frac_offset
     - theta of the detection that started acquire (S checks in track leave
       it), 2^-15 spacing
   * - int_offset
     - bin shift q
   * - freq_loop
     - F, 2^-32 cycle per sample
   * - time_loop
     - rho >>> 8, samples per symbol with 16 fraction bits, saturated

Events
------

.. list-table::
   :header-rows: 1

   * - Event
     - Pulsed when
   * - frame_detected
     - a detection in search, or a passed S check in track
   * - rsearch_fail
     - R failed or its result is missing, in acquire or track
   * - lock_loss
     - the failure count reached fail_limit in track
   * - slip
     - a period of 1,151 or 1,153 samples starts
   * - data_start
     - the first sample of a data symbol is on sym_o, or reaches the output
       in the carrier's restart clock
   * - restart_req
     - together with lock_loss, or on an R failure in acquire

Verification
------------

The unit testbench (dv/sync/tb_sync.sv) feeds the multiplexed stream from
dv/sync/gen_sync_stim.py, written from the waveform chapter, with white noise
at the stated SNR over the whole 19.2 MHz band (SNR defined within the 768
active subcarriers). It captures the framed windows, transforms R in
floating point with the 2^-5 scaling of the FFT and returns the bins on
bin_i. A carrier counts as detected when frame_detected is seen, R's window
starts within 64 samples of its nominal place 40 samples before the useful
part, the integer offset check passes and the total offset
(shift + frac_offset / 32,768) is within 0.06 spacings of the true one, or
within 0.002 spacings for a carrier without noise. The tighter bound keeps
the intercarrier interference of the frequency error, (pi e)^2 / 3 for an
error of e spacings, 10 dB under the -38 dB EVM target.

.. list-table::
   :header-rows: 1

   * - Target
     - Test
     - Result
   * - detection, fractional and integer offset at 0, +-3, +-4, 0.3, -1.7,
       2.5 spacings, flat and two-ray, framed symbol sequence, S check in
       track, derotation within 1.31 LSB in magnitude, a missing R result in
       acquire and in track, failure limits 0, 1 and 2
     - ``make test-sync-unit``
     - 44 of 44 carriers
   * - total offset of the 31 carriers without noise within 0.002 spacings,
       27 of them after data 10 to 23 dB stronger than S and 12 of these on
       the two-ray channel, 24 of them chosen from 32 seeds each as the one
       whose P at the first sample of the run is furthest off
     - ``make test-sync-unit``
     - largest error 0.0013 spacings (0.0021 and 2 of 31 over the bound
       with F started at 64 P'[first], 0.0098 on the first seven with a sum
       of P' over the whole run)
   * - the 16-sample step before D0, one 8-sample step after the first R
       correction, then eight single slips after a second 8-sample R
       correction a period later, on S and on R, with win_offset following
       every step and no jump of the loop status
     - ``make test-sync-unit``
     - passed
   * - at least 99 % detection at 3 dB SNR over 400 seeded trials, half of
       them on the two-ray channel, misses listed
     - ``make test-sync-detect``
     - 100.00 % (400 of 400); R's window 1.8 samples late on average, from
       63 samples early to 30 late, and 20 of 400 more than 24 samples
       late; total offset at most 0.0353 spacings off (0.0352 with F started
       at 64 P'[first], 0.0401 with a sum of P' over the whole run)
   * - the detection rule in double precision: noiseless after data on the
       frames of 100 case seeds and after silence, no center more than 24
       samples late; at 3 dB SNR after data and after silence, 200 trials
       each, printed and not judged
     - ``make test-model-detect``
     - noiseless 1 to 2 samples early; at 3 dB after data 0.4 early on
       average, 55 early to 33 late, 5 of 200 more than 24 late; after
       silence 0.5 early on average, 58 early to 27 late, 1 of 200
   * - integer offset margin in floating point
     - ``make test-sync-rsearch-margin``
     - 4.11 dB minimum
   * - a first S whose leading slope straddles the end of the hold-off at
       3 dB SNR, on four carriers whose first run opens 1 to 63 samples
       after the hold-off with its middle 32 or more samples late; no
       detection from that run, and the next S detected with R's window
       within 4 samples of a double-precision model of the metric and the
       plateau rule
     - ``make test-sync-cut-plateau``
     - 4 of 4 carriers, middles of the cut runs 33 to 63 samples late, R's
       window at the model's sample
   * - the directed frames run twice, with a single slip at the start of
       S in frame 1 and without the reference measurements that order
       slips; the S check passes after the slip, and the correlator finds
       every centre at the same sample in both runs
     - ``make test-sync-slip-on-s``
     - 42 carriers with a slip at S, 126 centres equal
   * - a restart of each carrier in the clock in which the first sample of
       its data symbol D1, D2 or D3 reaches the output; data_start in that
       clock, no sample on sym_o, no later data_start of the old epoch, and a
       new detection
     - ``make test-sync-restart-clock``
     - 4 of 4 carriers
   * - checks in track against the check rule: R failing while S passes
       (offset stepped by +2 spacings at S of frame 1) at fail_limit 0 to 3,
       a frame faded to noise at fail_limit 2 and 3, and every S from frame 1
       faded to noise at fail_limit 1 and 2, at 30 dB SNR, with lock_loss
       and restart_req pulsed together in the frame and at the rsearch_fail
       pulse that the rule gives, and no lock loss where it gives none
     - ``make test-sync-track-checks``
     - 8 of 8 carriers

The frequency loop, the timing loop with data measurements and the window
steps after a detection are not run in closed loop at the unit level. They
are exercised by the top-level tests, whose results are in the README. One
carrier at +50 and at -50 ppm with 30 dB SNR runs for 100 frames in
``make test-top-sco-100`` and for 1,000 frames in ``make test-top-sco-long``,
which is outside CI for its run time. Both print the EVM and the drift of the
output timing per block of 100 frames and fail on a lost symbol or a loss of
lock. ``make test-top-sco-floor`` compares the noiseless offset cases with
the ideal receiver.
