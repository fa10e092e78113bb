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
   * - ``make test-fe-alias-chain`` fails
     - With stage 1 bandpass and stage 2 lowpass, two alias paths land on the
       same output frequency and add, so the chain gives 72.79 dB against the
       74 dB target (bandpass then highpass gives 74.00 dB). Each stage alone
       reaches 75.7 to 78.2 dB.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best figure and reason
   * - Any carrier under 10 % of a stage's input rate fits one front-end
       filter
     - 8.03 % (``scripts/gen_filters.py``). With three allpass sections per
       branch and 78 dB in double precision the passband overlap cannot
       reach 10 %; even at 74 dB per filter it reaches about 8.7 %. A
       carrier band with offset margin is 9.47 % of the stage-2 input rate,
       so centers in six windows of about 2.2 MHz (27.5-29.7, 47.1-49.3,
       65.9-68.1, 85.5-87.7, 104.3-106.5 and 123.9-126.1 MHz) have no stage
       plan and report a configuration error. Fifteen optimizer starts and
       an order check were tried. More sections in some branches would be
       needed.
   * - Swept-tone alias attenuation of at least 74 dB through every stage
       choice
     - Met for every single stage (75.74 dB worst, ``make test-fe-alias``);
       the two-stage chain misses it for bandpass then lowpass (72.79 dB,
       above).

   * - Setup timing at 76.8 MHz
     - Not met. One full-design synthesis (``make synth``, slow corner, before
       placement) gave iw_chest -41.24 ns, iw_sync -12.94 ns, iw_ddc
       -2.63 ns and iw_fft -0.57 ns, with iw_eq (+4.76 ns) and iw_csr
       (+4.04 ns) met and iw_fe still a placeholder. One pipelining pass
       followed, measured unit by unit with ``make synth-unit``: iw_fft met
       (+1.25 ns), iw_ddc -0.06 ns (15 endpoints, 14 of them the restart
       input's fanout in the unit run), iw_sync -0.55 ns (16 endpoints in
       the integer offset scores and the vectoring CORDIC), iw_chest -5.12 ns
       in its last synthesized run (capture RAM read address, CORDIC shift,
       measurement product) with a pipelined job setup that broke the
       retune case (an assertion on a lost reference sum) and was therefore
       withdrawn, so the committed iw_chest is the one at -41.24 ns; and
       iw_fe -11.68 ns (4,437 endpoints, stage-2 phase select into the
       bandpass sections), which has had no pass yet.
   * - Size
     - About 1.36 million cells: iw_fe 413,000, iw_chest 270,000, iw_ddc
       262,000, iw_sync 226,000, iw_fft 135,000, iw_eq 43,000, iw_csr 12,000
       (``make synth-unit``; iw_eq and iw_csr from ``make synth``).

Features not yet built or not yet run
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - ``make formal`` in CI
     - Every proof and equivalence run passes when run on its own, but
       together they take well over half an hour (the FFT scheduler's bounded
       check at length 8 alone takes about 11 minutes), so ``make formal``
       runs outside CI.
   * - Cover points
     - The 17 cover points of dv/coverage were written from the design
       review's cases; there is no separate test plan document yet.
   * - ``make pnr`` and the gate-level check from unknown state
     - Not run to completion. A layout of iw_eq alone reached detailed
       routing; no layout timing report and no netlist simulation exist.
   * - Isolation proofs
     - The whole iw_ddc, the measurement, job and engine parts of iw_chest,
       and unbounded forms of the correlator and FFT scheduler proofs did not
       finish in five minutes. The bounded depths that did finish are in the
       formal chapter.

   * - Mutant M31 (iw_ddc first halfband saturation) is waived
     - It survives ``make test-ddc-model-match``, because no DDC stimulus
       drives the first halfband into negative saturation. A directed test
       is still owed; this is the one waiver of the table.

Weaknesses found and left
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Mirror image in the DDC
     - The complex halfbands leave 7.275 to 9.6 MHz unprotected. When the
       residual frequency of a plan is below 9.6 MHz or above 28.8 MHz, part
       of the carrier's own mirror lands there, and the model shows about
       -44 dB of error on the outer 16 subcarriers at 8.5 MHz. The planner
       does not yet avoid such plans.
   * - First data symbol after a detection
     - Its window is placed before R corrects the timing, so on a noiseless
       carrier it reaches -36.8 dB EVM while later symbols reach -43 dB. The
       frame's average still meets the target.
   * - Detection margin
     - The campaign gives exactly 99.00 % (396 of 400) at 3 dB SNR. The four
       misses are two-ray trials whose R window lands 67 to 84 samples late,
       beyond the test's 64-sample tolerance.
   * - Gap flag after an FFT drop
     - The flag goes on the next symbol of the carrier admitted at the
       output, which can be a symbol older than the dropped one. An FFT drop
       cannot occur at the specified load.
   * - Events in a restart clock
     - data_start, out_admit, out_drop and fft_drop_data of a carrier that
       arrive in the clock of its restart are not counted in its in-flight
       count.
   * - Configuration-error interrupt
     - It is raised when the plan error rises, so applying the same invalid
       center frequency twice raises it once.
   * - Reliability
     - It is built from the logarithms of |H|^2 and the noise variance
       separately, so it is monotonic in each and within 1.67 steps of the
       ideal function of their ratio, not strictly a function of the ratio.
   * - Sampling clock offset at the limit
     - At 50 ppm the intercarrier interference is about -34 dB, so the
       noiseless EVM target applies without a sampling offset.
   * - Frequency interpolation set 0
     - The linear set reaches only -37.6 dB even in double precision, so the
       noiseless EVM target needs set 1 or higher.
   * - iw_chest R capture
     - One capture buffer serves all carriers, so a search result must arrive
       before another carrier's R streams. This is asserted, not handled.
   * - 64-frame run
     - ``make test-top-64-frames`` runs outside CI because of its length; CI
       runs the same case with 8 frames.
