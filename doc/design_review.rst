Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had only
the requirements and the plan. Each finding below was shown with a failing
case, and the plan was fixed before design work started. A second reading of
the fixed plan gave the findings R1 to R4. The last column names the test or
run that covers the case, and the known-issues list says which of those are
not yet passing.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - The integer offset was to be found by differential correlation on the
       Zadoff-Chu R. Y(v) Y*(v+1) of a Zadoff-Chu sequence is a single tone,
       so every candidate scores alike and carriers either never pass the
       peak check or take a wrong shift.
     - high
     - Coherent sums of Y(v+s) Z*(v) over short segments for every candidate,
       squared and added. The root makes wrong candidates look like large
       time shifts, which the segment sums cancel.
     - ``make test-sync-rsearch-margin`` (every offset including exactly ±4 at 3 dB), ``make test-sync-unit``, ``make test-sync-detect``, ``make test-top-offsets``
   * - DR2
     - At an offset of 2.3 spacings (q' = 2) the stored common phase had the
       bin-shift rotation removed, so pilots of other symbols were rotated
       wrongly and EVM was near 0 dB.
     - high
     - Two phases per symbol: the loop increment without the bin-shift
       rotation and the cumulative phase for interpolation with it.
     - ``make test-top-offsets`` and ``make test-top-offsets-fractional`` (±2, ±3, ±4 and 2.3 spacings)
   * - DR3
     - R streams with q = 0 and the first data symbol with q = 2, so the
       R-to-D0 increment paired different subcarriers and the first three
       data symbols and the loops got a wrong phase.
     - high
     - R's continual-pilot bins are captured at all five candidate shifts
       and the set for q' is kept.
     - ``make test-chest-full`` (q' = 2 at acquisition) and ``make test-chest-rfail`` (q' = -2); at the top level the EVM of D0 to D2 is part of the frame average and is not printed apart
   * - DR4
     - A carrier restart 400 REs into an admitted symbol discarded the rest
       as stale, so a symbol without tlast joined the next one and the
       reservation leaked until every symbol was dropped.
     - high
     - The epoch is checked once, at admission, and an admitted symbol is
       delivered whole.
     - ``make test-eq`` and ``make test-top-restart`` (restart at RE 0, the middle RE and RE 767)
   * - DR5
     - The last three data symbols of a frame are triggered by the next
       frame's S, R and D0. A failed check, a loss of lock or a restart
       stopped the carrier and they vanished without count or flag.
     - high
     - A failed check in track keeps framing, only consecutive failures
       stop the carrier, and symbols discarded by a restart are counted and
       flag a gap.
     - ``make test-chest-rfail`` and ``make test-sync-unit`` (missed R in track, failure limits); a retune in a frame tail has no directed test yet
   * - DR6
     - An APB access in the first cycle after rst_ni rises completed while
       the synchronized reset still held the registers, so a write was lost.
     - high
     - pready_o is low while the internal reset is asserted.
     - ``make test-csr`` and ``make test-top-reset``
   * - DR7
     - The reference job was budgeted at 256 clocks, which needs a memory
       read and a pilot-table write every clock that the memory plan cannot
       give.
     - medium
     - The reference job reads R in order over 777 clocks and writes one
       table entry per three clocks; write-side pilots that meet it wait in
       a hold register; the job queue is sized for aligned frames.
     - ``make test-chest-full``, ``make test-top-four-aligned`` and ``make test-top-64-frames`` (job-queue high-water mark 4)
   * - DR8
     - A proof of the look-ahead allpass against a serial form of the same
       recursion cannot catch a^2 rounded apart from a, which leaks about
       -70 dB into the stopband.
     - medium
     - Every derived coefficient is the exact product of the quantized a,
       and a second proof with non-rounding widths compares the look-ahead
       section with the original serial allpass.
     - ``make formal`` front-end proofs; ``make test-fe-alias``
   * - DR9
     - Only data symbols are output, so the delivered rate is
       51.2 M x N_D / (N_D + 2) RE/s, not 51.2 M RE/s.
     - medium
     - The full grid of 51.2 M RE/s is processed, S and R are consumed
       inside, and the output path sustains 51.2 M RE/s.
     - ``make test-top-64-frames`` prints 51.14 M RE/s processed (from the frame counters) and 34.16 M RE/s of data REs delivered at N_D = 4
   * - R1
     - With root 128 of length 769 and a true shift of +4, candidate -2 is
       wrong by 6 subcarriers, whose product rotates by 768/769 turn per
       subcarrier, a time shift of 1.3 samples. The segment sums stay
       coherent and (+4, -2) and (+2, -4) tie.
     - high
     - Root 77, for which differences of 2, 4, 6 and 8 subcarriers look like
       shifts of 0.2, 0.4, 0.6 and 0.8 of a symbol, with segments of five
       subcarriers.
     - ``make test-sync-rsearch-margin`` and ``make test-top-offsets``
   * - R2
     - The timing loop integrates slope changes between adjacent data
       symbols and never measures the S and R periods, so at 20 ppm and
       N_D = 4 about 0.046 sample per frame stays uncorrected and the window
       leaves the prefix after a few hundred frames.
     - high
     - iw_chest measures the absolute window delay on every R that passes,
       from the phase slope of R times the conjugate Zadoff-Chu values, and
       the timing loop corrects its accumulator with it.
     - ``make test-sync-unit`` (an injected R correction is taken into the timing loop), ``make test-top-sco-100`` (100 frames at +50 and -50 ppm) and ``make test-top-sco-long`` (1,000 frames each, outside CI)
   * - R3
     - Held pilots were rotated for whole-sample slips only. At 20 ppm the
       pilots held for the last symbol of a frame are off by up to 0.16 rad
       at the band edge, about -25 dB EVM.
     - high
     - The window offset in the tag carries the timing loop's fraction, and
       every pilot is rotated by the full offset difference.
     - ``make test-chest-drift`` (20 ppm, held pilots) and ``make test-top-sco``
   * - R4
     - A failed R check in track left the next frame's reference entries
       from two frames earlier in the table, so D0 to D2 were equalized with
       an unrelated phase and normal reliability.
     - high
     - A failed check marks that frame's reference entries invalid, data
       jobs hold the later pilot, the common phase restarts at D0 and no
       R-to-D0 loop update is sent.
     - ``make test-chest-rfail`` and ``make test-sync-unit``

Findings after the first build
------------------------------

These cases were found in the built design by its tests, by a model sweep or
by reading the code. Each was fixed in the specification and the RTL unless
the last column says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR10
     - A plan whose stage-2 residual lies below 9.6 MHz or above 28.8 MHz
       puts part of the carrier's own mirror into the band that the DDC
       halfbands leave unprotected. At an 8.5 MHz residual the model gives
       -53.1 dB over the band and -48.2 dB on the outer 16 subcarriers, and
       the planner accepted such plans.
     - high
     - Stage 2 accepts residuals from an eighth to three eighths of its
       output rate only, and stage 1 takes the first filter after which
       stage 2 has a plan. Centres without a plan are listed in the front-end
       chapter.
     - ``make test-fe-planner``, ``make test-fe-sweep``, ``make fe-sweep``
       (every accepted centre on a 1 MHz grid, outside CI) and
       ``make test-top-residual``
   * - DR11
     - At the specified ±50 ppm clock offset the noiseless EVM was -23.4 dB,
       and -19 dB on the last data symbol of a frame, while the intercarrier
       interference alone is about -34 dB. Pilots were turned by window
       offset differences, which follow the timing loop's drift estimate,
       and that estimate takes about 100 data symbols to converge.
     - high
     - The interpolation turns pilots by a tracked offset, the window
       offset difference plus the measured delay change of every symbol
       pair. Offset cases are judged against a receiver with exact timing,
       frequency and channel.
     - ``make test-top-sco``, ``make test-top-slip-on-r``,
       ``make test-top-sco-floor`` (listed as failing at 1.6 dB above the
       floor) and ``make test-top-sco-long``
   * - DR12
     - With a stage-1 bandpass followed by a stage-2 lowpass, the bandpass
       image and the halfband alias land on one output frequency and add, so
       the chain gave 72.79 dB against 74 dB.
     - medium
     - The fourth-band stopband beyond 3/8 is weighted three times in its
       design, the halfband is quantized by exhaustive search, and the
       filter generator computes all nine chains.
     - ``make test-fe-alias-chain`` and ``make fe-filters``
   * - DR13
     - The first data symbol after a detection was windowed at R's lead of
       40 samples before R's correction arrived, so it reached -36.8 dB.
     - medium
     - The timing loop enters 16 samples of the detection lead at that R,
       so the first data symbol is stepped 16 samples.
     - ``make test-sync-unit`` and every noiseless top-level case, whose
       checker now fails any single data symbol above the target
   * - DR14
     - With the job setup pipelined, a reference sum waited in its one-entry
       register until no symbol was written and no measurement pending,
       which can take about 840 clocks, while the next reference job's sum
       can follow 804 clocks later, so a sum was lost after a retune.
     - high
     - The sum is vectored whenever the CORDIC is free (about 180 clocks at
       most), the job epoch is checked again in the clock after the pop, and
       a reference job of a restarted carrier writes no pilot and sends no
       sum.
     - ``make test-chest-refsum`` and ``make test-top-retune``
   * - DR15
     - One R capture served all carriers, so another carrier's R streaming
       before a search result overwrote the values the result selects. This
       was asserted, not handled.
     - medium
     - Every carrier has its own capture in one two-port store.
     - ``make test-chest-rback`` and ``make test-top-r-back-to-back``
   * - DR16
     - In-flight events in a carrier's restart clock were not counted, the
       gap flag after a transform drop went on an older symbol, and the
       configuration-error interrupt fired only on a rising plan error.
     - low
     - Events of a restart clock belong to the symbols before it, gap
       marks are kept per in-flight place, and the interrupt is raised on
       every restart whose new plan has a plan error.
     - ``make test-csr``, ``make formal-csr-carrier``,
       ``make test-sync-restart-clock``, ``make test-top-restart-clock`` and
       ``make test-top-cfg-err``
   * - DR17
     - The loop increment took the window distance of two symbols as the
       difference of the floors of their window offsets, without the wrap at
       256 samples. When the offset crossed ±128 samples the increment was
       off by half a turn for a bin shift of 2, and the drift fraction in
       the offset missed a slip once per slip cycle.
     - medium
     - The distance uses the offset difference taken modulo 2^16 and
       rounded to whole samples.
     - ``make test-chest-wrap`` (fails on the old form with a worst error of
       32,767, passes with 3 units of 2^-16 turn)
   * - DR18
     - At ±50 ppm the four-tap rows of set 1 (noise gain 0.57) lost 1.5 dB
       against the receiver with exact timing and channel, above the
       1 dB margin.
     - medium
     - Twelve-tap rows designed about each set's centre delay, with the grid
       turned before the filter and the estimate turned back after it (set
       1 noise gain 0.22). Reviewed again (H rows below).
     - ``make test-top-sco-floor``, ``make test-top-interp-sets`` and
       ``make test-chest-flat``
   * - DR19
     - With S after data, the middle of the run was 12 samples late on
       average, 31 noiseless and 54 at 3 dB at worst, so D0's window
       overlapped the next symbol until R's correction (-21.96 dB on D0 after
       a re-acquisition).
     - high
     - The centre is taken from the peak of the correlation power smoothed
       by a first-order filter of 1/64 over the run, less a lag of 72
       samples, with a peak-age bound of 727 samples. Reviewed again (J rows below).
     - ``make test-model-detect``, ``make test-top-reacquire`` and
       ``make test-sync-detect``
   * - DR20
     - The correction after a detection lies near the 12-sample threshold
       (11.1 samples on a two-ray channel), so a fraction of a sample chose
       between one step and eleven slips, and under load the slips started
       late and left the first data symbols up to eleven samples off.
     - medium
     - The first period after the correction of the first R following a
       detection steps the whole rounded error, clipped to ±96. Reviewed
       again (K rows below).
     - ``make test-sync-unit`` and ``make test-top-random-reduced``
   * - DR21
     - The first data symbols of an acquisition are windowed from the
       detection before R's timing measurement takes effect. On a noiseless
       two-ray channel D0 and D1 started about 7 samples off, the echo left
       set 1's range and the carrier reached -35.8 dB (random seed 186).
       Early detections at 3 dB SNR put the channel up to about 80 samples
       into the window.
     - high
     - iw_sync marks such windows (tag.uncorrected), and the estimator
       interpolates them as if placed from R: pilots and grid are turned
       X_n whole samples, and the estimate is turned back by the same X_n.
       Reviewed again (L and F rows below).
     - ``make test-chest-early``, ``make test-top-first-symbols``,
       ``make test-top-random`` and ``make test-top-random-reduced``
   * - DR22
     - The stage-1 look-ahead loop constant was the exact square of a 14-bit
       coefficient, about a dozen partial products and a 50-bit sum in a
       one-clock loop. Two attempts left the loops 1.25 ns over the clock.
     - high
     - The halfband coefficients are chosen for short canonic-signed-digit
       loop constants, the loop sum keeps six guard bits with the low digits
       floored, synthesis maps at the slow corner with Kogge-Stone carries.
       Reviewed again (L rows below).
     - ``make synth-unit SYN_UNIT=fe``, ``make fe-filters``,
       ``make test-fe-alias``, ``make test-fe-alias-chain`` and the fe
       proofs of ``make formal``
   * - DR23
     - The APB response was combinational. pslverr_o came from penable_i
       through two gates and missed setup by 0.623 ns in the timing of the
       whole netlist, prdata_o was the read multiplexer addressed by paddr_i,
       and pready_o followed rst_ni.
     - medium
     - The read word and the error response are sampled at the edge that
       ends the setup phase and held through the access phase, and pready_o
       is a flop that rises in the first clock after the internal reset.
       Writes and clears act when the transfer completes. Reviewed again
       (M rows below).
     - ``make test-csr``, ``make test-top-regs``, ``make test-top-reset``,
       ``make gate-x-csr``, and the count of paths from input to output
       ports in ``make synth-unit`` and ``make synth``
   * - DR24
     - The iw_fft netlist, started from unknown state, gave unknown bits on
       13 bins of carrier 1's first symbol, one every 64 clocks. The word
       was the last place of stage 7's four-word delay, which has no reset
       and which the RTL does not use in the first half of a block. The
       and-or-invert cells of one select take it both direct and inverted,
       so the gate simulation gives X where the logic gives a value.
     - low
     - A pessimism of the gate simulation, not a design fault. The
       butterflies now write zeros into their delays on idle clocks, so no
       word from before the first symbol remains.
     - ``make gate-fft`` (one whole symbol of each of the four carriers)
   * - DR25
     - A valid output that depends on a RAM word never written since reset
       goes unseen in the two-state RTL simulation, whose arrays start with
       random values that the model cannot predict but that may by chance
       be harmless.
     - medium
     - The RAM simulation models read such a word as fresh pseudo-random bits
       under the plusarg +iw_ram_unwritten and count the reads. Every unit
       test with a RAM, a four-carrier top-level case and the 64-frame case
       run in that mode and compare with the model.
     - ``make test-ram-check`` and the ``-unwritten`` targets of the test plan
   * - DR26
     - D0 to D2 of frame 0 on noiseless two-ray carriers reached only -36.48
       to -37.44 dB (random seed 6, carriers 0 and 1), gaining about 2 dB in
       each frame. The detector summed the correlation over the whole run,
       including its trailing slope where the second half of S meets the
       start of R, so the starting frequency was 0.005 spacings off in every
       frame and the frequency loop needed several frames to remove it.
     - high
     - The correlation is filtered like the power and taken at the smoothed
       peak. Reviewed again (M rows below).
     - ``make test-sync-unit`` (0.002 spacings on noiseless carriers),
       ``make test-top-random``, ``make test-top-random-more``
   * - DR27
     - The interface gave no decimation phase of a carrier, so the
       double-precision receiver ran an ideal front end whose delay differed
       by a fraction of a sample. Before R's correction its windows could lie
       one sample from the design's, and D0 of a two-ray carrier then
       differed by about 1.5 dB.
     - medium
     - The interface chapter states each carrier's sample instants, phase,
       delay and validity after a restart (Carrier sample timing), and the
       receiver forms its samples there with the chain's own response.
     - ``make test-top-phase``, ``make test-model``, ``make test-top-random``
   * - DR28
     - The 0.3 dB margin to the double-precision receiver, given for 30 dB
       SNR, was applied to noiseless random carriers, where it failed seeds
       151 and 170 with a design error of about -51 dB.
     - low
     - A noiseless random carrier is held to -38 dB in every data symbol
       when it has no clock offset, and to a design error within the noise
       budget's share of the stages (Noise budget, Total). Noisy carriers
       keep the 0.3 dB margin.
     - ``make test-top-random``, ``make test-top-random-more``
   * - DR29
     - The memory check saw only arrays. The delay lines of iw_ddc_hb2
       (5,052 bits of flops in the module) became packed vectors and left
       the list of arrays in flops empty, so storage over the 4,096-bit
       limit passed unlisted.
     - medium
     - ``make elab`` and ``make synth`` classify every flop of the elaborated
       design that shifts within its register group or is written through
       an address, packed or unpacked, and fail on a module over the limit
       unless each group is listed with its reason. iw_ddc_hb2 and
       iw_chest_jobs are listed.
     - ``make elab`` (fails on a copy with a listed group removed),
       ``make synth``
   * - DR30
     - Layouts were estimated at 3.4 to 6.6 hours for iw_eq and 4.9 to 10
       hours for iw_fft from one measured layout, without the time of each
       flow step, so it was not known where a layout spends its time.
     - low
     - ``make pnr-report`` prints the wall and processor time of every flow
       step. The iw_eq layout took 2 h 10 min, of which pin access 35
       minutes, and iw_csr 1 h 05 min. No option of the flow was changed,
       because its routing, antenna and hold steps are what sign-off checks.
     - ``make pnr PNR_UNIT=eq``, ``make pnr PNR_UNIT=csr``,
       ``make pnr-report``
   * - DR31
     - One carrier at -14 dBFS with 3 LSB RMS of white converter noise (about
       145 LSB^2 per bin, pilot SNR about 50 dB) read NOISE_VAR 6 where
       about 170 was expected, and 0 at -12 dBFS, so every reliability was
       too high or 255. The magnitude of S was scaled back with 2 / K^2 at
       16 fraction bits, 8.2e-6 too large, and the products were rounded by
       6 bits and the band sums shifted by 2 bits before the CORDIC, which
       floored every micro-rotation. At that SNR the noise term is about
       1e-5 of E_n + E_(n-1), so these errors cancelled it.
     - high
     - The products enter the CORDIC whole with two guard bits, each
       micro-rotation rounds, the energy sum is scaled by K^2 / 2 into
       CORDIC units before the difference is taken, and only the small
       noise term is scaled back. NOISE_VAR is within 1 LSB^2 of the
       estimator from -24 to -12 dBFS and 0 to 145 LSB^2 per bin.
     - ``make test-chest-noise``, ``make test-top-noise-var``,
       ``make test-top-noise-sweep``
   * - DR32
     - A carrier in track, silent for one frame, then back with the same
       timing. The data symbols of the silent frame still had a previous
       symbol and sent loop measurements of zero or noise (a zero vector
       vectors to the sum of the arctangent table), so the frequency loop
       moved by up to 0.56 spacings. Every later R check failed, but each
       passed S check cleared the failure count, so the carrier stayed in
       track and delivered wrong, unflagged symbols for good.
     - high
     - A data symbol sends its loop measurement only when
       2 |S| > 9/16 (E_n + E_(n-1)), so during a fade the loops hold their
       values. Only a passed R check clears the failure count, and every
       failed check adds one, so a carrier whose R keeps failing loses lock
       at fail_limit.
     - ``make test-chest-fade``, ``make test-sync-track-checks``,
       ``make test-top-fade-a``, ``make test-top-fade-b``,
       ``make test-top-fade-c``, ``make test-top-fade-c-offsets``,
       ``make test-top-fade-long``

Review of the changes
---------------------

Eight rules changed after the first review: the window step of up to 96
samples after a detection (C1), the correlator's cut-plateau and energy
balance rules (C2), the 16-sample step before the first data symbol (C3),
the tracked pilot offset (C4), the planner's residual limit (C5), the counter
and flag rules (C6), the pipelined job setup with its restart rules (C7) and
the per-carrier R capture (C8). They were reviewed by one reviewer who read
only the requirements, the plan and a description of the eight rules. Each
finding was then checked against the specification and the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - F1
     - A window step of up to 96 samples, or the 16-sample step, between
       two symbols would leave a rotation of 2 pi D k / 1,024 in the
       continual-pilot products, so the noise estimate, the loop increment
       and the delay would be wrong.
     - high
     - None needed. The measurement removes the full window offset
       difference of the pair, slips, steps and fraction. The check found
       the wrap fault DR17 in the loop increment's distance instead.
     - ``make test-chest-drift`` and ``make test-chest-wrap``
   * - F2
     - The stated leads of 40 and 24 samples hold for an unbiased
       detection. With the centre estimate 16 samples late at 3 dB, R's lead
       is 24 and the first data symbol's 8 samples.
     - medium
     - None in the design. The first data symbol keeps 8 samples of margin
       at that bias, and a detection more than 24 samples late overlaps the
       next symbol (known issues).
     - ``make test-sync-unit`` (R placed 38 to 41 samples early after data of
       equal power, 30 to 41 flat and 15 to 42 two-ray after stronger data)
       and ``make test-sync-detect``
   * - F3
     - If R's tag carried the raised offset, the rotation between R's pilots
       and D0 to D2 would be 16 samples wrong.
     - high
     - None needed. tau and K rise together at R, so R's tag keeps the
       offset before the step, and D0's tag is 16 samples later.
     - ``make test-sync-unit`` (D0 equals R plus 16)
   * - F4
     - A data job triggered at the last bin of p + 3 would read p + 3's
       phase before its measurement is stored.
     - high
     - None needed. The trigger is the measurement's done pulse, in the
       clock in which the phase and offset are stored.
     - ``make test-chest-full``
   * - F5
     - At 50 ppm the interference of the offset alone limits the noiseless
       EVM to about -34 dB, so -38 dB cannot hold, and a receiver without the
       offset is not a fair floor.
     - high
     - The floor receiver is fed the same offset samples with exact timing,
       frequency and channel, and the noiseless target applies without a
       clock offset.
     - ``make test-top-sco-floor``
   * - F6
     - A carrier centred in one of the six 2.14 MHz windows has no plan,
       although the requirements say any carrier under 10 % of a stage's
       rate fits one filter.
     - high
     - None possible with three allpass sections per branch at 78 dB. The
       requirement and the filter order conflict, and the miss is listed.
     - ``make fe-filters``
   * - F7
     - An item of the old epoch reaching iw_eq or iw_csr after a restart
       could decrement the new count and make it underflow.
     - medium
     - None needed. Every event source is gated by the carrier's current
       epoch, and events of the restart clock go into the discard amount.
       A data symbol of the old epoch whose first sample reaches the
       synchronizer's output in the restart clock raises data_start there
       and is counted as discarded.
     - ``make test-csr``, ``make test-sync-restart-clock`` and
       ``make test-top-restart-clock``
   * - F8
     - A transform drop of a data symbol leaves the pilots that the symbol
       would have written unset, so its neighbours are equalized with
       entries from eight symbols earlier without a flag. A dropped R gives
       no gap flag at all.
     - medium
     - None. A transform drop cannot occur at the specified load. Listed in
       the known issues.
     - ``make test-fft-drop`` (drop and count only)
   * - F9
     - An apply that disables a carrier whose shadow centre has no plan
       raises the configuration-error interrupt.
     - low
     - CFG_ERR for a plan error is raised only when the applied
       configuration enables the carrier. The planner already gives a
       disabled carrier no plan error.
     - ``make test-csr`` (apply group) and ``make test-top-cfg-err``
   * - F10
     - At 3 dB SNR the metric can cross the threshold a few samples after
       the hold-off ends, so a plateau cut by the hold-off looks whole and
       the centre estimate is about 32 samples late.
     - medium
     - A run gives a detection only after 64 samples counted after the
       hold-off that were not eligible. A carrier whose first run opens
       within 64 samples of the hold-off is detected on the next S. This
       changes the plateau rule and was reviewed again (G rows below).
     - ``make test-sync-cut-plateau`` and ``make test-sync-detect``
   * - F11
     - The minimum time from R's last bin to D0's first bin is 823 clocks
       (R waiting 3,072 clocks, D0 none), not 3,831. The copy of about 50
       clocks could still overlap D0's first continual-pilot access if the
       result came that late.
     - medium
     - The channel estimator chapter gives 823 clocks. The search result
       comes within a few clocks of R's last bin, so the overlap is not
       reached.
     - ``make test-chest-rback``
   * - F12
     - The reference sum's wait is about 180 clocks rather than 175, and a
       sum already inside the CORDIC when its carrier restarts is not
       covered by the restart rule.
     - low
     - None. Listed in the known issues.
     - ``make test-chest-refsum``
   * - F13
     - The window step can also come in track, when R's measurement
       arrives. A step of -96 samples brings the delay-memory reuse margin
       to 4,983 clocks, below the plan's 5,000, which still covers the
       backlog of about 2,000 clocks.
     - low
     - The wording is corrected here. No change to the design.
     - ``make test-top-four-aligned``

The earlier integration changes C1 and C2 are part of this review.

Third review: plateau rule, restart clock and disabled carriers
---------------------------------------------------------------

Three rules changed after the second review: a run gives a detection only
after 64 quiet samples counted from the end of the hold-off (finding F10), a
data symbol of the old epoch whose first sample reaches the synchronizer's
output in the restart clock raises data_start and is counted as discarded,
and a restart that leaves a carrier disabled raises no configuration error
for its plan (F9). One reviewer read only the requirements and a description
of the three rules. Each finding was then checked against the specification
and the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - G1
     - If the quiet count were not cleared by an eligible sample, a run
       opening right after an abandoned run would count as preceded by 64
       quiet samples.
     - medium
     - None needed. The count is of consecutive samples that were not
       eligible, cleared by every eligible sample and at a restart, as the
       rule's wording says, and iw_sync_corr clears it so.
     - read in iw_sync_corr; no directed case of a run after an abandoned
       one
   * - G2
     - A restart in the middle of an open run could close it in the new
       epoch with a centre built from both epochs.
     - medium
     - None needed. A restart closes the carrier's open run without a
       detection.
     - read in iw_sync_corr; no directed case
   * - G3
     - An S whose run opens within 64 samples of the hold-off is detected
       one frame later, a dead zone after every restart.
     - medium
     - Stated in the synchronizer chapter (Hold-off). The detection
       campaign's trials were not redrawn, and its output is unchanged line
       for line.
     - ``make test-sync-detect``
   * - G4
     - The reason given for the rule understated the lateness of a cut run,
       which grows with the part of the plateau that was cut.
     - low
     - The synchronizer chapter's wording is corrected.
     - none needed
   * - G5
     - A sample counter that wraps would bring the hold-off back.
     - low
     - None needed. The counter stops at 1,024 until the next restart.
     - read in iw_sync_corr
   * - G6
     - An old-epoch symbol downstream of the framer could raise an event
       after the restart and make the new in-flight count go below zero.
     - high
     - None needed. Every event source is gated by the carrier's current
       epoch (F7).
     - ``make test-csr`` and ``make test-top-restart-clock``
   * - G7
     - Whether a symbol near a restart counts as discarded depends on the
       clock in which its first sample reaches the synchronizer's output.
     - medium
     - Partly stated. The synchronizer chapter gives the latency from its
       input (4,132 clocks). A latency from the ADC input to that point is
       not given in one place.
     - ``make test-top-restart-clock``
   * - G8
     - A consumer that took data_start as the start of a symbol would wait
       for samples that never come.
     - low
     - None needed. data_start goes to the counters only.
     - ``make test-sync-restart-clock``
   * - G9
     - Two restarts in a row, the second discarding nothing, could lose the
       gap flag of the first.
     - low
     - None needed. The equalizer keeps a gap flag until the carrier's next
       admitted symbol takes it.
     - read in iw_eq; no directed case of two restarts in a row
   * - G10
     - "A restart of an enabled carrier" could be read as enabled before the
       restart, so disabling a carrier while writing a centre without a plan
       would raise CFG_ERR and enabling one would not.
     - medium
     - The interface chapter now says "after which the carrier is enabled",
       which is what iw_csr_carrier checks.
     - ``make test-csr`` (apply group)
   * - G11
     - If the enable could change without a restart, enabling a carrier
       with a bad centre would raise nothing.
     - medium
     - None needed. CTRL is a shadow register and changes the carrier only
       through an apply, which restarts it.
     - read in the interface chapter
   * - G12
     - The N_D check of a disabled carrier could block its disable.
     - low
     - None needed. Apply is per carrier and N_D resets to 4, a valid value.
     - read in the interface chapter
   * - G13
     - PLAN_ERROR of a disabled carrier was not stated.
     - low
     - The status table now says it is low while the carrier is disabled,
       as the front-end planner gives it.
     - read in the front-end chapter

Fourth review: frequency interpolation about a centre delay
-----------------------------------------------------------

The frequency interpolation changed to twelve-tap rows designed about a
centre delay per set (DR18). One reviewer read only the requirements and a
description of the changed rule. Each finding was then checked against the
specification and the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - H1
     - The set ranges were stated from the window start, which includes the
       16-sample advance, so a user choosing a set by echo delay picks one
       that does not cover the echo, and the sharper rows then fail badly
       (-13 dB for set 1 with an echo at 64 samples).
     - high
     - The interface and channel estimator chapters now state each set by
       the echo delay after the first path (24, 48 and 112 samples).
     - no two-ray case at the range ends (known issues)
   * - H2
     - The 1 dB margin at ±50 ppm is shown for set 1 only. The noise gains
       predict about 1 dB for set 2, 1.5 dB for set 3 and 2 dB for set 0.
     - medium
     - None. Listed in the known issues.
     - ``make test-top-sco-floor`` (set 1)
   * - H3
     - No noiseless case puts a ray near the end of a set's range, where the
       Wiener bias rises steeply.
     - medium
     - None. Listed in the known issues.
     - none
   * - H4
     - A set change between the grid's turn and the turn back would mix
       two centres.
     - medium
     - None needed. INTERP is a shadow register and reaches the carrier
       only by an apply, which restarts it.
     - read in the interface chapter
   * - H5
     - The turn could saturate an estimate near full scale.
     - medium
     - None needed for the sum, which keeps two guard bits. The turned-back
       estimate saturates at 16 bits, and no case drives the channel near
       that level.
     - none
   * - H6
     - The turn and the turn back must use the same subcarrier index, or
       set 1 negates every estimate.
     - low
     - None needed. Both use k, and set 1 meets the noiseless target over
       the whole band.
     - ``make test-top-interp-sets``
   * - H7
     - A noise or phase estimate that compared turned grid values with
       unturned pilots would see a phase ramp.
     - low
     - None needed. The noise variance and the common phase come from the
       continual-pilot bins, which are not turned.
     - read in the channel estimator chapter
   * - H8
     - A window step inside a pilot cycle mixes phase ramps unless the
       step is part of the tracked offset.
     - low
     - None needed. The tracked offset includes window steps (F1).
     - ``make test-top-window-step``
   * - H9
     - The nine added clocks could misalign tags and bins at the equalizer.
     - low
     - None needed. Tags travel with each RE, and the top-level checker
       checks every tag.
     - every top-level test

Fifth review: plateau centre from the smoothed power
----------------------------------------------------

The plateau centre changed from the middle of the run to the peak of the
smoothed correlation power (DR19). One reviewer read only the requirements
and a description of the changed rule, and checked cases on an independent
model of the correlator. Each finding was then checked against the
specification, the model and the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - J1
     - With the smoothed power starting at the first sample's own power,
       data 10 dB or more stronger than S just before S held the run back
       until the plateau, and the centre came 145 to 283 samples early.
     - high
     - The filter starts at half the first power, which is close to where a
       filter that had followed the rising slope would be. Starting from
       zero, as the reviewer suggested, left up to 28 samples of lateness at
       +20 dB. The model now gives -2 to +10 samples at +20 dB and the
       same figures as before in normal frames.
     - ``make test-model-detect`` (+10, +13 and +20 dB) and
       ``make test-sync-unit`` (a round with 10 to 23 dB stronger data,
       which the previous RTL fails)
   * - J2
     - The normalization shift could change by 3 inside a run, beyond the
       clamp of ±2, and the peak would then land on the rising slope.
     - medium
     - Not reproduced. Over an octave of S levels after silence and after
       -10 dB data, the shift difference stayed within -2 to +1. The range
       was widened to ±3 as a precaution, with an assertion on the power
       bound that keeps the widened case inside 32 bits.
     - ``make test-model-detect``
   * - J3
     - The width of Q and its rounding were not stated.
     - low
     - The synchronizer chapter states them. The magnitude of P is at most
       E/2, so the power stays below 2^31.
     - assertion power_bound_a in every sync and top-level simulation
   * - J4
     - A late echo as strong as the first path or stronger pulls the
       centre toward the echo, so D0's first path falls before the window
       start until R's measurement moves the window.
     - medium
     - None. The centre rule cannot find the first path. Listed in the known
       issues.
     - none
   * - J5
     - At 3 dB after silence the earliest centres leave R's lead at 103 to
       110 samples, at the edge of the integer search's modelled margin.
     - low
     - None. Listed in the known issues (early detections).
     - ``make test-sync-detect`` (earliest -63 over 400 trials)
   * - J6
     - An early centre puts the first data symbols' channel outside set 1's
       range until R's measurement moves the window.
     - low
     - None. Listed in the known issues (early detections).
     - none
   * - J7
     - A sample slip during S breaks the alignment of its halves and moves
       the centre by up to about 130 samples noiseless.
     - medium
     - None needed. The correlator reads the stream ahead of the framer, so a
       slip changes only the framer's count and never the samples a
       detection is found on. A case slips at the start of S and finds every
       centre in place, and an assertion holds the period that a detection
       places free of steps.
     - ``make test-sync-slip-on-s``
   * - J8
     - The detection campaign counts any detection, including a badly timed
       one.
     - low
     - None. The campaign also prints the spread of R's window and checks
       the integer offset of every trial.
     - ``make test-sync-detect``
   * - J9
     - A restart in the clock of a carrier's delayed write of Q could leave
       a stale value.
     - low
     - None needed. A run opens only after the hold-off of 1,023 samples,
       and the first sample of a run loads Q and the peak afresh.
     - read in iw_sync_corr
   * - J10
     - A tone or interferer in antiphase with S can prevent detection, and
       strong in-phase tones give false detections at 30 dB.
     - low
     - None. This is a property of the correlator and not of the centre
       rule.
     - none

Sixth review: first R correction stepped whole
----------------------------------------------

The timing loop now steps the first R correction after a detection whole
(DR20). One reviewer read only the requirements and a description of the
changed rule. Each finding was then checked against the specification and
the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - K1
     - A measurement of an R from before a restart could fire the one-time
       step on the new acquisition.
     - high
     - None needed. A restart clears the armed state and the loops, and
       measurements of a stale epoch are discarded where they arrive. A new
       detection only follows a restart.
     - read in iw_sync_loops
   * - K2
     - If R's check failed, or if the known 16-sample correction armed the
       step, the measured correction would again go to single slips.
     - medium
     - None needed. The step stays armed until the first measured R
       correction is entered, and the 16-sample correction does not arm it.
     - read in iw_sync_loops
   * - K3
     - A correction entered in the clock of a period start could be lost or
       stepped twice.
     - medium
     - None needed. The step decision uses registered state only, tau takes
       the step and the correction in one next-state expression, and the
       armed state set in that clock is used at the next period start.
     - read in iw_sync_loops
   * - K4
     - With the drift unknown, the drift between the first two R symbols of
       a long frame could approach the threshold again.
     - medium
     - None needed. Between R symbols the data symbols' delay measurements
       drive single slips, so a later R correction is small.
     - ``make test-top-sco-long`` (outside CI), ``make test-top-sco-100``
   * - K5
     - D0, and D1 when R's measurement comes late, are still windowed before
       the correction and miss -38 dB on a two-ray channel.
     - medium
     - Fixed by DR21: their pilots and grid are turned by R's measured
       error before the frequency interpolation.
     - ``make test-top-random`` (seed 186), ``make test-top-first-symbols``
   * - K6
     - With the integer offset applied as a bin shift, a step adds a
       common phase that the frequency loop could see as a jump.
     - medium
     - None needed. The loop increment and the interpolation phase are kept
       apart (DR2).
     - ``make test-top-offsets``
   * - K7
     - The R correction could be counted twice in the tracked offset.
     - low
     - None needed. It enters the tracked offset once, through the window
       offset (F1, H8).
     - ``make test-top-window-step``
   * - K8
     - A first correction beyond ±96 leaves a residual that single slips
       remove.
     - low
     - None. A detection that far off has its window outside the cyclic
       prefix, and R's check then fails.
     - none
   * - K9
     - Four carriers stepping -96 at once raise the transform load of one
       period above 8/9, beyond the scheduler proof's assumption.
     - low
     - None. Each carrier's completions stay at least 4,224 clocks apart,
       which still bounds the backlog, but the proof does not state this
       case.
     - none

Seventh review: first data symbols and look-ahead loop constants
----------------------------------------------------------------

Two rules changed after the sixth review: the windows placed before R's
correction (DR21) and the stage-1 loop arithmetic (DR22). One reviewer read
only the requirements and the changed plan, and worked cases through it with a
numerical model of its own. The reviewer's model assumed a section form and
coefficients of its own choosing, so its figures are not those of the design.
Each finding was then checked against the specification, and against the RTL
of the placement and the window correction (iw_chest_meas, iw_chest_jobs) and
of the failed-search restart. The look-ahead findings were checked against
the front-end chapter and the proofs, not against the RTL line by line.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - L1
     - If each shifted digit of a^2 is truncated to the loop width on its
       own, zero input leaves small values fixed (with a^2 = 0.853 every
       magnitude up to 7 is a fixed point), which is a limit cycle.
     - medium
     - None needed. The loop keeps six guard bits, floors only the digits
       below the guard grid, and truncates the whole sum toward zero once.
       Decay holds when C^2 2^G + k 2^28 <= 2^(28+G), which every loop meets
       (front-end chapter, Allpass sections).
     - ``make formal-fe-decay``
   * - L2
     - A look-ahead to a^4 puts the loop noise peak at one eighth of the
       stage-1 rate, inside the bandpass band, and needs more guard bits than
       a total-power budget predicts.
     - medium
     - None needed. The a^4 form was not built.
     - none
   * - L3
     - A tone at a multiple of one eighth of the rate puts all loop rounding
       error on the alias bin, so a white-noise budget can choose too few
       guard bits.
     - low
     - None needed. The guard bits come from the decay condition, not from
       the noise budget, and the alias attenuation of every stage choice and
       chain is measured through the RTL.
     - ``make test-fe-alias``, ``make test-fe-alias-chain``
   * - L4
     - With a register inside an a^4 loop, equality with the serial form
       from any state is false.
     - low
     - None needed. The a^4 form was not built.
     - none
   * - F1
     - Turning pilots and grid to R's placement leaves the stored bins in
       the detection's placement, so the equalizer would see a phase ramp.
     - high
     - None needed. The estimate is turned back by the same X_n after the
       frequency interpolation, so it belongs to the stored bins.
     - ``make test-chest-early``, ``make test-top-first-symbols``
   * - F2
     - R is windowed before its own correction, so its pilots and its
       continual-pilot values carry the same error.
     - high
     - None needed. Pilots from R are turned by the tracked-offset
       difference to the target's placement, like every other pilot. R and
       D0 share the detection's placement, so the loop increment between
       them is not affected.
     - ``make test-chest-early``, ``make test-top-first-symbols``
   * - F3
     - Which symbols are windowed before the correction depends on the other
       carriers' transform waits, so a rule by position fails.
     - medium
     - None needed. The framer marks each window in its tag
       (tag.uncorrected), so the rule does not depend on position.
     - ``make test-chest-early`` (tail jobs after the next R),
       ``make test-top-first-symbols``
   * - F4
     - The framer applies whole samples, so turning by a measured error with
       a fraction would leave turned and corrected symbols apart.
     - medium
     - None needed. X_n is a whole number, and the pilots are turned by the
       full tracked-offset difference with its fraction.
     - ``make test-chest-early``
   * - F5
     - The continual-pilot measurements see a step of X_n samples between
       the last uncorrected and the first corrected symbol.
     - medium
     - None needed. The step is the framer's own, enters the tracked offset
       through the window offset, and is removed from the measurements like
       any other step (K7).
     - ``make test-top-window-step``, ``make test-top-random``
   * - F6
     - A failed R search in acquire would leave D0 of the failed attempt in
       the pipeline under the same epoch.
     - medium
     - None needed. A failed R search in acquire pulses restart_req, which
       restarts the carrier with a new epoch (synchronization chapter).
     - ``make test-chest-rfail``, ``make test-sync-unit``
   * - F7
     - A step shortens one period below 4,604 clocks, which the buffer and
       scheduler argument assumes.
     - low
     - None. The step is clipped to ±96 samples, which keeps each period at
       4,224 clocks or more. The scheduler proof does not state the short
       period (K9).
     - none
   * - F8
     - If the turn also applied in track, it would act together with the
       timing loop.
     - low
     - None needed. Only windows placed after a detection and before the
       first R's correction are marked.
     - ``make test-top-sco-floor``

Eighth review: APB response, carrier sample timing, offset filter
-----------------------------------------------------------------

Four rules changed after the seventh review: the registered APB response
(DR23), the carriers' sample timing (DR27), the fractional offset from the
filtered correlation (DR26) and the zeros written into the transform's delays
(DR24). One reviewer read only the requirements and the changed chapters, and
worked cases through them with a numerical model of the detection of its own.
Its figures are those of that model. Each finding was then checked against the
specification and against the RTL of the correlator (iw_sync_corr) and of the
transform delays (iw_fft_delay).

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - M1
     - Noiseless S after data 15 dB stronger, two-ray channel. The run opens
       about 100 samples before the plateau centre, where P still holds
       products of the data with S. F started at 64 P'[first] weighed 3 to 6
       samples at the peak, and the offset came out 0.0020 and 0.0021
       spacings off against the 0.002 bound of noiseless carriers.
     - low
     - F starts one step from zero (F = P'[first]). The worst error over 31
       noiseless unit carriers is now 0.0013 spacings, and detection at 3 dB
       is unchanged (400 of 400).
     - ``make test-sync-unit`` (carriers after data 15, 20 and 23 dB
       stronger, flat and two-ray), ``make test-sync-detect``
   * - M2
     - The flags of a RAM delay are read from words not yet written in the
       first L clocks after reset, and the chapter did not say what keeps them
       from starting a symbol.
     - medium
     - None in the design. The flags of a RAM delay are held low until every
       word of it has been written once after reset, which the transform
       chapter now states. With that hold removed on a copy of the RTL,
       ``make test-fft-transform-unwritten`` lost symbols.
     - ``make test-fft-transform-unwritten`` and the other fft
       ``-unwritten`` targets
   * - M3
     - The chapter did not say whether a passed S check in track turns its
       filtered correlation into a new theta, which would change FRAC_OFFSET
       and count the frequency loop's correction twice.
     - low
     - None in the design. Only a detection in search is vectored, and
       theta, FRAC_OFFSET and W_frac keep the values of the detection that
       started the acquisition. The synchronization chapter and the
       FRAC_OFFSET row now say so.
     - none, the random cases print FRAC_OFFSET after the last frame but do
       not compare it
   * - M4
     - The filter runs over samples that are not eligible, where E can be
       below 2^15, and the shift k = bitlen(E) - 16 was undefined there.
     - low
     - None in the design. The shift is clamped at zero, with bitlen(0) = 0,
       so P' = P for such samples, and |P| <= E/2 keeps it within 17 bits.
       The chapter now says so.
     - none, no test was written for a run over samples of low energy
   * - M5
     - The response table gave pready_o high in every setup phase, against
       the Reset section for a setup phase in the internal reset or the clock
       after it.
     - low
     - The table now refers to the Reset section, which decides.
     - ``make test-csr``
   * - M6
     - The sample index j of the carrier sample timing counts slots from
       reset, while the synchronization chapter's sample indices count valid
       samples from a restart, so a model could place the hold-off about 163
       samples wrong.
     - low
     - The interface chapter now says which count each index is.
     - ``make test-top-phase``, ``make test-model``

The reviewer found no fault in the APB timing. It checked reset in the setup
phase, in the access phase and in the access clock, an access in the first and
second clock after the internal reset, a write followed by a read, a clear
meeting an increment and an update at the edge that ends a read's setup phase.
It recomputed N_c(j), the decimation phases, the validity bound of 650 to 653
clocks, the NCO phase and the delay table, and found them right.

Ninth review: loop measurements without signal, check rule in track
--------------------------------------------------------------------

Two rules changed after the eighth review: the coherence test on the loop
measurements of iw_chest with the noise term taken in CORDIC units (DR31,
DR32), and the check rule in track, in which only a passed R check clears
the failure count (DR32). One reviewer read only the requirements and the
changed chapters (channel estimator, synchronization, interface, internal
streams) and worked cases through them with numerical models of its own.
Its figures are those of those models. Each finding was then checked against
the specification, and against the RTL of iw_chest_meas and iw_sync_framer.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - N1
     - The upper continual pilots at 5.5 to 30 dB pilot SNR and the lower
       ones noise alone (a notch on one band edge). The test on S = U + L
       passes 90 to 100 % of pairs, and the delay change, taken from
       arg U - arg L, is then nearly uniform over plus or minus 1.38
       samples. The tracked offset adds it on every symbol, so both band
       edges of the estimate are lost, and rho random-walks until the window
       leaves the prefix.
     - high
     - The pair gets three tests with the same fraction, on S and on each band
       (T_U, T_L). The tracked offset adds d only when both band tests pass,
       and meas_o carries d only when they passed for this pair and the
       carrier's last measured pair, and a zero delay otherwise.
     - ``make test-chest-fade`` (one band of noise alone, either side)
   * - N2
     - Noise alone passes the test on 0.27 % of pairs, so a fade over a
       frame of N_D = 252 sends a false measurement with probability 0.5,
       which moves I by up to 0.031 spacing and rho by up to 0.02 sample
       per symbol.
     - medium
     - meas_o is sent only when T_S passes for this pair and for the
       carrier's last measured pair, which cuts noise alone from 2.7e-3 to
       6.5e-6 of pairs, at the cost of the first measurement after a
       fade.
     - ``make test-chest-fade`` (isolated noise passes, Monte Carlo
       printed)
   * - N3
     - A pair of one good and one faded symbol is not noise alone. Its noise
       term is about 16 P + 32 N, so one faded data symbol in mid-frame
       raised NOISE_VAR by about 36 dB (the top-level case), and the MMSE
       gain stayed low for frames after the signal was back (-26.8 dB).
     - medium
     - A pair that fails T_S and whose energies differ by more than a
       factor of two is left out of the noise average. Leaving out every
       failed pair would bias the average low at low SNR. A pair that loses
       only one band still passes T_S and is averaged, which the chapter
       states.
     - ``make test-chest-fade`` (NOISE_VAR within 0.26 dB across fades
       of one and three symbols), ``make test-top-fade-short``
   * - N4
     - A fade of exactly one frame that starts inside an S fails that S, its
       R and the next S, three checks, so a carrier at the reset value of
       FAIL_LIMIT loses lock, while the chapter said a one-frame fade fails
       two.
     - medium
     - The behaviour follows the rule and is kept. The chapter's table and
       its Fades section now give both alignments, and a carrier rides out
       every fade of up to one frame at fail_limit 4 or more.
     - ``make test-top-fade-mid-s`` (FAIL_LIMIT 3 and 4)
   * - N5
     - A data symbol whose previous data symbol is missing takes the
       cumulative phase of its previous stored symbol without the bin-shift
       turn 64 q D over the distance between them, so after a transform
       drop with q = 2 the symbols on both sides mix pilots of opposite
       sign.
     - low
     - None in this landing. It follows a transform drop, which is
       unreachable at the specified load, and the symbols concerned are
       already flagged stale. Listed in the known issues.
     - ``make test-top-fft-drop`` (stale flags only)
   * - N6
     - A pair that sends no measurement adds neither the drift nor the
       frequency that the loops have not yet removed. At 50 ppm within
       about 100 symbols of an acquisition, one faded symbol leaves the
       tracked offset 0.115 sample short and turns the edge pilots of the
       next three symbols by 0.043 turn. A long fade with rho not yet
       converged drifts the window beyond the range that the R search
       margin covers.
     - low
     - None in this landing. The loss lasts until the next measured pair
       and needs a fade within the first hundred symbols of a carrier with
       a clock offset. Listed in the known issues.
     - none
   * - N7
     - The accuracy claimed for the noise term did not cover a window-offset
       difference with a drift fraction, where the 16-bit rotation angles
       bias the term, and the K^2 / 2 constant was given only as a decimal.
     - low
     - The noise case now includes a drift of 15/256 sample per symbol
       at the top of the level range, and the chapter gives K^2 / 2 as
       5,823,587,704 / 2^32. NOISE_VAR stays within 1 LSB^2 of the estimator
       there, with continual pilots of up to 6,356 LSB.
     - ``make test-chest-noise``
   * - N8
     - The internal streams chapter still said that iw_chest measures every
       data symbol.
     - low
     - The chapter now refers to the coherence test.
     - none, text only
   * - N9
     - The chapter did not say which bins the energy of R is summed over for
       the pair R to D0, whose previous bins are the copy at s = q'.
     - low
     - The chapter now says that E_R is summed over R's bins at R's own
       bin shift while S uses the copy at q'. Both are Zadoff-Chu bins of
       unit magnitude, so the ratio of the test is the same for every q'.
     - ``make test-chest-full``, ``make test-chest-wrap``,
       ``make test-chest-rback`` (q' = 2), ``make test-chest-rfail``
       (q' = -2)
   * - N10
     - FAIL_LIMIT 0 acting as 1 was stated only in the synchronization
       chapter, and failed S checks have no event or counter, so a loss of
       lock can follow fewer rsearch_fail pulses than FAIL_LIMIT.
     - low
     - The interface and internal streams chapters now say that 0 acts as 1,
       and the synchronization chapter says that failed S checks are not
       seen. No counter was added.
     - none, text only

The reviewer reproduced the pass rates of the coherence test (99.96 % at a
pilot SNR of 5.5 dB, 77 % at 2 dB, 0.27 % for noise alone) and found no bias
of the angles, the delay or the noise average when pairs at the threshold
are dropped at random. It bounded the rate at which a 3 dB carrier loses
lock under the new rule at 1.2 times the old one, from the detection and
search figures, and found the frame-aligned cases of the check rule, a
restart or retune during a fade, the pair R to D0 and the CORDIC units
consistent.
