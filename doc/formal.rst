Formal proofs
=============

The proofs run under SymbiYosys. Yosys reads the unit RTL through read_slang
with IW_FORMAL and IW_NO_ASSERT defined, so the IW_PROVE lines of the units
and of the harnesses are the properties, and an assumption drives rst_ni low
in the first clock only unless a harness says otherwise. Every harness sits in
formal/<unit>/ beside its .sby file and connects to the unit under proof by
its ports. Where a harness reads a register inside the unit, the tables below
name it.

Running the proofs
------------------

``make formal`` runs every job of the list FORMAL_JOBS through the test
runner, as many at once as the machine has cores (FORMAL_PARALLEL, from
nproc). Each SymbiYosys task stops after 420 s, reading of the RTL included,
and the runner stops a job after FORMAL_LIMIT, 480 s. On an idle host the
longest job takes about a third of its limit. The margin is for a host that
is shared with other builds. A job passes only when SymbiYosys reports PASS.
A failed property, an undecided induction, an error and a time-out all fail
the job. The runner starts the
jobs that took longest in the previous run first and prints the processor
time of each job. ``make ci`` includes ``make formal``. The build folder of
the jobs is build/formal/.

A proof is unbounded where the tables say induction or pdr. A bounded proof
(bmc) shows that no property fails within the stated number of clocks from
reset and says nothing about later clocks.

Cover tasks that show that a harness reaches the outputs it compares
(formal-ddc-whole-cover, formal-chest-jobs-cover, formal-chest-meas-cover and
formal-chest-engine-cover) are not in the list and run on their own.

Isolation of carriers
---------------------

Isolation is shown with a miter. A harness holds two copies of the unit whose
inputs are identical except for those of one carrier, the victim, which each
copy takes from its own free inputs. The properties state that every output
that belongs to another carrier is identical in the two copies. The victim is
a parameter, so each unit has one task per carrier (v0 to v3, or v0 and v1
where a reduced proof has two carriers), and the slot counter and all other
control inputs are shared.

Registers without a reset start at zero in both copies (setundef -zero -init
after memory_map). Otherwise the two copies would start from different data
and differ for reasons that have nothing to do with isolation. The engine
harness is the exception described below.

Several units are proved at a reduced size. Copies of the packages with
narrower words, fewer carriers, shorter symbols or fewer CORDIC iterations are
made by sed and awk rules in the formal.mk of the unit's folder, under
build/formal/small_<unit>/, and every rule fails when its pattern is not
found. The RTL of the unit is read unchanged. A reduced proof keeps the
control structure of the unit, and the text below each job names what the
reduction leaves out.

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
   * - formal-ddc-whole-v<n>
     - iw_ddc
     - valid, data, plan, restart
     - sample_o in the slots of other carriers, carrier always
     - reduced, see below
     - smtbmc bitwuzla, bmc 40
   * - formal-chest-jobs-v<n>
     - iw_chest_jobs
     - data index, window offset, bin shift and phase of the victim's done
       events, shift of its search results
     - queue head of other carriers, head valid and queue maximum always,
       lookups of other carriers
     - reduced tag widths, four queue entries
     - abc pdr, unbounded
   * - formal-chest-meas-v0, v1
     - iw_chest_meas
     - continual-pilot values, window offsets, reference sums
     - done events, measurements and noise variances of other carriers,
       valid bits and search results always
     - reduced, two carriers
     - smtbmc bitwuzla, bmc 24
   * - formal-chest-engine-v0, v1
     - iw_chest_engine
     - job payload, settings, noise variance, lookups, memory words
     - REs, reference sums and pilot table accesses of other carriers, job
       and memory timing always
     - reduced, two carriers, two-tap rows
     - smtbmc bitwuzla, bmc 20

The whole iw_ddc (formal-ddc-whole-v<n>) reads copies of iw_pkg,
iw_ddc_coef_pkg and iw_ddc_pkg with 4-bit input samples, 8-bit first-halfband
words and output samples, a mixer CORDIC of four stages (the first four angles
of its table instead of 18) and a settling time of Latency + 2, 23 clocks,
instead of 133. The slot counter, the run counters, the restart line, the
output register and the structure of the mixers and both halfbands are those
of the design. Outputs are released from clock 25 on (formal-ddc-whole-cover
reaches a valid sample of another carrier there), so the depth of 40 covers
four samples of every carrier. The reduction leaves out faults that need full
word lengths, all 18 CORDIC stages or the full settling time, for example a
run counter that overflows before 133. The shared halfband is proved at full
width by formal-ddc-hb2-v<n>.

The correlator proof reads a copy of iw_pkg in which FftN is 4 and FftLog2 is
2, made by a sed rule in formal/sync/formal.mk, so that the running sums,
the middle and the oldest sample of a window are all in use within the depth.
That harness also replaces iw_ram_1p by a model with the same behaviour and
packed storage, because its helper properties compare the memory words of the
two copies by hierarchical name and Yosys reads no unpacked memory word that
way. All correlator registers reset to zero, so the harness holds rst_ni high
and starts both copies from zero. The helper properties read the pipeline and
window registers of iw_sync_corr by name (count_q, wptr_q, sum_re_q, sum_im_q,
energy_q, run_*_q, frac_*_q, peak_*_q, ram_rdata, s1_q to s11_q and their data
registers). The
jobs also prove the unit's own sample_spacing_p, sum_spacing_p and
run_spacing_p, the spacing of one carrier's samples that the early reads of
the running sums and of the run state rely on.

In the write-side proof of iw_chest only the payload of the victim's bins
differs. Their valid bits, symbol kinds, epochs, first and last flags and
timing are shared by the two copies, so a fault in which the mere timing of
one carrier's symbols disturbs another is outside that proof. The harness
reads info_now inside iw_chest_write for the carrier of the continual-pilot
outputs.

The queue proof (formal-chest-jobs-v<n>) reads a copy of iw_pkg with 2-bit
frames and epochs, 4-bit window offsets and phases and 3-bit bin shifts, and
a copy of iw_chest_pkg with a job queue of four entries instead of eight. The
seven lookup carriers of the unit are driven with one carrier, as the engine
drives them, and the engine pops only a valid head. abc pdr closes the proof
for every depth. The reduction leaves out faults that only show with wider
tag fields, for example a frame comparison that looks at more than the
lowest bit, or with more than four queued jobs. The pointers still wrap and
the queue still fills.

The measurement harness (formal-chest-meas-v<n>) gives iw_chest_meas only
event orders that the write side and the unit's input rules allow. It keeps
the tag of the last start event and the two copies' window offsets of it.

* Restarts of a carrier are at least RestartSpacing clocks apart, and its
  epoch steps by one in the clock of each restart. formal-csr-carrier proves
  both for the carrier control (restart_spacing_p, epoch_steps_p), so the
  harness makes the epochs itself and has no epoch input.
* A start event carries the current epoch of its carrier and one of the
  three symbol kinds, because the write side accepts only bins of the
  current epoch. A restart between the bin and the event, two clocks, is
  left out.
* A done event repeats the tag of the open symbol, the last one started, and
  comes at least MinSymbol clocks after its start. The symbol closes with its
  done event, a new start, or a restart or epoch change of its carrier.
* Continual pilots and R captures come only while a symbol is open, never in
  the clock of a start or a done event, and pilots at least CpSpacing clocks
  apart. No capture follows a pilot in the next clock.
* The input rules that iw_chest_meas asserts: no start and no done event
  while a done event is pending, no reference sum while one is pending, no
  search result while one is waiting, and no capture during a copy to the
  previous pilots. The harness reads these flags from copy a by name
  (done_pending_q, ref_pending_q, rsearch_q, copy_active_q).

The harness masks the valid bits of its inputs by these rules, so the same
rules hold in simulation. At full size MinSymbol is 777, the bins of a symbol,
CpSpacing is 39, the least distance of two continual pilots, and
RestartSpacing is 4,608. The proof reads copies of the packages with two
carriers (tasks v0 and v1), 2-bit frames and epochs, 4-bit window offsets,
phases and samples, 3-bit bin shifts, 12-bit CORDIC and noise words, 14-bit
energies, 8-bit continual-pilot store addresses and a CORDIC of one iteration
instead of 16, and sets MinSymbol to 16, CpSpacing to 9 and RestartSpacing to
32. With one iteration a measurement takes at most about twelve clocks after
its done event leaves the pilot pipeline, so a symbol of 16 clocks still
outlasts the measurement of the one before it, as 777 bins outlast it at full
size. Nine clocks is the spacing that the shared multiplier of the unit needs.
The reduction leaves out faults that need full word lengths, more than two
carriers or the full iteration count.

BMC reaches 24 clocks in the time limit. That covers the start, done event and
finish of a first symbol, the measurement from a reference sum and the path of
a search result. A measurement from a pair of symbols and a noise update are
not reached. The cover task (formal-chest-meas-cover, outside the list)
reaches a measurement of another carrier from a reference sum at clock 8 and
one from a pair of symbols at clock 53. abc pdr was tried for an unbounded
proof and did not close in the time limit (see What is not proved).

Without the minimum symbol length the reduced proof fails at clock 34. A
restart of the carrier whose done event is pending clears the pending flag
while the finish states still run. A start and, one clock later, a done event
of another carrier then finish with the first carrier's pair noise, which
enters the other carrier's noise estimate. With free restarts and epochs, abc
pdr found a second order at clock 75. Four restarts in four clocks bring the
2-bit epoch of the restarted carrier back to the value of its flushed done
event, so the finish states accept it, with the pair flag that a start of the
victim has just set. Both orders need events closer than the system allows. At
full size the done event of the next symbol comes more than 700 clocks after
the start, and restarts are 4,608 clocks apart with 4-bit epochs, against
three finish states.

iw_chest_meas states these margins itself, so that the proof and the
simulations fail when a change of parameters brings either order back.
done_after_measurement_p says that no done event arrives while the
measurement states of an earlier one run, up to the last finish state, which
is the margin of the symbol length. one_restart_in_measurement_p says that
the carrier of a done event restarts at most once from that event to the end
of its finish states, which is the margin of the restart spacing, and one
restart already changes an epoch of any width. Both are also concurrent
assertions (done_after_measurement_a, one_restart_in_measurement_a). At
elaboration the unit checks the same margins against its parameters: a
measurement lasts at most MulSteps + 3 + (FifoDepth + 4) (2 CordicIter + 2)
clocks (283 at full size, 43 with one iteration), which must be shorter than
the 777 bins of a symbol and than the restart spacing of ClocksPerSymbol,
and 2^EpochW must exceed the one restart allowed in a measurement. In the
reduced proof both properties hold to depth 24 with MinSymbol 16 and
RestartSpacing 32. The harness's symbol of 16 clocks is shorter than the
bound of 43, so there the properties themselves, not the elaboration check,
guard the order.

The engine harness (formal-chest-engine-v<n>) holds two copies of
iw_chest_engine. Copy b differs in the data of the victim: the data index,
window offset and bin shift of its jobs, its interpolation set, symbol count
and noise variance, the phases, window offsets and stamps returned by its
lookups, and the symbol and pilot memory words read for it one clock after
their address. Slot validity, epochs, job kinds and carriers are shared, so
both copies serve the same jobs at the same times. The engine serves one job
at a time by design, so a victim's job that delays the next job of another
carrier is outside the proof. The properties state that the pops, reference
starts, symbol memory reads and valid bits are identical, and that the REs,
reference sums, pilot table reads and pilot table writes of other carriers
are identical.

Unlike the other harnesses, the engine registers without a reset start from
free values that differ between the two copies (setundef -zero -init is
applied to the harness only). They stand for the data that earlier jobs of
the victim left behind, so each job in the proof follows any such history.
Registers with a reset, the valid bits of the pipelines among them, start
from reset, so a job that follows the end of a victim's job before its
pipelines have drained is covered only by simulation.

The proof reads copies of the packages with two carriers, 12 active
subcarriers (DC at 6), 4-bit samples, the tag widths of the queue proof,
12-bit CORDIC and noise words, 16-bit reference sums and a CORDIC of one
iteration, so that a data job lasts about 45 clocks. In its copy of
iw_chest_tables_pkg, the awk program formal/chest/engine_tables.awk keeps
only taps g0 and g0 + 1 of every interpolation row, clears the other ten,
and makes the output turn the identity (16,384 and 0 at every index). The
twelve-tap rows and the turn table are checked at full size by the chest
unit tests and ``make test-formal-sva``. The FIR pipeline still
takes 20 clocks from the start of a run to the first RE, and BMC reaches only
20 clocks in the time limit. That depth covers the pop, the checks, the
lookups and the setup of a job, the first pilot table reads of a data job and
the first pilot table writes of a reference job. It does not reach an RE, a
reference sum or the end of a job. formal-chest-engine-cover reaches a pilot
table read and a pilot table write of another carrier at clock 12, in 114 s.
A first run of it under a heavier load stopped at its 420 s limit while Yosys
was still reading the design (61 s of processor time in 404 s). ``make
test-formal-sva`` checks the same miter at full size over whole jobs.

Each engine task took 281 s of its 420 s, 126 s of processor time, with v0
and v1 side by side on a host with a load of about 30 on eight cores. The
reading and preparation of the two copies took about 165 s of that (70 s of
processor time), so a host loaded more heavily than that can still run the
job out of time. With the full tables the same host ran out of time at step
18.

Transform scheduler
-------------------

The scheduler harness drives iw_fft_sched with four carriers in their slots
as the framer does: whole symbols in consecutive slots of their carrier, cut
only by a restart, with epochs that change only with a restart. Two symbols
of one carrier start at least 4.5 FftLen clocks apart, the length of a symbol
with its prefix of an eighth, which is the load of 8/9 of the
specification. Restarts are free, and the tag fields that only ride along
(frame, data index, window offset, bin shift) are driven at zero. A checker
(iw_fft_sched_check, ports only) keeps a shadow of every completed symbol
until its transform starts.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - read_once_p
     - a transform starts only on a buffer holding a completed symbol that
       has not been transformed, so every symbol is transformed at most once
   * - read_in_order_p
     - the symbols of a carrier are transformed in the order they completed
   * - complete_free_p
     - a symbol completes only into a buffer whose previous symbol has been
       transformed, so none is overwritten before its transform
   * - wait_bound_p
     - a completed symbol waits at most 3 FftLen + 1 clocks for its
       transform, which is within one symbol period and so within four
   * - no_drop_p
     - the scheduler drops no symbol

Together, read_once_p, complete_free_p and wait_bound_p give that every
completed symbol is transformed exactly once unless a restart of its carrier
flushes it.

.. list-table::
   :header-rows: 1

   * - Job
     - Size
     - Engine and depth
   * - formal-fft-sched-bmc2
     - transform length 2, four carriers, symbols 9 clocks apart
     - abc bmc3, bmc 32 (three and a half symbol periods, three symbols of
       every carrier)
   * - formal-fft-sched-bmc4
     - transform length 4, four carriers, symbols 18 clocks apart
     - abc bmc3, bmc 28 (one and a half symbol periods)
   * - formal-fft-sched-cover2
     - length 2
     - smtbmc yices, cover 24: every carrier's transform starts

Look-ahead allpass
------------------

.. list-table::
   :header-rows: 1

   * - Job
     - What is proved
     - Size, engine and depth
   * - formal-fe-unfold
     - the unfolded look-ahead section (iw_fe_ap_lookahead) equals the serial
       form of the same quantized recursion from any common state
     - 8 bits, a = 7/8, one loop guard bit, smtbmc yices, unbounded by
       2-induction
   * - formal-fe-exact
     - with widths that do not round, the look-ahead section equals the
       original serial allpass y[n] = a x[n] + x[n-1] - a y[n-1]
     - 20 bits, a = 5/8, one loop guard bit, inputs scaled by 2^12, smtbmc
       bitwuzla, bmc 7 (two clocks, four samples, from reset)
   * - formal-fe-decay
     - from any state, with zero input the output of the serial section
       (iw_fe_ap_serial) is zero from clock 30 on and that of the look-ahead
       section from clock 20 on
     - 8 bits, a = 7/8, three loop guard bits, smtbmc bitwuzla, bmc 32
   * - formal-fe-decay-single
     - from any state, with zero input every register of the stage-2
       single-multiplier section is zero after 32 clocks as a halfband
       section and after 30 clocks as a bandpass section
     - 8 bits, halfband a = 7/8, bandpass a = 5/8, bmc 34
   * - formal-fe-single
     - the stage-2 single-multiplier section equals the serial section of
       the same coefficient clock by clock, as a bandpass section stepping
       every other clock and as a halfband section stepping every clock
     - 8 bits, bmc 9 from reset (bounded, deeper runs did not finish in ten
       minutes)

formal-fe-unfold reads previous_q, difference_q, last_q, feed_q, base_q,
carry_q, fix_q and output_q of the look-ahead section by name, because the
common starting state is stated on them. It also proves that carry_q is set
only with a negative base_q and that fix_q holds the correction bits that
belong to base_q and carry_q. Its serial form writes the feed-forward term v[n]
with the difference x[n] - x[n-2], as the section does, which gives the same
integer as the three products given under Allpass sections in the front end
chapter. With the three products the solver had not finished after five
minutes. The serial form floors each digit of C^2 y[n-2] on its own, as the
front end chapter states, while the section takes a floored digit from the
base and adds a correction bit, so the proof checks that identity too. With
one guard bit both digits of C^2 = 49 below the guard grid are floored, one
of each sign. The decay proof needs three guard bits, the fewest that meet
the decay condition for a = 7/8, because with fewer the floored digit could
hold a loop at -1 (with two guard bits, y = -1 gives P = -4 guard LSB and
stays at -1).
test-fe-sections checks the section against the three-product form at full
width.
formal-fe-exact is bounded because the original recursion grows its word
length by the coefficient's fraction bits every sample, so it stays exact
for a few samples only. formal-fe-decay observes the outputs only. Once the
zero input has passed the pipeline of a section, a zero output leaves all of
its registers zero, so the output bound is also the bound for the state.
The state it starts from may also hold correction bits that do not belong to
the base, which a reset never leaves, so the bound covers that case too. The
bmc task of fe_unfold.sby (formal-fe-unfold-bmc, 24 clocks) runs on its own,
because the unbounded formal-fe-unfold covers it.

Restart, epoch and in-flight count
----------------------------------

formal-csr-carrier proves iw_csr_carrier with all inputs free, unbounded, by
4-induction with smtbmc yices. The harness keeps its own count of clocks since
the last restart, the age of the oldest restart request that has not been
served, and a model of the in-flight count built from the event rules of the
internal streams. Helper properties tie the holdoff counter of the unit to
these counts, which makes the proof close at depth 4. They read holdoff_q,
restart_pending_q, flight_q and gap_set_q of the unit by name.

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

The harness withholds the counted events (data_start, out_admit, out_drop and
fft_drop_data) of a clock in which they would take the model count out of 0
to 255, admit and drop at once, or drop a transform behind eight or more
older symbols in flight, because the model keeps its gap flags by sequence
number and does not clamp them. Helper properties tie the unit's gap marks to
those flags.

APB response
------------

formal-csr-response proves the whole iw_csr with all inputs free, unbounded,
by 4-induction with smtbmc yices. The properties are written in the unit RTL.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - err_with_ready_p
     - pslverr_o is high only with pready_o high
   * - data_with_ready_p
     - prdata_o is zero unless pready_o is high
   * - no_data_on_error_p
     - prdata_o is zero while pslverr_o is high
   * - set_beats_clear_p
     - an interrupt cause of a clock stays set in IRQ_STATUS whatever a W1C
       write of the same clock clears

Output admission and reservation
--------------------------------

The eq harness drives iw_eq_buffer as iw_eq does. A symbol is reserved only
while space_o is high, and an RE is written only while the harness owes REs
to admitted symbols. The harness masks reserve_i and valid_i to that effect.
The RAM data are free. The properties read reserved_q, words_q, half_q,
desc_count_q, desc_rd_q, desc_wr_q, desc_pop, rd_idx_q, out_count_q and
flight_q of the unit by name.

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

Equivalence of surviving mutants
--------------------------------

Six rows of the mutant table survive their tests because the fault cannot
be observed. Each is shown equivalent to the unmutated RTL by eqy. For a
register fault (M11, M16, M27) the mutated register is left unmatched, so
that the partition reaches the outputs, and the abc pdr engine runs from one
zero initial state shared by both designs. For a fault in a constant or in
arithmetic that wraps (M34, M41, M42) every register is matched and the sat
strategy proves each partition, with the RAM wrappers left black boxes on
both sides where the unit has them. Each setup was checked against a control
change that must fail (for M34, a step of one in place of two).
``make formal`` runs equiv-fe-m27, equiv-eq-m34 and equiv-sync-m42. The
other three take several cores for longer than the time limit and run on
their own (see Results). equiv-ddc-m41 has one partition for each of the
second halfband's 8,776 matched signals.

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
   * - ``make equiv-eq-m34``
     - M34, output queue pointer stepped back by two on two bits
     - iw_eq_buffer
   * - ``make equiv-ddc-m41``
     - M41, odd carrier two behind the even one on two bits
     - iw_ddc_hb2
   * - ``make equiv-sync-m42``
     - M42, saturation bound cast to fifteen bits
     - iw_sync_corr

Simulation counterparts
-----------------------

Yosys reads only one-expression assertions, so each property is written a
second time as concurrent SVA, with an implication where the proof form is
a disjunction, and run in Verilator. The harness forms use the IW_CHECK macro
of formal/iw_formal.svh, which stays on when IW_NO_ASSERT turns the unit
assertions off and is empty under IW_FORMAL.

``make test-formal-sva`` builds one testbench (formal/sva/tb_formal_sva.sv)
that holds every harness at the full size of the design (1,024-point
symbols, the real settling time, a 2,048-entry output buffer) with the unit
assertions off, as in the proofs, and drives random inputs for 200,000
clocks. Restarts, epoch changes and plan changes are rare, so that carriers
run long enough for their outputs to be released, and the write side gets
whole symbols of bins in order with gaps, now and then cut short. The run
prints how often each harness saw an output of a carrier other than the
victim. With seed 1 these were 88,952 DDC samples, 147,260 correlator rows,
40,169 symbol memory writes, 18,043 queue heads, 487 measurements, 105,984
engine REs, 28 restarts and 141,924 output beats, and every check held.

The measurement and engine harnesses run there with their full-size
parameters. The measurement harness masks its events by the rules given above,
with MinSymbol 777, CpSpacing 39 and RestartSpacing 4,608. The testbench takes
the epochs of its reference sums and search results from the harness and
starts a symbol once in about 512 clocks so that many symbols reach their
length. The engine harness gets jobs of all carriers and both kinds, with
random memory words, lookups and settings. Its registers without a reset start
at zero in both copies there, so in simulation the history of a job is that of
the earlier jobs of the run.

.. list-table::
   :header-rows: 1

   * - Concurrent form
     - Simulation target
   * - hb2_same_carrier_a, hb2_isolated_a (iw_ddc_hb2_miter)
     - ``make test-formal-sva``
   * - ddc_same_carrier_a, ddc_isolated_a (iw_ddc_miter)
     - ``make test-formal-sva``
   * - corr_same_carrier_a, corr_isolated_a (iw_sync_corr_miter)
     - ``make test-formal-sva``, and sample_spacing_a, sum_spacing_a and
       run_spacing_a of the unit RTL in ``make test-sync-unit`` and the
       other tb_sync targets
   * - start_isolated_a, done_isolated_a, cp_isolated_a, word_isolated_a,
       pilot_isolated_a (iw_chest_write_miter)
     - ``make test-formal-sva``
   * - jobs_valid_same_a, jobs_isolated_a, jobs_lookup_isolated_a
       (iw_chest_jobs_miter)
     - ``make test-formal-sva``
   * - meas_timing_same_a, meas_done_isolated_a, meas_isolated_a,
       meas_noise_isolated_a (iw_chest_meas_miter)
     - ``make test-formal-sva``
   * - engine_timing_same_a, engine_read_isolated_a, engine_write_isolated_a,
       engine_re_isolated_a, engine_sum_isolated_a (iw_chest_engine_miter)
     - ``make test-formal-sva``
   * - restart_spacing_a, restart_served_a, epoch_steps_a, cfg_held_a,
       flight_count_a, gap_set_a (iw_csr_carrier_prove)
     - ``make test-formal-sva``, and restart_spacing_a,
       restart_bumps_epoch_a, epoch_only_on_restart_a and
       cfg_only_on_restart_a of the unit RTL in ``make test-csr``
   * - err_with_ready_a, data_with_ready_a, no_data_on_error_a,
       set_beats_clear_a (iw_csr)
     - ``make test-csr``, ``make test-top-regs``
   * - reserve_conserved_a, reserve_per_symbol_a, desc_no_overflow_a,
       beat_admitted_a, last_on_symbol_end_a, v_in_order_a, symbol_order_a
       (iw_eq_buffer_prove)
     - ``make test-formal-sva``, and reserved_in_range_a,
       out_no_overflow_a, desc_no_overflow_a, reserved_per_symbol_a and
       desc_three_a of the unit RTL in ``make test-eq``
   * - read_once_a, read_in_order_a, complete_free_a, wait_bound_a,
       no_drop_a (iw_fft_sched_check)
     - ``make test-fft-sched-props`` (length 16, 400,000 clocks)
   * - UnfoldMatchesSerial, ExactNoRounding, LookaheadIsExact, SerialDecays,
       LookaheadDecays (dv/fe/tb_fe_sections.sv)
     - ``make test-fe-sections``

The helper properties that only serve an induction, and the IW_PROVE lines
inside the units, have no separate simulation form.

Results
-------

One run of ``make formal`` with eight jobs at once passed all 38 jobs of the
list at that time in 386 s of wall time. The host was shared with other
builds at a load average of about 19 to 30 on its eight cores, so every job
had a fraction of a core and the wall times below are pessimistic. After the
frequency interpolation moved into iw_chest_fir, the two engine jobs left
the list, and the remaining 36 passed in 243 s on a clean clone. The processor time is that of the
job's tools, which is close to the wall time of the job on an idle core.
After the look-ahead loops took guard bits, the five front-end jobs were run
again on their own (``make formal-fe-unfold`` and the others), at a load
average of about 30, and their rows give those runs. On the RTL of the
current landing, with the engine jobs back and the equivalence runs of M34
and M42 added, ``make formal`` passed all 40 jobs of its list in 264 s of
wall time on a clean clone with eight jobs at once. The rows below were not
all measured again in that run.

.. list-table::
   :header-rows: 1

   * - Job
     - Result
     - Wall time (s)
     - Processor time (s)
   * - formal-ddc-hb2-v0 .. v3
     - pass
     - 204 to 207
     - 124 to 125
   * - formal-ddc-whole-v0 .. v3
     - pass
     - 161 to 167
     - 97 to 101
   * - formal-sync-corr-v0 .. v3
     - pass
     - 41 to 56
     - 28 to 41
   * - formal-chest-write-v0 .. v3
     - pass
     - 117 to 128
     - 71 to 80
   * - formal-chest-jobs-v0 .. v3
     - pass (pdr)
     - 57 to 66
     - 33 to 38
   * - formal-chest-meas-v0, v1
     - pass
     - 53
     - 31 to 32
   * - formal-chest-engine-v0, v1
     - pass before iw_chest_fir, time-out on the current RTL (outside the
       list)
     - 62 to 66
     - 38 to 40
   * - formal-fft-sched-bmc2
     - pass
     - 71
     - 43
   * - formal-fft-sched-bmc4
     - pass
     - 21
     - 12
   * - formal-fft-sched-cover2
     - reached
     - 10
     - 5
   * - formal-fe-unfold
     - pass (induction)
     - 57
     - 34
   * - formal-fe-exact
     - pass
     - 48
     - 14
   * - formal-fe-decay
     - pass
     - 18
     - 5
   * - formal-fe-decay-single
     - pass
     - 10
     - 3
   * - formal-fe-single
     - pass
     - 73
     - 26
   * - formal-csr-carrier
     - pass (induction)
     - 3
     - 2
   * - formal-csr-response
     - pass (induction)
     - 7
     - 3
   * - formal-eq-buffer-prove
     - pass (induction)
     - 2
     - 1
   * - formal-eq-buffer-prove_full
     - pass (induction)
     - 8
     - 5
   * - formal-eq-buffer-order
     - pass
     - 42
     - 24
   * - formal-eq-buffer-cover
     - reached
     - 4
     - 2
   * - equiv-fe-m27
     - pass
     - 76
     - 45

The processor times add up to about 1,820 s, and the longest job took 125 s of
processor time. On eight idle cores ``make formal`` therefore takes about four
minutes. After the running sums and the run state of the correlator were
read a stage early, formal-sync-corr-v0 to v3 ran again, two at a time beside
two synthesis runs at a load average of about 13, and passed in 63 to 78 s
of wall time and 34 to 39 s of processor time. After the fractional offset was
taken from the filtered correlation at the peak, they passed again in 35 to
46 s of wall time, one at a time at a load average of about 14. An earlier run with limits of 300 s and 420 s stopped the four
halfband jobs at step 82 to 87 of 96 under a load average of 50 to 64, which
is why the limits are 420 s and 480 s. At eight queue entries the pdr jobs of
the queue took 277 to 340 s of wall time beside four to six other proofs at a
load average of about 30, and v0 was stopped at 420 s. At four entries v0 took
211 s under the same conditions. The time of pdr varies more from run to run
than that of BMC, so these jobs have the smallest margin.

equiv-chest-m11 and equiv-sync-m16 are in FORMAL_JOBS but not in the list of
``make formal`` (FORMAL_OUTSIDE_CI in the top Makefile). Each runs eqy with
four solvers at once. In a run of all jobs at a load average of 50 to 64 they
were stopped at 420 s with 264 of 611 and 390 of 1,472 partitions done, so
they need several cores for well over the limit. They run on their own with
``make equiv-chest-m11`` and ``make equiv-sync-m16``, under the limits of
their own rules (1,500 s and 2,400 s). In the last runs, each on its own
beside other builds at a load average of 22 to 29, ``make equiv-chest-m11``
passed with 684 of 684 partitions proved in 327 s, and ``make equiv-sync-m16``
passed with 1,476 of 1,476 partitions proved in 696 s. After the framer gained
the flag of placed_period_no_step_a, ``make equiv-sync-m16`` passed again with
1,476 of 1,476 partitions proved in 1,379 s, beside two synthesis runs at a
load average of about 33.

What is not proved
------------------

* The write side, the shared halfband, the correlator and the scheduler are
  proved to a bound only. The chest write depth does not reach the end of a
  symbol (777 bins), so the done event and the slot wrap after five symbols
  are not covered.
* One attempt each was made for an unbounded form with abc pdr, stopped by
  the 420 s limit of a job on a host shared with other builds (load average
  about 25 to 33 on eight cores). The write side (formal-chest-write-v1)
  proved one of its five properties and had not closed the others. The
  shared halfband (formal-ddc-hb2-v1) spent most of the time preparing its
  model and returned no result. The scheduler at transform length 2 and the
  correlator at 4-point symbols with its helper properties did not converge.
  No strengthening invariants were written for these attempts.
* The correlator was also tried earlier with its helper properties at 4-point
  and 2-point symbols (yices, 3-induction). The induction step failed or ran
  out of time, and BMC past about 22 clocks grows too slow for the time
  limit.
* The scheduler was tried earlier at transform length 4 with abc pdr, which
  had not converged after three minutes. BMC at length 8 to 64 clocks took
  about 11 minutes with yices and more than five with abc, and at length 4 to
  40 clocks more than five minutes, so the CI jobs use lengths 2 and 4 to
  the depths above. They do not reach a second symbol at length 4.
* The whole iw_ddc, iw_chest_meas and iw_chest_engine are proved to a bound
  and at a reduced size only, with the reductions and depths given under
  Isolation of carriers. At full size the whole iw_ddc had stalled at clock
  39 of abc bmc3 with 1,500 s allowed. The queue proof is unbounded but at
  reduced tag widths and queue depth.
* The measurement proof was tried unbounded with abc pdr. Before the symbol
  length, restart spacing and epoch rules were added it found the two orders
  described under Isolation of carriers, and with them it did not close within
  1,800 s on the shared host. Measurements from pairs of symbols and noise
  updates are therefore checked only in simulation.
* The engine proof does not reach an RE, a reference sum or the end of a
  job, and a job that follows a victim's job before the pipelines have
  drained is left to simulation. A fault in which a victim's job delays
  another carrier's job is outside the proof, because the engine serves one
  job at a time.
* The framer, derotator, integer offset search and loops of iw_sync have no
  proof. The framer's placed_period_no_step_p and s_pass_keeps_count_p are
  written for a proof, but no harness reads the framer, so the properties run
  only as placed_period_no_step_a and s_pass_keeps_count_a in simulation.
* Delivery of data values through the output buffer is not proved, because
  the proof leaves the RAM data free. Progress of the output is not proved,
  because tready is free.
* hb2 takes the taps of the clock in which rst_ni is low under the carrier
  label of the clock before, so the first outputs after reset carry another
  carrier's samples. The harnesses keep the victim's inputs identical while
  rst_ni is low. iw_ddc hides these outputs, because valid stays low until a
  carrier has run for its settling time.
