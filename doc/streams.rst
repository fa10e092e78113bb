Internal streams
================

The units pass fixed-rate streams with valid bits. The only back-pressure in
the block is the AXI4-Stream output. The types are the packed structs of
iw_pkg, and this page fixes their timing, scaling and the rules that more than
one unit relies on.

Scaling
-------

Amplitudes are given for a carrier whose complex baseband signal is s, in ADC
LSB, so that its part of the IF stream is Re{s e^(j 2 pi f_c t)}.

.. list-table::
   :header-rows: 1

   * - Point
     - Format
     - Scale
   * - Stage-2 output (iw_fe to iw_ddc)
     - real, 16 bit
     - 8 x the ADC value at unity passband gain
   * - Multiplexed stream (iw_ddc to iw_sync)
     - complex, 16 + 16 bit
     - 8 s
   * - Framed stream (iw_sync to iw_fft)
     - complex, 16 + 16 bit
     - 8 s, derotated
   * - Bins (iw_fft to iw_chest and iw_sync)
     - complex, 16 + 16 bit
     - transform scaled by 2^-5 in total, so a unit-power subcarrier value
       X of a carrier with RMS amplitude a appears as about 9.24 a X
   * - Channel estimate h (iw_chest to iw_eq)
     - complex, 16 + 16 bit
     - the bin value that a transmitted value of 1 would give
   * - Noise variance
     - unsigned, 32 bit
     - mean of the squared magnitude of the bin noise, in bin LSB squared
   * - Equalized output
     - complex, 12 + 12 bit
     - 1.0 = 512, saturated

Every arithmetic right shift in the datapath rounds as its unit's page states,
and every narrowing saturates.

Multiplexed stream
------------------

iw_ddc delivers mux_sample_t, one complex sample per clock. A free-running
two-bit slot counter, cleared by reset, gives the slot, and the sample in slot
c always belongs to carrier c. valid is low in the slot of a carrier that is
disabled, has no stage plan or has restarted less than the DDC's settling time
ago.

Framed stream
-------------

iw_sync delivers sym_sample_t. Each carrier's samples stay in that carrier's
slots. A symbol is the 1,024 samples of its FFT window, which starts 16
samples before the end of the cyclic prefix. tag.first is set on the first
sample and tag.last on the 1,024th. The other tag fields are constant over the
symbol. Every symbol of a carrier in acquire or track is delivered: S, R and
data. A restart may end a symbol early, and such a partial symbol is discarded
by iw_fft.

The window delay tau of a symbol is the start of its FFT window minus the
start of the useful part of the received symbol, in samples. A window placed
16 samples early in the prefix has tau = -16, and a window that starts one
sample later turns bin k by k/1,024 of a turn.

tag.win_offset follows the changes of tau that the framer knows of, in
samples with 8 fraction bits, modulo 256 samples. A window step that moves
the window s samples later adds s to it (a slip is a step of one sample, and
larger steps occur only after a new detection, before its first data symbol
and when R corrects its timing), and
between steps it follows the timing loop's estimate of the sampling drift. A correction of the timing
estimate from R does not enter it, because such a correction changes the
estimate and not the window. Only differences between two symbols of one
carrier are used.

tag.uncorrected marks the windows that were placed from a detection alone. It
is set on every symbol of a carrier whose period starts after the window of
the first R that follows a detection has started and before iw_sync has
entered that R's from_ref measurement. The period that starts first after the
measurement has been entered carries the step that removes the error, and it
and every later symbol have the bit clear until the next detection. When the
first R's measurement is never entered, the bit stays set until a later R's
measurement is. D0 of the first frame always has it set, because R's
measurement cannot arrive before D0's period starts.

Bins
----

iw_fft delivers bin_t. A symbol leaves as 777 consecutive clocks, v = -4 to
772, carrying the transform bin (v - 384 + q) mod 1,024, where q is the
carrier's bin shift latched at the first read of that symbol and carried in
tag.bin_shift. tag.first is set at v = -4 and tag.last at v = 772. Symbols
leave in the order of the scheduler and are separated by at least 247 clocks.
The same stream goes to iw_chest and to iw_sync.

Bin shift
---------

iw_sync drives one bin shift per carrier. iw_fft latches the value of a
carrier at the first read of each of its symbols, so a change takes effect
from the next symbol whose read starts after it.

Integer offset result
---------------------

iw_sync pulses rsearch_t once per R symbol, after R's last bin, with the
frame, the epoch, pass and the relative shift q'. In acquire, pass means that
the best candidate beat the runner-up by the margin; q' is then added to the
carrier's bin shift. In track, pass means that the candidate 0 won with the
margin, and q' is zero. On a failed check in track the bin shift is kept.

Measurements
------------

iw_chest pulses track_meas_t (from_ref low) for a data symbol whose
previous stored symbol is valid and whose continual pilots pass the coherence
test of the channel estimator chapter (Measurements), with the
common phase increment from the previous stored symbol of the carrier, with
the rotations of the window-offset difference and of the bin shift removed,
and delay, the change of tau since that symbol minus the difference of the
two symbols' win_offset. This is the residual that the framer's estimate did
not predict, in samples with 8 fraction bits. After every R that passed, it
pulses one measurement with from_ref high, whose delay is the absolute tau of
R's window from the phase slope of R times the conjugate Zadoff-Chu values
(-16.0 for a window placed as intended on a single-ray channel), and whose
phase_inc is zero. Phases are in units of 2^-16 turn.

Resource elements
-----------------

iw_chest delivers re_t. A data symbol leaves as 768 REs in increasing v
without v = 384, at most one per clock, with tag.first on the first and
tag.last on the last. Every RE carries the received value y, the channel
estimate h, the pilot flag, the carrier's noise variance and the stale bit,
which is set on every RE of a symbol whose estimate is stale as the interface
chapter defines it. REs of two symbols never interleave.

Configuration, restart and epochs
---------------------------------

iw_csr drives the applied configuration of each carrier, a one-clock restart
pulse per carrier and the carrier's epoch. In the clock in which restart is
high, the configuration and the epoch already hold their new values. A unit
that sees restart of carrier c clears that carrier's state, and every item it
creates afterwards carries the new epoch. An item whose epoch differs from
the carrier's current epoch is discarded where it arrives, except a symbol
already admitted at the output, which is delivered whole.

A carrier is restarted by its apply bit, and by iw_sync through restart_req
after a loss of lock or a failed integer offset search in acquire. Two
restarts of one carrier are at least 4,608 clocks apart; a request that comes
sooner waits. With a four-bit epoch, an epoch value therefore returns only
after 73,728 clocks, which is longer than any item stays in the pipeline.

Events
------

Events are one-clock pulses per carrier, collected by iw_csr into counters
and interrupts.

.. list-table::
   :header-rows: 1

   * - Event
     - Source
     - Meaning
   * - frame_detected
     - iw_sync
     - an S was detected in search, or confirmed in track
   * - rsearch_fail
     - iw_sync
     - an integer offset check failed
   * - lock_loss
     - iw_sync
     - fail_limit (0 acts as 1) failed checks in track since the last passed
       R check
   * - slip
     - iw_sync
     - the framer applied a sample slip
   * - data_start
     - iw_sync
     - the first sample of a data symbol left the framer
   * - restart_req
     - iw_sync
     - the carrier must restart
   * - fft_drop
     - iw_fft
     - a completed symbol found both buffers busy and was dropped
   * - fft_drop_data
     - iw_fft
     - with fft_drop, when the dropped symbol was a data symbol
   * - out_admit
     - iw_eq
     - a data symbol of the current epoch was admitted to the output buffer
   * - out_drop
     - iw_eq
     - a data symbol of the current epoch was refused for lack of space
   * - delivered
     - iw_eq
     - the last RE of a symbol left on the AXI4-Stream port

iw_csr keeps a count of the data symbols of each carrier that are in flight:
data_start adds one, and out_admit, out_drop and fft_drop_data each take
one. A restart adds that count to the carrier's discard counter and
clears it. When the count added is not zero, and on every fft_drop_data, iw_csr
pulses gap_set for the carrier, and iw_eq sets the gap flag on the next
symbol of that carrier that it admits. Symbols admitted before the drop or
the restart precede the missing ones, so they leave without the flag even
when they are delivered after it.
