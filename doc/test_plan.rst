Test plan
=========

The block is verified at three levels. Unit testbenches check the hardest
units against bit-exact models or independent implementations (numpy.fft and
scipy.signal). The top-level testbench drives iw_ofdm_rx through its ports
only, replays vectors from the NumPy transaction model and checks the
equalized output, the tags, the counters and the interrupts against it.
SymbiYosys proves at reduced sizes what simulation misses most easily, and
every proved property also runs as concurrent SVA in Verilator. Expected
values never come from the design.

Every target below runs in ``make ci`` unless it is marked as outside CI. The
known-issues list names the targets that fail today and the targets that are
missed.

Features and tests
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Feature
     - Tests and proofs
     - What is checked
   * - Stage-1 and stage-2 filters, look-ahead allpass
     - ``make test-fe-sections``, ``make test-fe-model``,
       ``make test-fe-model-match``, ``make formal-fe-unfold``,
       ``make formal-fe-exact``, ``make formal-fe-decay``,
       ``make formal-fe-decay-single``, ``make formal-fe-single``
     - bit-exact against the model of the quantized recursion, the
       look-ahead form against the serial form, decay of zero input
   * - Alias attenuation
     - ``make test-fe-alias``, ``make test-fe-alias-chain``,
       ``make fe-filters`` (outside CI)
     - swept tones through every stage choice and every two-stage chain
       against 74 dB, the double-precision design against 78 dB
   * - Stage planner and inversion tracking
     - ``make test-fe-planner``, ``make test-fe-sweep``, ``make fe-sweep``
       (outside CI), ``make test-top-fe-corners``, ``make test-top-residual``
     - plan words against an independent search of every combination,
       noiseless EVM of every accepted centre, overlap edges and residual
       limits at the top level
   * - Fine NCO and complex halfbands
     - ``make test-ddc``, ``make test-ddc-model-match``,
       ``make test-ddc-hb1-saturation``, ``make formal-ddc-hb2-v0`` to ``v3``,
       ``make formal-ddc-whole-v0`` to ``v3``
     - bit-exact against the DDC model, saturation of both halfbands,
       isolation of the time-shared halfband and of the whole DDC at reduced
       size
   * - Correlator, framer, derotation, integer offset search
     - ``make test-sync-unit``, ``make test-sync-detect``,
       ``make test-sync-rsearch-margin``, ``make test-sync-cut-plateau``,
       ``make test-sync-restart-clock``, ``make test-sync-slip-on-s``,
       ``make test-sync-track-checks``, ``make test-model-detect``, ``make formal-sync-corr-v0`` to ``v3``
     - detection at 3 dB over 400 trials, the detection rule in double
       precision after data, after silence and after stronger data, a
       plateau cut by the hold-off, data_start in a restart clock, search
       margin at every offset including exactly ±4 spacings, slips, the
       first R correction stepped whole, failed checks, detection centres
       unchanged by a slip at the start of S and no step in the period
       that a detection places (placed_period_no_step_a), correlator
       isolation and the sample spacing that the running sums rely on
   * - Shared transform and scheduler
     - ``make test-fft-transform``, ``make test-fft-sched``,
       ``make test-fft-shift``, ``make test-fft-restart``,
       ``make test-fft-drop``, ``make test-fft-sched-props``,
       ``make formal-fft-sched-bmc2``, ``make formal-fft-sched-bmc4``
     - transform against numpy.fft, worst wait at a load of 8/9, every
       symbol once and in order per carrier, drop when both buffers are busy
   * - Channel estimation
     - ``make test-chest-basic``, ``full``, ``drift``, ``rfail``,
       ``restart``, ``sets``, ``refsum``, ``rback``, ``wrap``, ``flat``,
       ``early``, ``drop``, ``cordic``, ``popclock``, ``noise``, ``fade``
       (each as ``make test-chest-NAME``), ``make formal-chest-write-v0`` to
       ``v3``, ``make formal-chest-jobs-v0`` to ``v3``,
       ``make formal-chest-meas-v0`` and ``v1``, ``make formal-chest-engine-v0``
       and ``v1``
     - pilots, interpolation sets on flat channels, common phase, noise
       variance against the estimator in double precision from -24 to
       -12 dBFS and from 0 to 145 LSB^2 per bin, also with a drift of
       15/256 sample per symbol, no measurement from pilots without signal
       (zero, noise alone, a silent and a noise-only frame) and the
       coherence threshold on both sides, no delay change from one band
       without signal (either band), no measurement after a single noise
       pair that passes, noise variance within 1 dB across a fade of one and
       of three data symbols, reference jobs across
       restarts, R symbols of two carriers back to back, windows placed before R's correction (early by 15 and
       68 samples, late by 22, every symbol to -38 dB), stale bits after lost
       data symbols and a lost R, a restart in every clock of a reference
       sum's CORDIC pass and in the first four clocks of a reference job,
       isolation of the write side, the job queue, the measurement and the
       engine, the measurement's restart margins
   * - MMSE equalizer, reliability, output admission
     - ``make test-eq``, ``make formal-eq-buffer-prove``,
       ``make formal-eq-buffer-prove_full``, ``make formal-eq-buffer-order``
     - against the equalizer model, whole-symbol admission, order and
       accounting of the output buffer
   * - Registers, counters, interrupts
     - ``make test-csr``, ``make formal-csr-carrier``, ``make test-top-regs``,
       ``make test-top-restart-clock``, ``make test-top-cfg-err``,
       ``make test-top-cfg-err-disable``
     - every register of the description, shadowing and apply, counters
       against the model, events in a restart clock, the configuration
       error on every invalid apply and none for a disabled carrier, the
       APB response sampled at the end of the setup phase and changing only
       on the clock, back-to-back transfers, and clears and reads against
       events in their setup and access clocks
   * - Whole receiver
     - ``make test-top-one-carrier``, ``make test-top-snr30``,
       ``make test-top-four-aligned``, ``make test-top-64-frames``,
       ``make test-top-interp-sets``, ``make test-top-set3-flat``,
       ``make test-top-window-step``, ``make test-top-late-detection``,
       ``make test-top-reacquire``, ``make test-top-random``,
       ``make test-top-random-seed6-sco``, ``make test-top-random-more`` and
       ``make test-top-random-reduced`` (outside CI)
     - EVM targets for every interpolation set, after a window step, a late
       detection and a re-acquisition after data, lost symbols, tags, order,
       whole symbols, counters
   * - Noise variance and reliability
     - ``make test-top-noise-var``, ``make test-top-noise-sweep``,
       ``make test-top-noise-sweep-more`` (outside CI)
     - NOISE_VAR against the noise rule of the double-precision receiver on
       the same vectors from -24 to -12 dBFS with 0 to 3 LSB of converter
       noise, and the reliability of every delivered RE against the level
       and the expected noise variance
   * - Sampling clock offset
     - ``make test-top-sco``, ``make test-top-slip-on-r``,
       ``make test-top-sco-floor``, ``make test-top-sco-sets``,
       ``make test-top-sco-100``, ``make test-top-sco-long`` (outside CI)
     - EVM against the receiver with exact timing for every interpolation
       set, 100 and 1,000 frames at ±50 ppm without a lost symbol or loss of
       lock
   * - First data symbols of an acquisition
     - ``make test-top-first-symbols``
     - four noiseless two-ray carriers whose first S is sent 72 and 30
       samples late and 30 and 60 samples early, so that D0 of frame 0 is
       windowed 4 to 82 samples before its useful part, every data symbol
       from D0 on against -38 dB
   * - Fades and loss of lock
     - ``make test-top-fade-a``, ``make test-top-fade-b``,
       ``make test-top-fade-c``, ``make test-top-fade-c-offsets``,
       ``make test-top-fade-long``, ``make test-top-fade-mid-s``,
       ``make test-top-fade-short``
     - one carrier silent for one frame (N_D of 20 and 4, noiseless and with
       2 LSB RMS of converter noise, five carrier offsets from -4 to +4
       spacings), for three frames with FAIL_LIMIT 3, for one frame length
       from the middle of an S with FAIL_LIMIT 3 and 4, and for one and three
       data symbols inside a frame. The checks that the fade fails, counted
       by the rule of the synchronization chapter (Checks in track), decide
       the outcome. Either the carrier stays in track and every data symbol
       meets -38 dB from the second frame after the return on, or from the
       next frame on when no check fails, or it loses lock, raises LOCK_LOSS
       and acquires again with every symbol at -38 dB. After the short fades
       NOISE_VAR stays within 3 dB of its value before the fade with
       converter noise, and within 7.96 LSB^2 of it without. Tags, order and
       gap flags hold throughout, and FREQ_LOOP, TIME_LOOP, STATE and the
       counters are printed per frame
   * - Delay range of the interpolation sets
     - ``make test-top-echo-ends``
     - one noiseless carrier per set with a -6 dB echo at the end of the
       set's range (24, 48 and 112 samples, and 24 for set 0), average EVM
       against -38 dB
   * - Sample instants of the carriers
     - ``make test-top-phase``
     - every sample at the synchronizer input against the decimation phase,
       validity after a restart and NCO phase of the interface chapter, and
       against the double-precision chain at the stated ADC index, burst
       delays against 196 + tau(f_c), the chapter's delay table
   * - Carrier spacing
     - ``make test-top-spacing``
     - two noiseless carriers at the least centre spacing of 19.2 MHz, and
       a second pair at the same spacing with offsets of four spacings
       toward each other, every data symbol against -38 dB
   * - Flow control and errors
     - ``make test-top-random-stall``, ``make test-top-overflow``,
       ``make test-top-restart``, ``make test-top-retune``,
       ``make test-top-fft-drop``
     - stalls within and beyond the specified pattern, drops counted and
       flagged, restarts and retunes of one carrier under traffic, a
       transform drop forced by holding the transform input, with its
       counters and the gap flags of the stale symbols
   * - Reset
     - ``make test-top-reset``, ``make test-csr``
     - reset in mid-traffic and in the access phase of a transfer, an APB
       access phase in the first and second clock after the internal reset
       ends
   * - RAM words read before they are written
     - ``make test-ram-check``, and with ``-unwritten`` appended: every
       ``make test-chest-NAME``, ``make test-eq``, ``make test-fft-transform``,
       ``sched``, ``shift``, ``restart`` and ``drop``, ``make test-sync-unit``,
       ``detect``, ``cut-plateau``, ``restart-clock`` and ``slip-on-s``,
       ``make test-top-four-aligned``, ``make test-top-64-frames``
     - the outputs against the model while every word not written since
       reset reads as poison, the wrappers' check against its own model
   * - Concurrent SVA forms of the proofs
     - ``make test-formal-sva``
     - every proof harness at full size under random inputs
   * - Gate level
     - ``make gate-x-fe``, ``gate-x-ddc``, ``gate-x-sync``, ``gate-x-fft``,
       ``gate-x-chest``, ``gate-x-eq``, ``gate-x-csr``, ``gate-x-top``,
       ``make gate-eq``, ``make gate-fft`` (outside CI)
     - a netlist started from unknown state leaves reset with every control
       output known; the iw_eq and iw_fft netlists against their RTL on a
       short case, clock by clock, with the tags on real transfers

Noise variance and reliability
------------------------------

The noise cases run one flat carrier with N_D = 4, interpolation set 1, a
carrier offset within three spacings and white converter noise of s LSB RMS
(adc_noise_lsb), which gives 16 (s^2 + 1/12) LSB^2 in a bin. NOISE_VAR is
read 30 times, 2,000 clocks apart, from adc.hex line 160,000 on. The
double-precision receiver applies the rule of the channel estimator chapter
(Noise variance) to its own bins of the same vectors, which hold the same
noise and the same rounding to 12 bits, and forms the average N after every
pair of data symbols. A read may show any average from the one current at
the read back to the one current four symbol periods and 200 clocks earlier,
the transform's bound plus the measurement time. The lowest and highest of
them, L and H, give the accepted range 0.9 L - 8 to 1.1 H + 15.96 LSB^2, and
never below 1. The mean of the 30 reads is held to the same range around the
mean of the model's averages.

.. list-table::
   :header-rows: 1

   * - Allowance
     - Reason
   * - 10 % either way
     - the design's windows and loops do not sit exactly where the model's
       do, so part of its noise realisation differs
   * - 8 LSB^2 either way
     - the update (sigma^2 - N) >>> 4 is rounded to whole LSB^2, so N can
       stop up to 8 LSB^2 from the unrounded average
   * - 7.96 LSB^2 upward
     - the design's own noise ahead of the bins, bounded by the noise
       budget's allocations for both front-end stages, the NCO, the complex
       halfbands, the derotator and the FFT (-46.4 dB together at -30 dBFS,
       8.22 LSB^2 in a bin at any level), of which the pair rule sees 31/32

Without converter noise the quantization share of 1.29 LSB^2 is smaller than
the rounding allowance, so those cases check only that no read is zero and
that every read lies below the upper bound, with H taken as at least that
share.

Every RE delivered between the first and the last read must have a
reliability within two steps (Equalizer and output, Reliability) of the range
that 64 + 8 log2(P / sigma^2) takes, limited to 1 .. 255. P = |h|^2 is
(256 / sqrt(768) x 2,048 x 10^(L/20))^2 for a flat carrier at L dBFS (Internal
streams, Scaling), widened by 0.5 dB for the front end's passband and the
error of the channel estimate. sigma^2 ranges over the accepted NOISE_VAR of
every average that the RE can carry, those current up to six symbol periods
before its delivery. The model's own continual pilots must give P within
0.5 dB, or the check fails. The checker prints the worst difference from the
nominal value, taken with the model's average, as the worst step error.

.. list-table::
   :header-rows: 1

   * - Case
     - Level
     - Converter noise
     - Model mean of NOISE_VAR
     - Target
   * - top_noise_var
     - -14 dBFS
     - 3 LSB
     - 170.8 LSB^2
     - test-top-noise-var
   * - top_noise_minus12_lsb3
     - -12 dBFS
     - 3 LSB
     - 143.8 LSB^2
     - test-top-noise-sweep
   * - top_noise_minus18_lsb1
     - -18 dBFS
     - 1 LSB
     - 15.6 LSB^2
     - test-top-noise-sweep
   * - top_noise_minus24_lsb1
     - -24 dBFS
     - 1 LSB
     - 17.9 LSB^2
     - test-top-noise-sweep
   * - top_noise_minus12_lsb0
     - -12 dBFS
     - none
     - 1.6 LSB^2
     - test-top-noise-sweep

The first pair of top_noise_var gives 221 LSB^2 and loads N, and the average
has not yet forgotten it at the reads, so the model's mean lies above the
141 LSB^2 that the converter noise alone gives. test-top-noise-sweep-more
runs all nine combinations of level and noise.

Random seeds
------------

``make test-top-random`` runs the seeds 69, 6, 42, 186, 77, 144, 115 and 80
of iwmodel.randcase in CI. Between them they cover N_D from 4 to 60, aligned
starts, a restart and a retune of one carrier while the others run, sampling
clock offsets with and without noise, and stalls within and beyond the
specified pattern. N_D = 252 gives a frame of more than a million clocks and
is run only by seeds 21 and 30 outside CI. ``make test-top-random-more`` runs 21 seeds outside CI,
three of which (80, 115 and 144) are also in the CI list. Most of a case's
time goes to the vector generation with the double-precision and ideal
receivers (seed 2 simulates for 11 of its 43 s).

A random carrier with channel noise is held to 0.3 dB over the
double-precision receiver, the margin that the requirements give at 30 dB SNR.
A carrier without channel noise is held instead to the design's own error. The
power of the difference between the design's equalized output and that of the
double-precision receiver, over the data subcarriers of every delivered
symbol and relative to the transmitted power, must be at or below -42 dB, the
share that the noise budget allocates to the stages together (Noise budget,
Total). Without noise the receiver's own error is near -42 dB, so a design
error of -51 dB, which adds 0.03 dB at 30 dB SNR, moves the EVM by 0.5 dB,
and the margin would hold the design to less than its budget. A noiseless
carrier without a sampling clock offset is also held to the noiseless target
of -38 dB, on average and in every data symbol, on the flat and the two-ray
channel. A noiseless carrier with an offset is held to its design error only,
because the intercarrier interference of the offset alone exceeds the target
above about 30 ppm (Noise budget, Limits of the budget). A retuned carrier has
no double-precision reference, because that receiver follows one signal, so
only a noiseless retuned carrier without an offset has a target (-38 dB). The
checker prints the figures of a noiseless carrier in a MEASURED noiseless_rule
line and the margin of a noisy one in a MEASURED evm_vs_float_db line, and
run_group.sh repeats both per case.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Target
     - Seeds
     - Run time (shared build machine, load 22 to 30)
   * - ``make test-top-random``
     - 69, 6, 42, 186, 77, 144, 115, 80
     - 256 s, 19 to 55 s per seed
   * - ``make test-top-random-more``
     - 2, 19, 21, 30, 32, 38, 53, 59, 68, 80, 89, 94, 96, 106, 115, 144,
       151, 170, 182, 183, 191
     - 1,291 s, 16 to 89 s per seed, and 249 and 289 s for seeds 30 and
       21, whose single frame holds 252 data symbols

Unwritten RAM words
-------------------

The simulation builds compile a check into the behavioural arrays of
iw_ram_1p and iw_ram_2p (define ``IW_RAM_CHECK``). Synthesis, lint and ``make
elab`` do not set the define, so they read the wrappers unchanged. The check
stays off unless the simulation is given the plusarg ``+iw_ram_unwritten``,
and a run without it gives the same outputs bit for bit as a build without
the define.

When it is on, each wrapper keeps one bit per word. The bits are clear at the
start and are cleared while rst_ni is low, and a write sets its word's bit
only in a clock where rst_ni is high. A write in a reset clock therefore does
not count. A read of a word whose bit is clear returns poison instead of the
stored word and is counted unless rst_ni is low in that clock. The poison is
the next value of the wrapper's own xorshift64 generator, repeated across the
width. The words hold packed fields of many widths (samples, flags, tags), and
a fixed pattern would give each field one constant value that may well be
legal, such as a clear flag. Fresh bits on every read give every field wrong
values over repeated reads. The generator starts from one constant and does
not draw on the simulator's random numbers, so a run repeats exactly and the
testbench's own random sequence is unchanged. At the end of the run every
wrapper prints one line, with the address and simulation time of the first
counted read if there was one::

   MEASURED ram-unwritten iw_top_tb.u_dut.u_eq.u_buffer.u_ram.g_flop reads 0
   MEASURED ram-unwritten tb_fft.u_dut.u_pipe.g_stage[0].u_bf.u_delay.g_ram.u_ram.g_flop reads 510 first address 2 at 45

The count does not decide the result, because some reads of unwritten words
are expected and their data are discarded. A poison word that reaches a valid
output shows as a mismatch in the test's own comparison with its model. No
flag follows a poison word through the logic to the outputs. A run with the
check on that prints no such line fails. Only rst_ni clears the bits, so the
words that a carrier restart leaves from the earlier acquisition count as
written.

``RAM_UNWRITTEN=1`` on the make command line turns the check on for a unit or
top-level test and moves its outputs to folders of their own (build/eq-unwritten,
build/chest/basic-unwritten, build/top/four-aligned-unwritten). The targets
with ``-unwritten`` appended do this for the tests listed above.
``make test-ram-check`` runs both wrappers, with a second reset in the middle
and writes and reads in the reset clocks, against the testbench's own model,
once with the plusarg and once without.

Every target in the table passed on this landing with seed 1, and the
output files of each test (the logged outputs that its checks read) were equal
with and without the plusarg, so no poison word reached a logged output. The
outputs of the same unit tests and of ``make test-top-four-aligned`` were also
equal to those of a build without the define. The added targets took 218 s in all on the shared build
machine, 76 s of them ``make test-top-64-frames-unwritten``.

.. list-table:: Counted reads of unwritten words
   :header-rows: 1
   :widths: 40 35 25

   * - Target
     - RAM
     - Reads
   * - ``make test-fft-NAME-unwritten``, each of the five
     - feedback delays of stages 0 to 3 (512 to 64 words), before they have
       filled
     - 510, 254, 126, 62
   * - ``make test-sync-NAME-unwritten``, each of the six
     - correlator delay line of each carrier, from the carrier's first
       sample on
     - 1,536 each
   * - ``make test-chest-popclock-unwritten``
     - measurement store (u_meas.u_store_ram), from address 80
     - 16
   * - the other 15 ``make test-chest-NAME-unwritten``,
       ``make test-eq-unwritten``
     - none
     - 0
   * - ``make test-top-four-aligned-unwritten``,
       ``make test-top-64-frames-unwritten``
     - the transform's feedback delays and the correlator's delay lines, as
       in the unit tests, and no other RAM
     - as above

Double-precision receiver
-------------------------

The double-precision receiver (iwmodel.float_rx) is the reference of the
0.3 dB margin, of the design's own error and of the per-symbol figures of
``python -m iwmodel.compare``.

Its front end is the design's chain in double precision: the allpass stages of
the carrier's plan with the coefficients of the front-end chapter, the NCO at
the plan's word and the two DDC halfbands. It forms every sample at the ADC
index that the interface chapter (Carrier sample timing) gives for the
carrier, so its samples, and with them its detection and its windows, lie
where the design's do. The ADC index of the vectors is fixed by the top-level
testbench, which starts the replay so that the first adc.hex line is taken in
a clock k with k mod 4 = 2. The testbench prints that clock as MEASURED
adc_first_clock, and the checker fails a case that is judged against the
receiver when the clock has another phase. The NCO phase starts at an
arbitrary point, which turns the stream by a constant and leaves the
receiver's output unchanged. After a restart, stage 2 starts from zero state
and the receiver detects from the first sample that the interface chapter
makes valid, taking the case's restart clock as the clock of the restart. The
receiver with exact timing and channel (iwmodel.ideal_rx) keeps an ideal
linear-phase front end.

The double-precision receiver detects S, frames, checks R and runs the loops as the synchronization
chapter states, without the S check in track, the failure count and the loss
of lock. It enters R's correction two symbols after R, the shortest
delay that the chapter allows, so only D0 of the first frame after a
detection is windowed before that correction. The receiver marks the symbols
that tag.uncorrected marks in the design and interpolates them as the channel
estimator chapter (Windows placed before R's correction) states. Every passed
R leaves the placement P = T_R - D_R - 16 samples for its frame, with D_R
saturated to the 16-bit delay field. An uncorrected symbol is interpolated
as if its window lay X = floor(P - T + 1/2) samples later, the difference
wrapped to -128 .. 127 samples, by turning both pilots of every grid position
by X before the frequency interpolation and the estimate back by X after it.
A failed R check in track leaves no placement, no correction of the loop and
no reference pilots. A failed R search in acquire restarts the receiver about
2,048 samples after R's window ends, and no symbol of that acquisition is
used. The option --ref-delay of iwmodel.compare enters R's correction later,
so that the receiver's uncorrected symbols can be matched with the design's.

Before this rule the receiver interpolated every symbol from its own window.
The figures below are the receiver's EVM before and after the rule and the
design's on RTL that does not have the rule yet (iwmodel.compare on the case
folders of the listed targets).

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Target, case, carrier
     - D0 of frame 0, before / after / design
     - Carrier EVM, before / after / design
     - Result
   * - ``make test-top-first-symbols``, carrier 1 (S 30 late)
     - -29.94 / -48.55 / -30.06 dB
     - -42.76 / -49.46 / -42.74 dB
     - fails, as before
   * - ``make test-top-first-symbols``, carrier 2 (S 30 early)
     - -4.49 / -41.81 / -4.55 dB
     - -18.30 / -45.33 / -18.35 dB
     - fails, as before
   * - ``make test-top-first-symbols``, carrier 3 (S 60 early)
     - +23.50 / -42.32 / +15.65 dB
     - +9.70 / -45.83 / +1.85 dB
     - fails, as before
   * - ``make test-top-first-symbols``, carrier 0 (S 72 late)
     - -46.33 / -45.48 / -46.35 dB
     - -47.85 / -47.80 / -48.70 dB
     - passes
   * - ``make test-top-random``, seed 186, carrier 1
     - -26.68 / -38.66 / -27.87 dB
     - -37.14 / -42.04 / -35.79 dB
     - fails, as before
   * - ``make test-top-random``, seed 6, carrier 2
     - -27.99 / -38.59 / -26.56 dB
     - -37.79 / -41.37 / -36.28 dB
     - fails, as before, now by 5.09 dB against the 0.3 dB margin
   * - ``make test-top-random``, seed 77, carrier 3
     - -27.46 / -38.64 / -27.24 dB
     - -40.96 / -44.50 / -41.01 dB
     - passes (noiseless, no margin)
   * - ``make test-top-random``, seed 144, carrier 2
     - -27.59 / -39.13 / -27.74 dB
     - -42.45 / -45.70 / -42.47 dB
     - passes (noiseless, no margin)
   * - ``make test-top-random``, seed 80, carrier 2
     - -34.06 / -37.43 / -34.41 dB
     - -39.20 / -39.71 / -39.07 dB
     - passes (noiseless, no margin)
   * - ``make test-top-random-reduced``, seed186_three, carrier 1
     - -26.68 / -38.69 / -27.84 dB
     - -37.15 / -42.07 / -35.78 dB
     - fails, as before
   * - ``make test-top-random-reduced``, seed59_restart, carrier 0
     - -27.28 / -38.58 / -26.50 dB
     - -37.30 / -41.40 / -36.31 dB
     - fails, as before
   * - ``make test-top-random-reduced``, seed6_sco, carrier 2
     - -27.99 / -38.61 / -26.57 dB
     - -33.00 / -38.96 / -31.79 dB
     - fails, as before, now by 7.17 dB against the 0.3 dB margin
   * - ``make test-top-snr30``, carrier 0
     - -26.66 / -26.64 / -26.76 dB
     - -26.76 / -26.76 / -26.80 dB
     - passes

The design enters R's correction one period later than the receiver on
seeds 186 and 80 (its D1 of frame 0 is -27.98 and -34.41 dB). With
--ref-delay 3 the receiver's D1 is uncorrected too and reaches -38.29 and
-37.41 dB, against -38.20 and -37.18 dB when it is windowed after the
correction. On the other carriers of the eight seeds the receiver's carrier
EVM moved by 0.12 dB or less. Its D0 of frame 0 got worse on the two-ray
carriers 0 and 1 of seed 6 with set 3, from -37.76 and -38.04 dB to -37.01
and -37.42 dB. R's measurement is a phase slope that the echo pulls later,
so a symbol interpolated as if placed from it sees the first path earlier
than 16 samples.

Before its front end followed the interface chapter, the receiver used an
ideal linear-phase front end whose delay differed from the design's by a
fraction of a sample. The table compares that receiver, the receiver with
the chain, and the design on the case folders of ``make test-top-random``.
The design error is the power of the design's output minus the receiver's,
relative to the transmitted power, over every delivered data symbol.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Seed, carrier
     - D0 of frame 0, ideal / chain / design
     - Carrier EVM, ideal / chain / design
     - Design error against ideal / chain
   * - 186, carrier 1 (two-ray, set 1)
     - -38.66 / -38.54 / -37.91 dB
     - -42.04 / -41.73 / -40.84 dB
     - -52.03 / -53.12 dB
   * - 6, carrier 1 (two-ray, set 3)
     - -37.42 / -37.42 / -36.68 dB
     - -39.77 / -39.81 / -39.42 dB
     - -52.50 / -52.91 dB
   * - 6, carrier 2 (two-ray, set 1, 5.4 ppm)
     - -38.59 / -38.77 / -38.56 dB
     - -41.37 / -41.50 / -41.38 dB
     - -54.96 / -55.55 dB
   * - 6, carrier 3 (flat, set 3, 39.3 ppm)
     - -33.68 / -33.61 / -33.43 dB
     - -33.75 / -33.74 / -33.73 dB
     - -52.82 / -54.28 dB
   * - 80, carrier 2 (two-ray, set 0)
     - -37.43 / -37.48 / -38.14 dB
     - -39.71 / -39.79 / -40.10 dB
     - -51.92 / -51.99 dB

The design's D0 of frame 0 is closer to the receiver with the chain on every
carrier (-55.59 against -52.54 dB on seed 186, -56.59 against -53.61 dB on
carrier 2 of seed 6). The first data symbols of frame 0 on the two-ray
channel remain 0.3 to 1.3 dB worse in the design than in the receiver, with
a per-symbol design error of -45 to -56 dB, so that difference lies along
the receiver's own error rather than in the sample placement.

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Test
   * - A carrier on the lowpass/bandpass overlap edge
     - ``make test-top-fe-corners``
   * - All four symbol boundaries within one clock
     - ``make test-top-four-aligned``, ``make test-top-64-frames``
   * - Offset at exactly ±4 spacings
     - ``make test-top-offsets``, ``make test-sync-rsearch-margin``
   * - A sample slip on a reference symbol
     - ``make test-top-slip-on-r``
   * - Retuning one carrier while three keep running
     - ``make test-top-retune``

Cover points
------------

The cover points of dv/coverage/iw_cover_points.sv are bound into the top
level and counted by ``make coverage``. Each names the cases that reach it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Reached by
   * - APB access held off by the internal reset
     - reset
   * - output stalled, output symbol completed
     - four-aligned, overflow
   * - APB error response, interrupt
     - regs, overflow
   * - job queue high-water mark of 4
     - four-aligned
   * - frame detected, data start, symbol delivered (per carrier)
     - four-aligned
   * - host restart, restart in the middle of an output symbol, gap flag
       set (per carrier)
     - restart, retune
   * - failed reference search, loss of lock, slip, restart request,
       dropped output symbol (per carrier)
     - offsets, offsets-fractional, overflow, restart

The FFT drop is not a top-level cover point because the top level never
overloads the transform. ``make test-fft-drop`` covers it.

Coverage and mutants
--------------------

``make coverage`` measures line and branch coverage of rtl/ over the top
cases listed in dv/coverage/README.rst against 90 %. ``make mutants`` applies
the one-line faults of dv/mutants/mutants.tsv, each to a copy of the tree, and
runs the test named in its row, which must fail. The table has at least six
rows per unit. The rows drawn last were limited to the logic changed since
the first draw: the first-symbol turn (iw_chest_jobs), the tracked offset
(iw_chest_meas), the look-ahead loops (iw_fe_guard_mul, iw_fe_ap_lookahead),
the correlator (iw_sync_corr) and the DDC filters.
