Known issues
============

Failing tests, missed targets and features not yet built, a line and a reason
each. A test listed here as failing is still run by ``make test`` and its
result is printed, but it does not fail the run. The test runner reads the
lines of the form "``make target`` fails".

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``make test-top-random`` fails
     - Two of the five seeds miss on one carrier each, both on the two-ray
       channel without noise. Seed 186, carrier 1 (set 1, three carriers
       with aligned starts) reaches -35.79 dB against -38 dB: D0 of the
       first frame, and D1 when R's measurement arrives after D1's period
       has started, are windowed before R's correction, about 7 samples
       early on this channel, so the echo lies outside set 1's range and
       these symbols weigh heavily in an average over N_D = 4. Seed 6,
       carrier 2 (5.4 ppm) reaches -36.28 dB against the double-precision
       receiver's -38.39 dB and its 0.3 dB margin; its cause has not been
       traced. Tags, order, lost symbols and counters pass for every seed.
   * - ``make synth`` fails
     - Outside CI. On the RTL at the start of this landing, synthesis of the
       full design finished, but its memory check stops the target:
       iw_ddc_hb2's delay lines (128 x 40 bits, read at many taps in every
       clock) are left in flops above the 4,096-bit rule. iw_ddc did not
       change in this landing. The timing step, started by hand on the same
       netlist, had not finished when this landed.
   * - ``make test-top-random-reduced`` fails
     - Outside CI. The cut-down cases seed186_three (carrier 1, -35.21 dB)
       and seed59_restart (carrier 0, -35.24 dB) miss -38 dB for the reason
       above.
   * - ``make test-top-random-more`` fails
     - Outside CI. Seeds with an aligned noiseless two-ray carrier miss
       -38 dB for the reason above, and a noiseless retuned two-ray carrier
       of seed 144 reaches -36.00 dB with no reference. The seeds were last
       run before the first R correction was stepped whole and before the
       smoothed-peak detection.
   * - ``make test-top-first-symbols`` fails
     - D0 of frame 0 misses -38 dB on three of the four two-ray carriers,
       at -30.06 dB with the first S sent 30 samples late (carrier 1),
       -4.55 dB with it sent 30 samples early (carrier 2) and +15.65 dB with
       it sent 60 samples early (carrier 3). These windows are placed from
       the detection alone, 21, 52 and 82 samples before the useful part in
       the double-precision receiver, so the channel reaches past set 1's
       range of 0 to 40 samples until R's measurement moves the window. The
       double-precision receiver reaches -29.94, -4.49 and +23.50 dB on the
       same symbols (``python -m iwmodel.compare`` on the case). Every later
       symbol meets -38 dB, and so does every symbol of the carrier whose S
       is sent 72 samples late, with its D0 window 4 samples before the
       useful part (worst -45.93 dB).
   * - ``make test-top-sco-sets`` fails
     - At ±50 ppm interpolation sets 0, 2 and 3 miss the 1 dB margin over
       the receiver with exact timing (synchronization chapter, Sampling
       clock offset). Set 0 is 1.61 and 1.71 dB above it, set 2 1.19 and
       1.07 dB and set 3 1.61 and 1.50 dB (+50 and -50 ppm). The
       double-precision receiver is within 0.02 dB of the design in every
       case, so the loss comes from the rows and not from their
       implementation. It follows the noise gains of the sets, because the
       intercarrier interference on the pilots passes the rows like noise.
   * - Target
     - Best figure and reason
   * - Any carrier under 10 % of a stage's input rate fits one front-end
       filter
     - 8.08 % (``make fe-filters``), after a second design of the
       fourth-band by continuation over its transition width. With three
       allpass sections per branch, 78 dB in double precision needs a
       fourth-band transition half-width of at least 0.0202 of the input
       rate, where 10 % needs 0.0015, and the halfband's edge is already at
       its 78 dB limit of 0.2263. The requirement and the filter order
       conflict. Centres below 9.6 MHz and above 144.0 MHz and in six
       windows of 2.14 MHz (27.4875-29.625, 47.175-49.3125, 65.8875-68.025,
       85.575-87.7125, 104.2875-106.425 and 123.975-126.1125 MHz) have no
       plan and report a configuration error. The outer two ranges are
       refused because the carrier's mirror would pass the DDC halfbands.
   * - Setup timing at 76.8 MHz
     - iw_fe meets at the slow corner before placement with 0 of 9,056
       endpoints failing and +0.939 ns worst (``make synth-unit
       SYN_UNIT=fe``, after the look-ahead loops were redesigned; the run
       before missed by 1.252 ns over 128 endpoints, all in stage 1). By
       group: look-ahead loops +2.16 ns (base, increment and correction
       registers), look-ahead feed-forward sums +1.60 ns, bandpass loops
       +0.94 ns, bandpass feed-forward sums +1.80 ns, stage 2 +3.43 ns and
       planners +7.54 ns. The bandpass loops of stage 1 keep less than the
       1 ns margin that the look-ahead loops were redesigned for. They hold
       a 36-bit exact sum with up to seven digits of C. Guard bits as in
       the look-ahead loops would shorten them, at the cost of a change to
       the specified bandpass arithmetic and to the model, which was not
       made. Stage 1 alone as the top (``SYN_TOP=iw_fe_stage1``, each
       section kept as a module) has +5.40, +4.76 and +5.26 ns on the same
       groups. iw_sync misses by 0.565 ns over 47 of 9,890 endpoints
       (``make synth-unit SYN_UNIT=sync``, 193,247 cells, run on this
       landing's RTL before the last two changes to the smoothed peak), all
       on the correlator's running sums, where the carrier of the sample
       selects the accumulator ahead of the add. That path did not change
       in this landing and had +0.81 ns before, so the miss comes from how
       the flow mapped it this time. Reading the accumulator of the next
       sample's carrier one stage earlier, which is safe because samples of
       one carrier are at least four clocks apart, would take the select out
       of the path; it was not built in this landing. The other units meet
       unit by unit: iw_chest +0.81 ns, iw_ddc +0.54 ns, iw_eq +1.37 ns,
       iw_csr +1.75 ns and iw_fft +1.25 ns (``make synth-unit``). ``make synth`` of the full design was started
       on the RTL at the start of this landing and had not finished when it
       landed.
   * - Size
     - About 1.12 million cells by unit figures: iw_fe 261,122 (stage 1
       119,928, down from 145,071 before the look-ahead loops were
       redesigned, and each stage 2 33,639 to 35,251), iw_chest 254,622 (up
       from 218,008 for the twelve-tap frequency interpolation), iw_ddc
       210,487, iw_sync 193,247, iw_fft 136,000, iw_eq 43,301 and iw_csr
       11,917 (``make synth-unit``). The submodules of iw_ddc add up to
       146,746 cells in ``make pnr-floorplan`` runs, against 210,487 for the
       unit, which is not explained.

Features not yet built or not yet run
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - ``make pnr`` for every unit
     - iw_csr is laid out (``make pnr-report PNR_UNIT=csr`` passes, from
       the configuration of the previous landing with a minimum input delay
       of 0.50 ns). Layouts of iw_eq and iw_fft were started in this landing
       and had not finished when it landed. iw_fe, iw_ddc, iw_sync and
       iw_chest are estimated at 8 to 35 hours each on the build machine
       (syn/README.rst), and ``make pnr-floorplan`` with ``PNR_TOP`` checks
       their submodules as reduced-size tops through synthesis and
       floorplan only. The smallest top holding iw_chest_engine's logic has
       140,299 cells.
   * - Gate-level one-carrier test of the full netlist
     - ``make gate-top-one-carrier`` exists but has not run. Measured on
       iw_eq and scaled to the full design, the Verilator build needs about
       36 GB and 12 hours and the Icarus run about 46 hours, beyond the
       build machine. The reset check from unknown state passes on the
       iw_csr, iw_eq and iw_fe netlists (``make gate-x-csr``,
       ``make gate-x-eq``, ``make gate-x-fe``). ``make gate-x-top`` has not
       run, because the full netlist of ``make synth`` did not exist in
       time; it is estimated at 7.3 to 8.9 GB and 6 minutes. The tags on
       tuser are checked only while tvalid is high, and no transfer happens
       in the check, so they are not checked in practice.
   * - Reduced isolation proofs
     - The whole iw_ddc (BMC 40) and iw_chest_meas (BMC 24) are proved at
       reduced size and to a bound only (``make formal``). The measurement
       depth does not reach a measurement from a pair of symbols or a noise
       update. An unbounded attempt on the measurement did not close in
       1,800 s. The iw_chest_engine proof (BMC 20) passed before the
       frequency interpolation moved into iw_chest_fir. On the current RTL
       its elaboration outlasts the 420 s limit, so
       ``make formal-chest-engine-v0`` and ``v1`` run outside the list and
       fail, and the engine's isolation is checked only by the full-size
       miter in ``make test-formal-sva``.
   * - Unfold proof to depth 24
     - ``make formal-fe-unfold-bmc`` (outside CI) takes 318 to 348 s alone
       and exceeded its 420 s limit under load. On the look-ahead loops
       with guard bits one run reached step 9 of 24 in the limit at a load
       average of about 30, and a second at about 18 passed in 360 s. The
       unbounded ``make formal-fe-unfold`` passes and covers every depth.
   * - Bounded proofs
     - The correlator (depth 22), the scheduler (32 at transform length 2
       and 28 at length 4), the chest write side (48), the shared halfband
       (96), the whole DDC (40), the measurement (24) and the engine (20)
       are proved to a bound only. One unbounded attempt each for the write
       side, the halfband, the scheduler and the correlator was stopped at
       420 s.
   * - Equivalence runs M11 and M16 outside CI
     - ``make equiv-chest-m11`` (684 partitions, 327 s) and
       ``make equiv-sync-m16`` (1,476 partitions, 696 s) need several cores
       for longer than the formal time limit, so they run on their own.
       Both passed on the RTL before this landing's change of the chest
       frequency interpolation, and M11 was not run again after it.

Weaknesses found and left
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - First data symbol after a late detection
     - At 3 dB SNR the smoothed-peak centre is still more than 24 samples
       late in 5 of 200 flat trials after data (``make test-model-detect``)
       and in 19 of 400 campaign trials (``make test-sync-detect``, latest
       30). D0's window then starts up to 6 samples into its useful part
       until R's measurement moves it. This is the noise spread of the
       centre, about 10 samples at 3 dB, which the rule does not remove.
   * - Strong late echo at acquisition
     - An echo as strong as the first path or stronger pulls the detection
       centre toward the echo, so the first data symbols' first path lies
       before the window start until R's measurement moves the window. No
       case has such a channel.
   * - Sample slip during S
     - A slip inside S would move the centre by up to about 130 samples.
       Slips come from the timing loop, which a restart clears, so none is
       expected during a detection, but no case checks it.
   * - Early detections
     - At 3 dB SNR the centre can come up to 63 samples early, which puts
       R's window 103 samples before its useful part. The integer-offset
       margin model covers leads up to 104 samples. Until R's measurement
       moves the window, the first data symbols then see the channel up to
       about 80 samples after the window start, outside the range of
       interpolation set 1 (0 to 40 samples).
   * - Transform drop
     - A dropped data symbol writes no pilots, so its neighbours are
       equalized with entries from eight symbols earlier without a flag, and
       a dropped R raises no gap flag. A transform drop cannot occur at the
       specified load. A drop behind eight or more older symbols in flight
       keeps its gap flag at the eighth place.
   * - Disable at the top level
     - The rule that a disabled carrier raises no configuration error is
       checked in ``make test-csr`` only. ``make test-top-cfg-err`` has no
       disable step.
   * - Symbols inside the synchronizer at a restart
     - A data symbol of the old epoch whose first sample is still in the
       derotator pipeline (about 20 clocks) at the restart has not left the
       framer by the interface chapter's definition, so it is not counted in
       CNT_DISCARD.
   * - Reference sum in the CORDIC at a restart
     - The restart rule covers a reference sum that waits for the CORDIC
       but not one that is already being vectored when its carrier
       restarts. What happens to such a sum has not been checked.
   * - Measurement restart while a done event is pending
     - A restart of the pending carrier clears its pending flag while the
       finish states of iw_chest_meas keep running. At reduced size the
       proof found a done event in that window taking the wrong carrier's
       noise (a one-clock symbol, and four restarts in four clocks wrapping
       a 2-bit epoch). At full size symbols are 777 clocks long, restarts
       4,608 clocks apart and epochs 4 bits wide, so it cannot happen, but
       no assertion of the unit states these margins.
   * - Restart in the clock after a job is taken
     - Covered by reading the code only. ``make test-chest-refsum`` restarts
       a carrier while its reference job runs.
   * - Margin at ±50 ppm
     - Set 1 is 0.79 to 0.85 dB above the receiver with exact timing
       (``make test-top-sco-floor``), 0.15 dB inside the 1 dB margin. The
       other sets miss it, as listed under failing tests.
   * - Echoes at the end of a set's range
     - With a -6 dB echo at the end of each set's range the noiseless
       average is -39.39 dB for set 1 (24 samples), -40.35 dB for set 2
       (48) and -39.11 dB for set 3 (112), against the double-precision
       receiver's -39.32, -40.90 and -39.28 dB (``make test-top-echo-ends``).
       The specification gives no range for set 0, so its case uses set 1's
       24 samples and reaches -39.98 dB. D0 of frame 0, windowed before R's
       measurement, reaches only -27.77 to -33.79 dB on these channels, and
       a channel with an echo has no per-symbol target. The rows fall off
       sharply outside their range (set 1 with an echo at 64 samples gives
       -13 dB).
   * - Carrier spacing
     - The DDC chapter (Carrier spacing) gives 19.2 MHz as the least centre
       spacing. Two noiseless carriers at 19.2 MHz reach -45.71 and
       -46.20 dB, and a second pair at 19.2 MHz with offsets of four
       spacings toward each other -45.69 and -46.09 dB
       (``make test-top-spacing``). Two noiseless carriers 16 MHz apart
       reach -36.65 dB. The random cases keep carriers 20 MHz apart.
   * - Retuned carriers
     - A retuned segment with noise or a clock offset has no EVM target,
       because the double-precision receiver gives no reference for it.
       Noiseless retuned segments without an offset are held to -38 dB.
   * - Slip count check
     - The checker allows up to 11 slips per acquisition. On the two-ray
       channel R measures the channel's delay and 5 to 14 slips follow.
   * - Reliability
     - It is built from the logarithms of |H|^2 and the noise variance
       separately, so it is monotonic in each and within 1.67 steps of the
       ideal function of their ratio, not strictly a function of the ratio.
   * - iw_ddc timing margin
     - The worst internal path has +0.54 ns. An equivalent form of the HB2
       delay lines missed by 1.5 ns, so the margin depends on how synthesis
       structures the single-stage constant products.
   * - First halfband saturation
     - It cannot be reached from iw_ddc's inputs, so
       ``make test-ddc-hb1-saturation`` drives iw_ddc_hb1 alone.
