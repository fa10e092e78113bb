Design overview
===============

Iwaki-OFDM is a four-carrier OFDM inner receiver. It takes the real 307.2 Msps
stream of a 12-bit ADC, four samples per clock, selects up to four carriers of
the waveform in the waveform chapter, synchronizes each, transforms all four
with one shared 1,024-point FFT, estimates and equalizes the channel, and
delivers the equalized resource elements with their tags on an AXI4-Stream
port. It runs on one 76.8 MHz clock.

Data path
---------

.. code-block:: text

   adc_data_i (4 x 12 bit, 307.2 Msps)
        |
   iw_fe   stage 1, shared: LP/HP halfband and BP fourth-band, 2 outputs/clk
        |  stage 2, per carrier: LP, HP or BP, 76.8 Msps real
   iw_ddc  per carrier: fine NCO, complex halfband to 38.4 Msps;
        |  shared: complex halfband to 19.2 Msps, four-slot multiplex
   iw_sync correlator, derotator, framer, integer offset search, loops
        |  1,024-sample windows with tags
   iw_fft  two symbol buffers per carrier, ready-first scheduler,
        |  radix-2^2 SDF pipeline, reorder buffer with bin shift
   iw_chest symbol delay, pilots, common phase, noise, job engine,
        |  time and frequency interpolation
   iw_eq   MMSE with Newton-Raphson reciprocal, reliability,
        |  2,048-RE output buffer, whole-symbol admission
   m_axis_* (I, Q, reliability; carrier, frame, symbol, v, pilot, gap)

   iw_csr  APB4 registers, shadow configuration, restarts and epochs,
           status, counters, interrupts

Rates and load
--------------

.. list-table::
   :header-rows: 1

   * - Point
     - Rate
     - Samples per clock
   * - ADC input
     - 307.2 Msps real
     - 4
   * - Stage-1 outputs, shared
     - 153.6 Msps real
     - 2 each
   * - Stage-2 output, per carrier
     - 76.8 Msps real
     - 1
   * - First complex halfband, per carrier
     - 38.4 Msps complex
     - 1/2
   * - Multiplexed stream, four carriers
     - 19.2 Msps complex each
     - 1
   * - FFT input and output
     - 1,024-sample symbols
     - 1
   * - Equalized output
     - 768 REs per data symbol
     - up to 1

A symbol of one carrier lasts 1,152 samples, which is 4,608 clocks. Four
carriers need 4 x 1,024 transform clocks in every 4,608, a load of 8/9. Every
symbol of every carrier is transformed, so the block processes 4 x 768 REs per
60 µs, 51.2 M RE/s. S and R are consumed inside the block, so the delivered
rate is 51.2 M x N_D / (N_D + 2) RE/s, and the output path sustains
51.2 M RE/s.

Flow control and errors
-----------------------

Everything upstream of the output buffer runs at a fixed rate with valid bits.
Symbols can be dropped at two places only: the FFT symbol buffers, which
cannot overflow at the specified load, and the output admission, which drops
whole symbols when the downstream stalls exceed the specified 256 clocks in
every 1,024. A drop is counted, raises an interrupt and sets the gap flag of
the carrier's next delivered symbol. A carrier restart flushes that carrier
alone and is tracked by a four-bit epoch carried in every tag.

Memories
--------

All memories sit behind the one-port and two-port wrappers, whose simulation
models are part of the project. For synthesis, arrays over 4,096 bits map to
the IHP SG13G2 SRAM macros. In simulation the models can return poison for
every word not written since reset (test plan, Unwritten RAM words).
