Interface
=========

Iwaki-OFDM has one clock, one reset, the ADC sample input, an APB4 register
port, an AXI4-Stream master for the equalized resource elements and one
interrupt. Everything is synchronous to clk_i. Widths are given in bits.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - clk_i
     - in
     - 1
     - 76.8 MHz clock
   * - rst_ni
     - in
     - 1
     - asynchronous reset, active low; released internally through a
       two-stage synchronizer
   * - adc_data_i
     - in
     - 4 x 12
     - four ADC samples per clock, two's complement; lane 0
       (adc_data_i[11:0]) is the oldest sample of the clock
   * - paddr_i
     - in
     - 12
     - APB byte address; bits [1:0] are ignored
   * - psel_i, penable_i, pwrite_i
     - in
     - 1 each
     - APB4 control
   * - pwdata_i
     - in
     - 32
     - APB write data
   * - pstrb_i
     - in
     - 4
     - APB byte strobes
   * - pprot_i
     - in
     - 3
     - APB protection; ignored
   * - prdata_o
     - out
     - 32
     - APB read data, from a register, zero outside the access phase of a
       read
   * - pready_o
     - out
     - 1
     - APB ready, from a register, low during the internal reset and the
       clock after it
   * - pslverr_o
     - out
     - 1
     - APB error response, from a register, low outside the access phase
   * - m_axis_tvalid_o
     - out
     - 1
     - AXI4-Stream valid
   * - m_axis_tready_i
     - in
     - 1
     - AXI4-Stream ready
   * - m_axis_tdata_o
     - out
     - 32
     - equalized resource element (see below)
   * - m_axis_tuser_o
     - out
     - 30
     - tags of the resource element (see below)
   * - m_axis_tlast_o
     - out
     - 1
     - last resource element of a symbol
   * - irq_o
     - out
     - 1
     - interrupt, level, active high

ADC input
---------

The ADC has no flow control. A sample is taken from every lane on every rising
edge of clk_i once the internal reset has been released. Samples presented
while the internal reset is asserted are ignored.

Output stream
-------------

Every data symbol of every carrier in lock is delivered as 768 transfers, one
per active subcarrier in increasing v, pilots included and marked. m_axis_tlast_o
is set on the 768th. Symbols of one carrier leave in transmission order.
Symbols of different carriers never interleave inside a symbol. Stalls with
m_axis_tready_i low for at most 256 clocks in any 1,024 consecutive clocks
refuse no symbol.

.. list-table:: m_axis_tdata_o
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - [11:0]
     - i
     - in-phase part of the equalized value, two's complement, 1.0 = 512
   * - [23:12]
     - q
     - quadrature part, same format
   * - [31:24]
     - reliability
     - unsigned, monotonic in the estimated SNR of the subcarrier (see the
       equalizer)

.. list-table:: m_axis_tuser_o
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - [1:0]
     - carrier
     - carrier number 0 .. 3
   * - [9:2]
     - frame
     - frame counter of the carrier, modulo 256, 0 for the first frame after
       acquisition
   * - [17:10]
     - data_index
     - data symbol index m within the frame
   * - [27:18]
     - v
     - subcarrier index, 0 .. 768 without 384
   * - [28]
     - pilot
     - set on scattered and continual pilots
   * - [29]
     - gap
     - set on every transfer of the first symbol of the carrier admitted to
       the output buffer after one or more of its data symbols that precede
       it were dropped or discarded (see Counters), and on every transfer of
       a symbol whose channel estimate is stale (see below); symbols older
       than the missing ones leave without it unless their own estimate is
       stale

The channel estimate of data symbol D_m of a frame is interpolated in time,
for each pilot phase r = 0 .. 3, from the pilot of symbol m_e, the latest
symbol not after D_m with m_e mod 4 = r, and, when m_e < m and
m_e + 4 <= N_D - 1, also from the pilot of symbol m_e + 4. A pilot symbol
with m_e < 0 is the frame's R. The estimate is stale when, for some pilot
phase, one of these pilot symbols, or a symbol of the same frame that lies
between it and D_m in the order R, D_0, ..., D_(N_D - 1), was dropped at the
transform (fft_drop). A stale estimate sets the gap bit on its own symbol
only. It does not change the counters, and it does not pass the flag on to
the next symbol. A failed integer offset check drops no symbol, so the data
symbols that follow it are not stale. For example, with N_D = 12 a dropped
D_5 makes the estimates of D_2, D_3, D_4, D_6, D_7 and D_8 stale, and a
dropped R those of D_0, D_1 and D_2.

The master follows the AXI4-Stream rules: once m_axis_tvalid_o is asserted,
tdata, tuser and tlast hold until the transfer completes. m_axis_tvalid_o is low
while the internal reset is asserted.

Reset
-----

rst_ni resets the whole block. Its release is synchronized, so the internal
reset ends on the second rising edge of clk_i after rst_ni rises. While the
internal reset is asserted, pready_o and m_axis_tvalid_o are low, the ADC
input is ignored and irq_o is low. A symbol under way when rst_ni falls is
abandoned without tlast, and the next transfer starts a symbol at v = 0.

pready_o rises at the first rising edge after the internal reset ends, which
is the third rising edge after rst_ni rises, so it stays low for one clock
after the internal reset. An APB transfer that is under way when rst_ni falls,
or that starts while pready_o is low, is held in its access phase and
completes in the first clock with pready_o high. Its read word and error
response are sampled at the edge that sets pready_o, and a write acts on the
registers after the reset. The transfer is never lost, provided that rst_ni
does not fall inside the setup and hold window of the edge at which it
completes, where the asynchronous clear of pready_o and prdata_o races the
master's sampling of them.

Because pready_o rises one clock after the internal reset ends, an access
phase in the first clock after the internal reset ends takes exactly one wait
state. A transfer whose setup phase ends at the first rising edge after rst_ni
rises takes two wait states and completes at the fourth.

There is no other reset domain. A carrier restart (enable, disable, retune,
loss of lock) is a logical flush of one carrier, described under the
registers and the units.

Carrier sample timing
---------------------

Clock k is the k-th rising edge of clk_i at which the internal reset is
released, counted from k = 0, which is the third rising edge after rst_ni
rises. The ADC sample taken from lane l in clock k has the ADC index
n = 4 k + l, and x[n] is its value. Samples before x[0] count as zero.

The front end and the DDC decimate every carrier by 16 to a complex stream
at 19.2 Msps. Sample j of carrier c is the DDC output in clock 4 j + c (the
carrier's slot), and it is the output of the carrier's filter chain at ADC
index

.. code-block:: text

   N_c(j) = 16 j + 4 c - 248

so it depends on x[n] for n <= N_c(j) only. In the terms of the front-end
and DDC chapters, stage-1 output U[m] is taken at ADC index 2 m and stage-2
output z[r] at 4 r. z[r] enters the DDC in clock r + 27, and the HB2 output
of that DDC input clock leaves in slot c 35 clocks later. Here j counts the
carrier's slots from reset, valid or not. The sample indices of the
synchronization chapter count the valid samples of a carrier from its
restart instead.

.. list-table::
   :header-rows: 1

   * - Carrier c
     - Clock of sample j
     - ADC index N_c(j)
     - Decimation phase N_c(j) mod 16
   * - 0
     - 4 j
     - 16 j - 248
     - 8
   * - 1
     - 4 j + 1
     - 16 j - 244
     - 12
   * - 2
     - 4 j + 2
     - 16 j - 240
     - 0
   * - 3
     - 4 j + 3
     - 16 j - 236
     - 4

The decimation phase is set by reset alone. Every stage plan has the same
latency, and the sign sequences of the bandpass stages and the DDC slot
counter count clocks from reset, so the phase depends neither on the plan
nor on the center frequency, nor on when the carrier was applied,
restarted or retuned. A restart (an apply, or a restart request of the
synchronizer) changes which samples are valid and restarts the NCO, and
nothing else of the timing.

After a restart of carrier c in clock t (the clock of its restart pulse,
see Configuration and restart) that leaves it enabled with a plan, sample j
is valid when t + 650 <= 4 j + c <= t2, where t2 is the clock of the next
restart of the carrier. The first valid sample therefore leaves the DDC 650
to 653 clocks after the restart. Stage 2 of the front end starts again from
zero state with the stage-1 samples U[m], m >= 2 (t - 10). The NCO phase
register restarts from zero and holds nco_word (n - t - 4) mod 2^32 in every
clock n >= t + 4, in which it turns the DDC input of that clock, z[n - 27],
as the DDC chapter describes. nco_word is the carrier's NCO_WORD register.

Delay
~~~~~

The DDC halfbands have linear phase and delay the stream by exactly 196 ADC
samples (7 HB1 input samples and 21 HB2 input samples). The allpass stages
of the front end do not have linear phase. Their group delay at a carrier
frequency f is

.. code-block:: text

   tau(f) = tau1(f) + 2 tau2(g)      ADC samples

where tau1 is the group delay of the plan's stage-1 filter in its input
samples at f, tau2 that of its stage-2 filter in its input samples at the
stage-2 input frequency g of the planner (f, f - F1/8 or F1/2 - f), both
computed from the coefficients C / 2^14 of the front-end chapter without
quantizers. For a bandpass stage it is the group delay of the translated
fourth-band filter, because its mixing sequence adds none. Its mean over the occupied band f_c +/- 7.2 MHz is tau_mean,
and the total delay of the chain is D = 196 + tau_mean. Sample j of carrier
c therefore carries the carrier's complex envelope at ADC index
N_c(j) - D, to within the spread of tau over the band.

A double-precision receiver places its samples, and so its windows, where
the design does when it forms sample j at ADC index N_c(j) with the
chain's own response in double precision: the allpass stages of the plan,
the NCO phase above and the two halfbands. A receiver with a flat,
linear-phase front end of its own delay d instead forms sample j at ADC
instant N_c(j) - D + d, so that the sample holds the envelope at
N_c(j) - D. The instant generally lies between ADC samples, and such a
receiver differs from the design by the spread of tau. The table gives tau for the center frequencies of the
top-level cases, in ADC samples, as printed by ``make test-top-phase``.

.. list-table::
   :header-rows: 1

   * - Center (MHz)
     - Plan
     - tau(f_c)
     - tau_mean
     - tau over the band
     - D
   * - 15.0
     - LP, LP
     - 9.75
     - 9.94
     - 8.79 to 11.87
     - 205.94
   * - 20.0
     - LP, LP
     - 11.04
     - 11.39
     - 9.37 to 14.91
     - 207.39
   * - 30.0
     - LP, BP
     - 19.58
     - 21.48
     - 17.24 to 35.61
     - 217.48
   * - 38.4
     - LP, BP
     - 17.28
     - 17.92
     - 17.24 to 19.85
     - 213.92
   * - 50.0
     - LP, HP
     - 16.37
     - 17.72
     - 14.31 to 27.74
     - 213.72
   * - 60.0
     - LP, HP
     - 14.42
     - 14.96
     - 14.30 to 17.13
     - 210.96
   * - 64.0
     - BP, LP
     - 17.93
     - 18.99
     - 16.37 to 26.60
     - 214.99
   * - 76.8
     - BP, BP
     - 20.11
     - 20.79
     - 20.11 to 22.27
     - 216.79
   * - 80.0
     - BP, BP
     - 20.49
     - 21.29
     - 20.11 to 25.35
     - 217.29
   * - 90.0
     - BP, HP
     - 17.73
     - 18.72
     - 16.37 to 25.64
     - 214.72
   * - 100.0
     - BP, HP
     - 16.78
     - 17.45
     - 16.37 to 21.09
     - 213.45
   * - 103.0
     - HP, HP
     - 16.02
     - 17.20
     - 14.30 to 25.75
     - 213.20
   * - 110.0
     - HP, BP
     - 18.65
     - 19.64
     - 17.24 to 26.52
     - 215.64
   * - 120.0
     - HP, BP
     - 17.78
     - 18.69
     - 17.24 to 23.83
     - 214.69
   * - 130.0
     - HP, LP
     - 12.53
     - 13.16
     - 10.04 to 19.15
     - 209.16
   * - 140.0
     - HP, LP
     - 9.50
     - 9.66
     - 8.69 to 11.32
     - 205.66

Registers
---------

In every register, bits outside the listed fields are not stored and read as
zero, except where a signed status value is sign-extended. The registers are
32 bits wide on the APB4 port. Byte strobes apply to every writable bit, and a
bit in a byte whose strobe is low is left unchanged (for W1C and W1P bits it
counts as a zero). pprot_i is ignored.

pslverr_o is asserted, and the transfer has no effect, for an address that is
not in the tables below and for a write to a register of access RO. Reads of
W1P registers are allowed and return the values given for them.

.. list-table:: Access types
   :header-rows: 1

   * - Access
     - Read
     - Write
   * - RW
     - the value written
     - stores the value
   * - RO
     - status or count
     - refused with pslverr_o
   * - W1C
     - pending bits
     - a one clears the bit, a zero leaves it
   * - W1P
     - status bits as given
     - a one requests the action, a zero has no effect

APB timing
~~~~~~~~~~

prdata_o, pslverr_o and pready_o are register outputs. They change only on the
rising edge of clk_i, and when the internal reset is asserted, and no input
has a combinational path to them. Outside the reset (see Reset) pready_o is
high, so every transfer takes one setup clock and one access clock, and
transfers may follow each other back to back with psel_i held high.

The read word and the error response are sampled at the rising edge that ends
the setup phase, or a wait state, and are shown in the next clock. A read
returns the register as it was in the clock before that edge. An update made
at that edge or later, such as a counted event or a new status input, shows in
the next read. Writes, clears included, take effect at the edge at which the
transfer completes. Every transfer begins with a setup phase, so a read that
follows a write back to back returns the written value.

.. list-table:: Response in each clock of a transfer
   :header-rows: 1

   * - Clock
     - pready_o
     - prdata_o
     - pslverr_o
   * - idle, setup phase
     - high, except in the internal reset and the clock after it (see Reset)
     - zero
     - low
   * - access phase, the transfer completes at its end
     - high
     - the read word of a read without error, zero otherwise
     - the error response
   * - wait state (internal reset and the clock after it)
     - low
     - zero
     - low

No register has a side effect on read, and no register is cleared by a read.
A clear, by a one written to a W1C bit of IRQ_STATUS or to a bit of CNT_CLEAR,
takes effect at the edge at which its write completes. Events sampled up to
and including the edge that ends its setup phase are cleared. An event
sampled at the edge of the clear is kept (see Simultaneous requests), so no
event is lost in the clear.

Register map
~~~~~~~~~~~~

Global registers are placed from address 0x000. The registers of carrier c
are placed at 0x100 + 0x100 c plus the offset in the second table, so carrier
0 starts at 0x100 and carrier 3 at 0x400. Signed status values are
sign-extended to 32 bits.

.. list-table:: Global registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x49570100
     - part code 0x4957 in [31:16], major version in [15:8], minor version in
       [7:0]
   * - 0x004
     - JOB_QUEUE_MAX
     - RO
     - 0
     - [7:0] high-water mark of the channel estimation job queue since reset
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - pending interrupt causes
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - interrupt enable mask
   * - 0x018
     - IRQ_PENDING
     - RO
     - 0
     - IRQ_STATUS and IRQ_ENABLE

.. list-table:: Carrier registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00
     - CTRL
     - RW
     - 0
     - [0] ENABLE, shadow
   * - 0x04
     - CENTER_FREQ
     - RW
     - 0
     - [31:0] center frequency word of the front end, shadow
   * - 0x08
     - N_DATA
     - RW
     - 0x00000004
     - [7:0] N_D, data symbols per frame, shadow
   * - 0x0C
     - DETECT
     - RW
     - 0x00034000
     - [15:0] THRESHOLD, detection threshold of the synchronizer, and [19:16]
       FAIL_LIMIT, failed checks in track since the last passed R check that
       end tracking (0 acts as 1), shadow
   * - 0x10
     - LOOP
     - RW
     - 0x00006262
     - tracking loop gain shifts, shadow: [3:0] FREQ_KP_SHIFT, [7:4]
       FREQ_KI_SHIFT, [11:8] TIME_KP_SHIFT, [15:12] TIME_KI_SHIFT
   * - 0x14
     - INTERP
     - RW
     - 0
     - [1:0] SET, frequency interpolation coefficient set, shadow: 0
       linear, 1 for echoes up to 24 samples after the first path, 2 up to
       48 and 3 up to 112 (channel estimator chapter)
   * - 0x18
     - APPLY
     - W1P
     - 0
     - [0] a one applies the shadow configuration, and the bit reads as one
       while the apply waits for the restart hold-off
   * - 0x1C
     - STATUS
     - RO
     - 0
     - carrier status, see below
   * - 0x20
     - FRAC_OFFSET
     - RO
     - 0
     - fractional frequency offset of the synchronizer, 16 bits, signed,
       from the detection that started acquire (S checks in track leave it)
   * - 0x24
     - INT_OFFSET
     - RO
     - 0
     - integer frequency offset (bin shift), 5 bits, signed
   * - 0x28
     - FREQ_LOOP
     - RO
     - 0
     - frequency loop value, 32 bits, signed
   * - 0x2C
     - TIME_LOOP
     - RO
     - 0
     - timing loop value, 16 bits, signed
   * - 0x30
     - NOISE_VAR
     - RO
     - 0
     - noise variance in bin LSB squared
   * - 0x34
     - NCO_WORD
     - RO
     - 0
     - residual frequency word of the stage plan
   * - 0x38
     - IN_FLIGHT
     - RO
     - 0
     - [7:0] data symbols in flight (see Counters)
   * - 0x40
     - CNT_FRAMES
     - RO
     - 0
     - frames detected (frame_detected events)
   * - 0x44
     - CNT_DELIVERED
     - RO
     - 0
     - data symbols delivered on the output stream
   * - 0x48
     - CNT_OUT_DROP
     - RO
     - 0
     - data symbols refused at the output for lack of space
   * - 0x4C
     - CNT_FFT_DROP
     - RO
     - 0
     - symbols of any kind dropped at the FFT
   * - 0x50
     - CNT_DISCARD
     - RO
     - 0
     - data symbols discarded by a restart
   * - 0x54
     - CNT_SLIP
     - RO
     - 0
     - sample slips
   * - 0x58
     - CNT_LOCK_LOSS
     - RO
     - 0
     - losses of lock
   * - 0x5C
     - CNT_RSEARCH_FAIL
     - RO
     - 0
     - failed integer offset checks
   * - 0x60
     - CNT_CLEAR
     - W1P
     - 0
     - a one in bit k clears the counter at offset 0x40 + 4 k, reads as zero

.. list-table:: STATUS fields
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - [1:0]
     - STATE
     - synchronizer state: 0 off, 1 search, 2 acquire, 3 track
   * - [2]
     - PLAN_OK
     - the front end has a stage plan for the applied center frequency
   * - [3]
     - PLAN_ERROR
     - no stage plan exists for the applied center frequency of an enabled
       carrier; low while the carrier is disabled
   * - [4]
     - ND_ERROR
     - the last apply was refused because of N_D, cleared by the next apply
       that is carried out
   * - [5]
     - ENABLED
     - the applied enable
   * - [6]
     - RESTART_PENDING
     - a restart request of the synchronizer waits for the hold-off
   * - [9:8]
     - STAGE1
     - stage-1 filter of the plan: 0 lowpass, 1 bandpass, 2 highpass
   * - [11:10]
     - STAGE2
     - stage-2 filter of the plan, same coding
   * - [12]
     - INVERT
     - the plan has an odd number of spectral inversions
   * - [19:16]
     - EPOCH
     - the carrier's current epoch

After a restart in clock R (the clock of its restart_o pulse), EPOCH and
ENABLED are new from R. PLAN_OK, PLAN_ERROR, STAGE1, STAGE2 and INVERT show
the old plan in R, read as zero in R + 1 to R + 3 and show the new plan from
R + 4. STATE shows the state before the restart in R and R + 1 and reads 0
(off) from R + 2. A carrier that is enabled and has a plan then reads 1
(search) from R + 5.

The reset values of DETECT and LOOP are defaults only, and software is
expected to program every shadow register of a carrier before its first
apply.

Configuration and restart
~~~~~~~~~~~~~~~~~~~~~~~~~

Writes to CTRL, CENTER_FREQ, N_DATA, DETECT, LOOP and INTERP change only the
shadow copy of the carrier. The applied configuration (cfg_o) of every carrier
resets to the reset values of its shadow registers, with the carrier
disabled.

A one written to APPLY requests an apply for that carrier. The apply is
carried out at the end of the first clock in which the carrier's restart
hold-off has expired, which is the clock of the write itself when the
carrier's last restart was 4,607 or more clocks before it, or when the carrier
has not restarted since reset, so restart_o is then asserted in the clock
after the write completes. N_D of the shadow copy is checked as the apply is
carried out. If it is a multiple of 4 from 4 to 252, the whole shadow copy
becomes the applied configuration and the carrier restarts. Otherwise the
apply is refused: the applied configuration is kept, no restart happens,
ND_ERROR is set and the CFG_ERR interrupt cause of the carrier is raised.
ND_ERROR and the CFG_ERR bit of IRQ_STATUS read as set from the clock in which
a carried-out apply would pulse restart_o, which is the clock after the write
completes when the hold-off has expired. The check covers a disabled carrier
too. Shadow writes made while an apply waits are included in it.

The center frequencies of two enabled carriers must be at least 19.2 MHz
apart, because a closer carrier reaches the transition band of the second
DDC halfband and is passed to the outer subcarriers of its neighbor (DDC
chapter, Carrier spacing).

A restart request from the synchronizer (restart_req) restarts the carrier
with its applied configuration, under the same hold-off.

A restart is a one-clock pulse on restart_o of the carrier. In the same
clock cfg_o already holds the new configuration and epoch_o the incremented
epoch (modulo 16). The hold-off then counts 4,608 clocks, so two restarts of a
carrier are never closer than that, and requests that arrive meanwhile wait.
A waiting apply and a waiting restart request are carried out together as one
restart with the new configuration. A refused apply does not cancel a
waiting restart request, which is then carried out with the applied
configuration. Restarts of different carriers are independent.

The CFG_ERR cause is also raised once for every restart after which the
carrier is enabled and its new plan has PLAN_ERROR set, in the clock in which
that plan first shows. After a restart in clock R the plan first shows in
R + 4, so the CFG_ERR bit of IRQ_STATUS reads as set from R + 5. An apply of a
center frequency without a plan therefore raises it every time, also when the
previous plan had the same error. The center frequency of a disabled carrier
is not used, so a restart that leaves the carrier disabled raises no CFG_ERR
for its plan, whatever the center frequency. The N_D check still applies to
it.

Counters
~~~~~~~~

The counters are 32 bits wide and stop at 0xFFFFFFFF. Each counts one per
event of its carrier, except CNT_DISCARD, which adds the number of data
symbols discarded by a restart. A one in bit k of CNT_CLEAR sets counter k
to zero.

IN_FLIGHT counts the data symbols of the carrier that have left the framer and
have not yet been admitted, refused or dropped. A data_start event adds one,
and every out_admit, out_drop and fft_drop_data event takes one. Events of one
clock are added together, and the count never goes below zero, nor above 255.
The events of a restart clock belong to the symbols before the restart. When
the carrier restarts, the count including the events of that clock is added
to CNT_DISCARD and the count becomes zero.

A data symbol leaves the framer in the clock in which its first sample
reaches the synchronizer's output. A symbol of the old epoch whose first
sample reaches the output in the restart clock raises its data_start event in
that clock, so it is counted in CNT_DISCARD, although none of its samples is
passed on. A symbol whose first sample would reach the output after the
restart clock has not left the framer, raises no event and is not counted.
When the amount added to CNT_DISCARD is not zero, the carrier's gap_set pulse
is sent to the equalizer one clock later, so that the next data symbol
admitted for the carrier carries the gap flag.

A transform drop (fft_drop_data) always takes the newest symbol in flight.
The symbols still in flight ahead of it are older and leave first, each with
an out_admit or out_drop event, and the gap flag belongs to the symbol that
follows the dropped one. The gap_set pulse is therefore sent one clock after
the event by which the last of those older symbols leaves, or one clock after
the drop when none is in flight. Up to eight such pending flags are kept per
carrier by their place in the in-flight order. A flag whose place is eight or
more symbols behind the oldest is kept at the eighth place, so it then lands
on an older symbol. A restart clears the pending flags.

Interrupts
~~~~~~~~~~

IRQ_STATUS, IRQ_ENABLE and IRQ_PENDING share one layout, with the causes of
carrier c in bits [8 c + 5 : 8 c]. The other bits read as zero.

.. list-table:: Interrupt causes
   :header-rows: 1

   * - Bit
     - Cause
     - Set by
   * - 8 c + 0
     - FRAME
     - frame_detected
   * - 8 c + 1
     - LOCK_LOSS
     - lock_loss
   * - 8 c + 2
     - OUT_DROP
     - out_drop
   * - 8 c + 3
     - FFT_DROP
     - fft_drop
   * - 8 c + 4
     - CFG_ERR
     - a refused apply, or a restart after which the carrier is enabled and
       its new plan has PLAN_ERROR
   * - 8 c + 5
     - RSEARCH_FAIL
     - rsearch_fail

A cause bit is set by its event whether or not it is enabled. irq_o is a
registered output, asserted in the clock after a bit of IRQ_PENDING becomes
one and deasserted in the clock after IRQ_PENDING becomes zero.

Simultaneous requests
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests in the same clock
     - Outcome
   * - counter increment at the edge at which a clear of that counter
       completes
     - the counter holds the increment (1, or the discard amount), so no
       event is lost
   * - CNT_DISCARD addition at the edge of its clear
     - the counter holds the amount added
   * - interrupt cause set at the edge at which a one written to that
       IRQ_STATUS bit completes
     - the bit stays set
   * - register update at the edge that ends the setup phase of a read of it
     - the read returns the value before the update
   * - APPLY write and restart_req of the carrier
     - one restart with the new configuration, if the apply is carried out
   * - APPLY write while an apply of the carrier waits
     - no further effect, one apply is carried out
   * - restart_req of the carrier in the clock of its restart
     - the request waits for the hold-off and restarts the carrier again
   * - shadow write and the clock in which the apply is carried out
     - the write completes first, so the new value is applied
   * - restart and in-flight events of the carrier
     - the events are counted into the amount added to CNT_DISCARD, the
       count becomes zero
   * - data_start and out_admit, out_drop or fft_drop_data
     - all are added together
   * - restarts of different carriers
     - independent, in any order
