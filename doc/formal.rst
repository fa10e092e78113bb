Formal proofs
=============

The proofs run under SymbiYosys. Yosys reads the unit RTL through read_slang
with IW_FORMAL and IW_NO_ASSERT defined, so the IW_PROVE lines of the units
and of the harness are the properties, and an assumption drives rst_ni low in
the first clock only unless a harness says otherwise. Every harness sits in
formal/<unit>/ beside its .sby file. Each property of a harness is written as
IW_PROVE for the proof and again as IW_ASSERT, except the helper properties
that only serve an induction, which are IW_PROVE alone.

``make formal`` runs every job through the test runner. A job passes only when
SymbiYosys reports PASS. A failed property, an undecided induction, an error
and a time-out (300 s for each task) all fail the job. The build folder of these jobs is
build/formal/.

Isolation of carriers
---------------------

Isolation is shown with a miter. A harness holds two copies of the unit whose
inputs are identical except for those of one carrier, the victim, which each
copy takes from its own free inputs. The properties state that every output
that belongs to another carrier is identical in the two copies. The victim is
a parameter, so each unit has one task per carrier (v0 to v3), and the slot
counter and all other control inputs are shared.

In the write-side proof of iw_chest only the payload of the victim's bins
differs. Their valid bits, symbol kinds, epochs, first and last flags and
timing are shared by the two copies, so a fault in which the mere timing of one carrier's symbols
disturbs another is outside that proof.

Registers without a reset start at zero in both copies (setundef -zero -init
after memory_map). Otherwise the two copies would start from different data
and differ for reasons that have nothing to do with isolation.

.. list-table::
   :header-rows: 1

   * - Job
     - Unit under proof
     - Victim inputs that differ
     - Outputs compared
     - Size
     - Engine and depth
   * - formal-ddc-hb2-v<n>
     - iw_ddc_hb2, the filter shared by the four carriers
     - data, restart
     - data_o in the slots of other carriers, carrier_o always
     - full width
     - smtbmc bitwuzla, bmc 96
   * - formal-sync-corr-v<n>
     - iw_sync_corr with its four delay memories
     - valid and data in the victim's slot, restart, epoch, threshold
     - row_o of other carriers, carrier always
     - full width, 4-point symbols
     - smtbmc bitwuzla, bmc 22
   * - formal-chest-write-v<n>
     - iw_chest_write
     - data, frame, data index, window offset and bin shift of the victim's
       bins
     - start and done events, continual-pilot and R capture outputs, symbol
       memory writes and pilot table writes of other carriers
     - full width
     - smtbmc bitwuzla, bmc 48

The correlator proof reads a copy of iw_pkg in which FftN is 4 and FftLog2 is
2, made by a sed rule in formal/sync/formal.mk, so that the running sums,
the middle and the oldest sample of a window are all in use within the depth.
That harness also replaces iw_ram_1p by a model with the same behaviour and
packed storage, because its helper properties compare the memory words of the
two copies by hierarchical name and Yosys reads no unpacked memory word that
way. All correlator registers reset to zero, so the harness holds rst_ni high
and starts both copies from zero.

The helper properties of the correlator harness state that every register and
memory word of another carrier agrees in the two copies. They hold to the
depth given, but they did not give an induction proof. Both yices and
bitwuzla ran for minutes on the first induction step without an answer, and
BMC past about 22 clocks grows too slow for the time limit.

Restart, epoch and in-flight count
----------------------------------

formal-csr-carrier proves iw_csr_carrier with all inputs free, unbounded, by
4-induction with smtbmc yices. The harness keeps its own count of clocks since
the last restart, the age of the oldest restart request that has not been
served, and a model of the in-flight count built from the event rules of the
internal streams. Helper properties tie the holdoff counter of the unit to
these counts, which makes the proof close at depth 4.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - restart_spacing_p
     - two restart pulses of the carrier are at least 4,608 clocks apart
   * - restart_served_p
     - a restart request from iw_sync is served within 4,608 clocks
   * - epoch_steps_p
     - the epoch changes exactly when restart is high, by one
   * - cfg_held_p
     - the applied configuration changes only when restart is high
   * - flight_count_p
     - the in-flight register read at offset 0x38 equals the model count
   * - gap_set_p
     - gap_set pulses one clock after a restart whose count, with the events
       of its clock, is not zero, and one clock after the symbol that
       follows a transform drop becomes the oldest in flight

The in-flight model assumes that the events keep the count within 0 to 255,
that out_admit and out_drop never meet, and that a transform drop has fewer
than eight older symbols in flight, because the model keeps its gap flags by
sequence number and does not clamp them. Helper properties tie the unit's
gap marks to those flags.

Output admission and reservation
--------------------------------

The eq harness drives iw_eq_buffer as iw_eq does. A symbol is reserved only
while space_o is high, and an RE is written only while the harness owes REs
to admitted symbols. The RAM data are free.

.. list-table::
   :header-rows: 1

   * - Job
     - Size
     - Engine and depth
     - Properties
   * - formal-eq-buffer-prove
     - 6 REs per symbol, DC at 2, 16-entry buffer
     - smtbmc yices, 4-induction
     - reservation accounting, descriptor and output queue bounds
   * - formal-eq-buffer-prove_full
     - 768 REs per symbol, 2,048-entry buffer
     - smtbmc yices, 4-induction
     - the same
   * - formal-eq-buffer-order
     - 6 REs per symbol, DC at 2, 16-entry buffer
     - abc bmc3, bmc 20
     - the above, and whole symbols in admission order
   * - formal-eq-buffer-cover
     - 6 REs per symbol, DC at 2, 16-entry buffer
     - smtbmc yices, cover 20
     - a symbol's last RE leaves while a second symbol is held

The small size keeps the ratio of buffer size to symbol size of the full
design (16 / 6 against 2,048 / 768), so at most three symbols are held or
reserved at once in both. The properties are the following.

* The reservation equals the REs still owed to admitted symbols plus twice the
  written words plus the half word (reserve_conserved_p). Nothing is lost or
  counted twice between admission and read.
* The reservation equals 768 (or 6) times the number of queued descriptors
  minus the read index of the head symbol (reserve_per_symbol_p and, in the
  unit, reserved_per_symbol_p).
* At most three descriptors are queued (desc_three_p), the four-entry
  descriptor queue never overflows, the reservation never passes the buffer
  size and the output queue never holds more than four entries.
* In the order task, every beat belongs to an admitted symbol, tlast is on
  exactly the last RE of each symbol, v runs in order around DC, and carrier,
  frame, data index and gap flag are those of the oldest admitted symbol that
  has not ended.

Proofs of other units
---------------------

.. list-table::
   :header-rows: 1

   * - Job
     - What is proved
     - Size, engine and depth
   * - formal-fft-sched-bmc8, -bmc16
     - the FFT scheduler transforms every completed symbol once, in order per
       carrier, within the wait bound, and drops none at the specified load
     - transform length 8 (64 clocks) and 16 (80 clocks), smtbmc yices, bmc
   * - formal-fft-sched-cover8
     - a read from the last symbol buffer is reachable
     - length 8, cover
   * - formal-fe-unfold, formal-fe-unfold-bmc
     - the unfolded look-ahead allpass equals the serial form of the same
       quantized recursion from any common state
     - 2-induction, and bmc 24
   * - formal-fe-exact
     - with widths that do not round, the look-ahead section equals the
       original serial allpass (a = 5/8)
     - bmc 8
   * - formal-fe-decay
     - from any state, zero input brings the serial section to zero within 30
       clocks and the look-ahead section within 18 (a = 7/8, 8 bits)
     - bmc 32

These jobs are defined beside their harnesses in formal/fft/ and formal/fe/
and were not run with the jobs above.

Simulation counterparts
-----------------------

The properties of single units also run in Verilator as concurrent SVA in the
unit RTL. They are restart_spacing_a, restart_bumps_epoch_a,
epoch_only_on_restart_a and cfg_only_on_restart_a in iw_csr_carrier, and
reserved_in_range_a, out_no_overflow_a, desc_no_overflow_a,
reserved_per_symbol_a and desc_three_a in iw_eq_buffer. The miters need two
copies of a unit, and the harness properties need the harness counters, so
their IW_ASSERT forms are read only with the harness and are not run in the
unit testbenches.

Results
-------

The jobs below were run on one host with other builds sharing its eight cores.
A copy of iw_sync_corr with a seeded fault that gives the victim's rows the
label of another carrier failed formal-sync-corr-v1 at step 9, which shows that
the miter sees such a fault.

.. list-table::
   :header-rows: 1

   * - Job
     - Result
     - Time (s)
   * - formal-ddc-hb2-v0 .. v3
     - pass
     - 82 to 94 each
   * - formal-sync-corr-v0 .. v3
     - pass
     - 19 to 24 each
   * - formal-chest-write-v0 .. v3
     - pass
     - 55 to 62 each
   * - formal-csr-carrier
     - pass (induction)
     - 1
   * - formal-eq-buffer-prove
     - pass (induction)
     - 1
   * - formal-eq-buffer-prove_full
     - pass (induction)
     - 6
   * - formal-eq-buffer-order
     - pass
     - 29
   * - formal-eq-buffer-cover
     - reached at step 12
     - 1

What is not proved
------------------

* The whole iw_ddc was tried as a miter. BMC reached 55 of the 180 clocks
  that a carrier needs before its first valid output in about four minutes,
  so only the shared halfband is proved. The mixer and the first halfband are separate
  instances per carrier.
* The correlator and the write side of iw_chest are proved to a bound only.
  The chest write depth does not reach the end of a symbol (777 bins), so the
  done event and the slot wrap after five symbols are not covered.
* iw_chest_meas, iw_chest_jobs and iw_chest_engine have no isolation proof.
  The engine needs several stored symbols before its first output, far beyond
  any depth that runs here.
* The framer, derotator, integer offset search and loops of iw_sync have no
  proof.
* Delivery of data values through the output buffer is not proved, because
  the proof leaves the RAM data free. Progress of the output is not proved,
  because tready is free.
* hb2 takes the taps of the clock in which rst_ni is low under the carrier
  label of the clock before, so the first outputs after reset carry another
  carrier's samples. The harness keeps the victim's data identical while
  rst_ni is low. iw_ddc hides these outputs, because valid stays low until a
  carrier has run for its settling time.

Equivalence of surviving mutants
--------------------------------

Three rows of the mutant table survive their tests because the fault cannot
be observed. Each is shown equivalent to the unmutated RTL by eqy with the
mutated register left unmatched, so that the partition reaches the outputs,
and with the abc pdr engine from one zero initial state shared by both
designs. Each setup was checked against a control change that must fail.

.. list-table::
   :header-rows: 1

   * - Job
     - Row
     - Unit under proof
   * - ``make equiv-chest-m11``
     - M11, reset value of ref_prod_valid_q
     - iw_chest_engine
   * - ``make equiv-sync-m16``
     - M16, reset value of the search result valid, under the slot rule
     - the integer offset search and framer result path of iw_sync
   * - ``make equiv-fe-m27``
     - M27, stage-2 choice applied to an invalid or failed first step
     - iw_fe_planner
