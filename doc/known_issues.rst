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
   * - ``make synth-unit SYN_UNIT=sync`` fails
     - Outside CI. ``make synth-unit SYN_UNIT=sync`` fails on 36 paths from
       epoch_i to data_start_o, which pass through the epoch compare of
       iw_sync's output without a flop. They meet setup within the unit's
       port budgets. In the block epoch_i comes from flops of iw_csr and
       data_start_o ends at iw_fft, so they are paths between units and not
       between ports of the block, where ``make synth`` counts none. Hold
       before placement, which made every unit fail before, is now repaired
       in the timing step as in ``make synth``; of the units only iw_csr was
       run again with that step (it passes), and the iw_sync count above is
       from the run before it, on the same RTL.
   * - ``make test-top-sco-sets`` fails
     - At ±50 ppm interpolation sets 0, 2 and 3 miss the 1 dB margin over
       the receiver with exact timing (synchronization chapter, Sampling
       clock offset). Set 0 is 1.51 and 1.51 dB above it, set 2 1.08 and
       0.93 dB and set 3 1.50 and 1.37 dB (+50 and -50 ppm). On an earlier
       landing the double-precision receiver was within 0.02 dB of the
       design in every case, so the loss comes from the rows and not from
       their implementation. It follows the noise gains of the sets, because the
       intercarrier interference on the pilots passes the rows like noise.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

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
   * - Setup margin of the stage-1 bandpass loops
     - Every unit meets setup at the slow corner before placement, mapped
       at the slow corner with Kogge-Stone carries. In the whole netlist of
       ``make synth`` iw_fe has +0.939 ns, iw_ddc +5.218 ns, iw_sync
       +1.411 ns, iw_fft +0.606 ns, iw_chest +0.520 ns, iw_eq +4.970 ns and
       iw_csr +3.572 ns. The frequency interpolator's turn in iw_chest
       (u_fir turn_re_q) has given +0.400 ns, +0.023 ns and +0.520 ns in
       runs of the same RTL over earlier landings, so the mapping of that
       multiply varies by up to 0.7 ns between runs and its margin is thin.
       In iw_fe the look-ahead loops have +2.16 ns and their
       feed-forward sums +1.60 ns, but the bandpass loops of stage 1 have
       +0.94 ns, 0.06 ns short of the 1 ns margin that the look-ahead loops
       were redesigned for. They hold a 36-bit exact sum with up to seven
       digits of C. Guard bits as in the look-ahead loops would shorten
       them, at the cost of a change to the specified bandpass arithmetic
       and to the model, which was not made. This is the third attempt at
       iw_fe's clock, and the clock itself is met.
   * - Size
     - 1,053,130 cells, 60,852 flops and 34 SRAM macros in ``make synth``,
       before its timing step's hold buffers: iw_chest 284,563, iw_fe
       261,122 (stage 1 119,928, down from 145,071 before the look-ahead
       loops were redesigned), iw_sync 197,875, iw_fft 133,476, iw_ddc
       119,897, iw_eq 43,533 and iw_csr 12,656. Five units are past the
       40,000 cells of one layout and are laid out in part (see below).

Features not yet built or not yet run
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - ``make pnr`` on this landing's flow
     - ``make pnr`` was not run to its end on this landing's flow: its
       layouts were run one by one with ``make pnr-layout PNR_LAYOUT=name``,
       the target that it runs for each. csr, fft_symbuf, chest_meas,
       sync_framer, ddc_hb1 and fe_serial pass. eq (iw_eq whole, 3 cores)
       was still in the detailed route after 4 h 20 min, with up to five
       layouts and ``make synth`` sharing the eight cores. The eq route had ended its 64 iterations with one
       violation left and was in the antenna repair; whether the router
       clears it there is not known, and a violation left fails the layout.
       So whether iw_eq now meets hold at its macro inputs, as chest_meas
       does after the route hold step repaired -0.167 ns there, is not
       known either. The flow's inputs
       changed after the first layouts of this landing (the macro power
       grid, below under make pnr for every unit), and all seven layouts
       were started again after that change.
   * - ``make pnr`` for every unit
     - Only iw_csr and iw_eq are laid out whole. iw_fft, iw_chest, iw_sync,
       iw_ddc and iw_fe are laid out in part, by one module each: the
       symbol buffers, the channel measurement, the framer, one first
       halfband of four and one serial allpass section of eighteen.
       Their other modules (syn/README.rst, Layout, gives each with its
       cells) are not laid out: at the measured rates they take from about
       an hour to more than ten hours each, iw_chest_fir (165,738 cells)
       is past the about 60,000 cells that a detailed route can take on the
       build machine, and the seven layouts of the list already fill a
       working session on its eight cores. ``make synth`` times every one
       of them before placement, with every path between them; no placed
       or routed timing of them exists. The power grid of the SRAM macros
       left the Metal5 stripes of every macro away from the core ring
       unconnected until this landing (the first fft_symbuf layout failed
       the final report's power-grid check). iw_csr has no macro, and the
       iw_eq layout of this landing, which has the new grid, had not
       finished (above).
   * - Routed nets are counted by their wires
     - ``make pnr-report`` counts a signal net as routed when it has wires;
       an open inside a routed net is not looked for apart from the
       router's own checks, and no layout-versus-schematic or foundry DRC
       run (the kit's KLayout decks) is part of ``make pnr``. The route
       hold step routes again the nets of the cells that it adds or moves,
       which makes such a check more useful than before.
   * - Gate-level one-carrier test of the full netlist
     - ``make gate-top-one-carrier`` exists but has not run. Measured on
       iw_eq and scaled to the full design, the Verilator build needs about
       36 GB and 12 hours and the Icarus run about 46 hours, beyond the
       build machine. ``make gate-x-top`` passes on the netlist of
       ``make synth``, but it checks the tags on tuser only while tvalid is
       high, and no transfer happens in that check, so at the top they are
       not checked in practice.
   * - Gate-level checks of the unit netlists
     - The reset check from unknown state passes for every unit
       (``make gate-x-fe``, ``gate-x-ddc``, ``gate-x-sync``,
       ``gate-x-fft``, ``gate-x-chest``, ``gate-x-eq``, ``gate-x-csr``). The
       iw_fft, iw_csr, iw_sync and iw_chest netlists are of this landing's
       RTL (the iw_sync and iw_chest ones from ``make synth-unit``, given to
       the check with ``GATE_NETLIST``), and the routed netlist of the iw_csr
       layout passes too. The whole netlist of ``make synth``
       passes ``make gate-x-top``, with the RTL that the synthesis row names.
       ``make gate-eq`` compares the iw_eq netlist with its RTL clock by
       clock on one short case, with the tags on tuser compared on real
       transfers. ``make gate-fft`` compares the iw_fft netlist with its RTL
       clock by clock on one short case, with one whole symbol of each of
       the four carriers. Only iw_eq and iw_fft are compared with the RTL at
       gate level, each on one short case. Neither case has a restart while
       a symbol is in flight, and the iw_fft case covers only the first
       symbol of each carrier.
   * - Unit coverage under 90 %
     - ``make coverage`` measures the top-level cases only. The whole RTL is
       at 94.7 % of lines and 94.9 % of branches, and iw_ddc at 100 %, but
       iw_fe is at 86.9 % of lines and 83.8 % of branches and iw_fft at
       88.9 % of branches. The uncovered iw_fe groups are functions that run
       only at elaboration and that Verilator counts as lines (the digit,
       weight and mask functions of iw_fe_guard_mul and the bound functions
       of iw_fe_planner), the clear of the serial section (stage 1 is shared
       and never cleared), the planner's disabled and failed second step,
       and the saturation of the stage outputs, which the top-level levels
       never reach. The uncovered iw_fft branches are the butterfly's
       saturation and the scheduler's drop and release paths after a drop,
       which the specified load never reaches. Unit tests aim at some of these paths
       (``make test-fe-planner`` at the planner's failures, ``make
       test-fft-drop`` at the drop), but the coverage run does not include
       the unit tests, and their coverage was not measured. No exclusion was
       added for these groups.
   * - Reduced isolation proofs
     - The whole iw_ddc (BMC 40) and iw_chest_meas (BMC 24) are proved at
       reduced size and to a bound only (``make formal``). The measurement
       depth does not reach a measurement from a pair of symbols or a noise
       update. An unbounded attempt on the measurement did not close in
       1,800 s. The iw_chest_engine proof (BMC 20,
       ``make formal-chest-engine-v0`` and ``v1``) reads interpolation rows
       of two taps and an identity output turn, and its depth does not reach
       an RE. It took 281 s of the 420 s limit on a heavily loaded host.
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
   * - Equivalence runs M11, M16 and M41 outside CI
     - ``make equiv-chest-m11`` (805 partitions, 629 s on this landing's
       RTL), ``make equiv-sync-m16`` (1,476 partitions, 1,379 s) and
       ``make equiv-ddc-m41`` need several cores for longer than the formal
       time limit, so they run on their own. M11 and M16 pass on this
       landing's RTL. The M41 run proved 272 of its 8,776
       partitions in 18 minutes, none failed, and it was stopped to free the
       build machine, so M41 is one of the two waived rows of the mutant
       table.

Weaknesses and limits
---------------------

These were found by tests, reviews and probes. None fails a test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - First data symbol after a late detection
     - At 3 dB SNR the smoothed-peak centre is still more than 24 samples
       late in 5 of 200 flat trials after data (``make test-model-detect``)
       and in 20 of 400 campaign trials (``make test-sync-detect``, latest
       30). D0's window then starts up to 6 samples into its useful part
       until R's measurement moves it. This is the noise spread of the
       centre, about 10 samples at 3 dB, which the rule does not remove.
   * - Strong late echo at acquisition
     - An echo as strong as the first path or stronger pulls the detection
       centre toward the echo, so the first data symbols' first path lies
       before the window start until R's measurement moves the window. No
       case has such a channel.
   * - Early detections
     - At 3 dB SNR the centre can come up to 63 samples early, which puts
       R's window 103 samples before its useful part. The integer-offset
       margin model covers leads up to 104 samples. Until R's measurement
       moves the window, the first data symbols see the channel up to about
       80 samples after the window start. The channel estimator turns them
       to the placement that R measured (channel estimator chapter, Windows
       placed before R's correction), which ``make test-chest-early`` checks
       at leads of 15 and 68 samples and a lag of 22, and
       ``make test-top-first-symbols`` at the top level with the first S
       sent up to 60 samples early. A lead of more than 104 samples lets the
       previous symbol reach into the window through an echo of 24 samples,
       which no turn undoes.
   * - Transform drop behind eight symbols in flight
     - A transform drop cannot occur at the specified load. A drop behind
       eight or more older symbols in flight keeps its gap flag at the
       eighth place, so the flag then lands on an older symbol. At the top
       level only a dropped data symbol is forced
       (``make test-top-fft-drop``). A dropped R is checked in the chest
       unit only (``make test-chest-drop``), and what iw_sync does without
       R's bins has not been checked.
   * - Disable at the top level
     - The rule that a disabled carrier raises no configuration error is
       checked in ``make test-csr`` only. ``make test-top-cfg-err`` has no
       disable step.
   * - Symbols inside the synchronizer at a restart
     - A data symbol of the old epoch whose first sample is still in the
       derotator pipeline (about 20 clocks) at the restart has not left the
       framer by the interface chapter's definition, so it is not counted in
       CNT_DISCARD.
   * - Margin at ±50 ppm
     - Set 1 is 0.60 and 0.65 dB above the receiver with exact timing
       (``make test-top-sco-floor``), 0.35 dB inside the 1 dB margin. The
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
   * - Cumulative phase over a missing symbol
     - A data symbol whose previous data symbol is missing takes the
       cumulative phase of its previous stored symbol without the bin-shift
       turn 64 q D over the distance between them (design review N5). After
       a transform drop with a bin shift of 2 the symbols on both sides of
       the gap interpolate pilots of opposite sign. A transform drop is
       unreachable at the specified load, and these symbols are flagged
       stale.
   * - Drift during dropped measurements
     - A pair that sends no loop measurement adds neither the drift nor the
       frequency that the loops have not yet removed (design review N6). At
       50 ppm, within about 100 symbols of an acquisition, one faded symbol
       leaves the tracked offset about 0.1 sample short for the next three
       symbols, and a fade of many frames before rho has converged can drift
       the window beyond the range of the R search margin. No test covers
       it.
   * - Reliability
     - It is built from the logarithms of the squared channel magnitude and the noise variance
       separately, so it is monotonic in each and within 1.67 steps of the
       ideal function of their ratio, not strictly a function of the ratio.
   * - iw_sync timing margin
     - The worst path, the correlator's products of the newest and the
       middle sample and their sum in one stage (s5_in_im_q), had +0.549 ns
       in an earlier ``make synth-unit SYN_UNIT=sync``. The same RTL gave
       +1.327 ns with the correlator synthesized alone
       (``SYN_TOP=iw_sync_corr``), and the unit's worst path on this
       landing's RTL is elsewhere at +1.411 ns, so the margin depends on how
       synthesis maps those products.
   * - First halfband saturation
     - It cannot be reached from iw_ddc's inputs, so
       ``make test-ddc-hb1-saturation`` drives iw_ddc_hb1 alone.
   * - Noiseless random carriers with a clock offset
     - They are held to the design error against the double-precision
       receiver (at or below -42 dB, Noise budget, Total) and not to -38 dB,
       because the double-precision receiver itself reaches only -33.7 to
       -35.0 dB on such carriers of the random seeds, which the noise budget
       (Limits of the budget) expects of the algorithm. At about 40 ppm that
       limit lets the design sit up to 0.64 dB above the receiver, where the
       earlier margin allowed 0.3 dB.
   * - Reference detection floor
     - The double-precision receiver's detector takes its energy floor as
       10^-3 of the largest energy of the run, not the synchronization
       chapter's E >= 65,536 of the correlator's integer scale. No case has
       been found in which the two floors give different detections.
   * - Unwritten RAM words
     - The simulation models clear their record of written words only at
       reset. A word left from before a carrier restart counts as written,
       so reads of stale words after a restart are not checked. Reads in a
       clock with rst_ni low return poison but are not counted. A poison
       word is found only through the tests' comparison with the model, and
       no flag follows it through the logic.
   * - Storage check
     - ``make elab`` counts flops that shift within a register group or are
       written through an address decode. Copies from one register to
       another of a different name, and groups whose entries each have their
       own logic (per-carrier accumulators), are not counted as storage, and
       capture registers that share a data bus are counted as address
       storage. The delay line odd_q of iw_ddc_hb2 has one tap and could be
       a macro, and it is listed only because its module is over the limit.
   * - Offset register in track and low-energy runs
     - The random cases print FRAC_OFFSET after the last frame but do not
       compare it with the model, so the rule that an S check in track leaves
       it unchanged is not checked at the top level. No test runs the
       correlation filter over samples whose energy is below 65,536.
   * - R after stronger data
     - On a noiseless two-ray channel after data 20 to 23 dB stronger than S,
       R's window starts only 15 to 19 samples before its useful part,
       against about 40 after data of equal power (``make test-sync-unit``),
       because the echo and the data pull the smoothed power's peak. D0's
       window can then start up to one sample into its useful part until
       R's measurement moves it.
   * - Counter clear
     - The counters have no read-and-clear. Software that reads a counter and
       then writes CNT_CLEAR loses the events between the two transfers.
   * - Restart in the clock of a data start
     - ``make test-top-restart-clock`` gives the same discard count whether
       the restart lands in the clock of the data start or one clock later,
       so it would not find a restart one clock late in that case.
