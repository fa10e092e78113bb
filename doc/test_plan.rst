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
     - bit-exact against the DDC model, saturation of the first halfband,
       isolation of the time-shared halfband and of the whole DDC at reduced
       size
   * - Correlator, framer, derotation, integer offset search
     - ``make test-sync-unit``, ``make test-sync-detect``,
       ``make test-sync-rsearch-margin``, ``make test-sync-cut-plateau``,
       ``make test-sync-restart-clock``, ``make test-sync-slip-on-s``,
       ``make test-model-detect``, ``make formal-sync-corr-v0`` to ``v3``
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
       ``restart``, ``sets``, ``refsum``, ``rback``, ``wrap``, ``flat``
       (each as ``make test-chest-NAME``), ``make formal-chest-write-v0`` to
       ``v3``, ``make formal-chest-jobs-v0`` to ``v3``,
       ``make formal-chest-meas-v0`` and ``v1``
     - pilots, interpolation sets on flat channels, common phase, noise
       variance, reference jobs across restarts, R symbols of two carriers
       back to back, isolation of the write side, the job queue and the
       measurement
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
       error on every invalid apply and none for a disabled carrier
   * - Whole receiver
     - ``make test-top-one-carrier``, ``make test-top-snr30``,
       ``make test-top-four-aligned``, ``make test-top-64-frames``,
       ``make test-top-interp-sets``, ``make test-top-set3-flat``,
       ``make test-top-window-step``, ``make test-top-late-detection``,
       ``make test-top-reacquire``, ``make test-top-random``,
       ``make test-top-random-more`` and ``make test-top-random-reduced``
       (outside CI)
     - EVM targets for every interpolation set, after a window step, a late
       detection and a re-acquisition after data, lost symbols, tags, order,
       whole symbols, counters
   * - Sampling clock offset
     - ``make test-top-sco``, ``make test-top-slip-on-r``,
       ``make test-top-sco-floor``, ``make test-top-sco-100``,
       ``make test-top-sco-long`` (outside CI)
     - EVM against the receiver with exact timing, 100 and 1,000 frames at
       ±50 ppm without a lost symbol or loss of lock
   * - Flow control and errors
     - ``make test-top-random-stall``, ``make test-top-overflow``,
       ``make test-top-restart``, ``make test-top-retune``
     - stalls within and beyond the specified pattern, drops counted and
       flagged, restarts and retunes of one carrier under traffic
   * - Reset
     - ``make test-top-reset``, ``make test-csr``
     - reset in mid-traffic, an APB access in the first clock after reset
   * - Concurrent SVA forms of the proofs
     - ``make test-formal-sva``
     - every proof harness at full size under random inputs
   * - Gate-level reset
     - ``make gate-x-csr``, ``make gate-x-eq``, ``make gate-x-fe``,
       ``make gate-x-top`` (outside CI)
     - a netlist started from unknown state leaves reset with every control
       output known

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
runs the test named in its row, which must fail.
