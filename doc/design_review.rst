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
     - ``make test-sync-unit`` (an injected R correction is taken into the timing loop); a run over hundreds of frames with a sampling offset has not been made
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

Changes after the review
------------------------

Integration changed two rules of the plan. The framer now moves its window in
one step of up to 96 samples when the timing error exceeds twelve samples,
which only happens after R corrects the timing of a new detection, instead of
one sample per symbol. The correlator no longer detects a plateau whose start
was cut by the hold-off, and it ignores samples whose older half holds less
than 3/8 of the newer half's energy. Both changes are described in the
synchronization chapter. Neither has had an independent review of the kind
above yet.
