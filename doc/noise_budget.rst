Noise budget
============

The word lengths of Iwaki-OFDM are checked against one budget for the
equalized error vector magnitude (EVM). The method is the extended noise
figure of the noise-budget thesis on the digital transparent processor
(chapter 3, Noise Model of the Digital Transparent Processor Chain, section
3.1, An Extended Notion of Noise Figure). Every stage adds rounding noise and
linear-distortion noise, both treated as white and uncorrelated with the
signal, and the contributions add as powers at the output. Each share below
is the noise power of one stage divided by the power of the carrier, both in
the 768 occupied subcarriers, and referred to the output with the stage
gains of the internal streams chapter.

Total
-----

The specification's EVM target is -38 dB without channel noise. The
double-precision receiver model (dv/model/iwmodel/float_rx.py), which runs
the same algorithm with unquantized arithmetic from the ADC on, with the
quantized filter coefficients of the front-end chapter, reaches -44.3 dB on a
flat channel with interpolation set 1 over three frames
(``make test-model``). Its error falls from about -42 dB per symbol
in the first frame, while the loops settle, to about -47 dB in the third.
That error belongs to the algorithm and is not a budget item. It leaves
-39.2 dB for the implementation. The stages are allocated about -42 dB
together, so 2.8 dB remains as margin.

The budget is evaluated at -30 dBFS per carrier, the lowest carrier level in
the specified range (four equal carriers at a composite level of -24 dBFS).
A full-scale complex baseband tone (amplitude 2,048 LSB) is 0 dBFS, so a
carrier at L dBFS has a complex RMS amplitude of 2,048 x 10^(L/20) LSB and
its real IF component an RMS value that is 3 dB lower.

Shares
------

``make test-noise-budget`` computes every share from the word lengths of
rtl/iw_pkg.sv and the unit chapters and prints it as a MEASURED line. The FFT
share is measured on the bit-exact transform model with a 64-QAM symbol at the
stream scale. The others are computed from the quantizer step sizes and the
error bounds that the chapters state. The two front-end shares are measured on
the bit-exact front-end model (dv/model/iwmodel/fe.py) against the same
quantized filters in double precision, with a carrier at -30 dBFS for each of
the nine stage plans. The worst plan is entered, and ``make test-model``
prints both.

.. list-table::
   :header-rows: 1

   * - Stage
     - Word length and source of noise
     - Share at -30 dBFS
     - Allocated
     - Result
   * - ADC
     - 12 bit, step 1 LSB at 307.2 Msps
     - -54.3 dB
     - -50 dB
     - meets
   * - front end, stage 1
     - 20-bit words with 6 fraction bits, truncating allpass recursions,
       six guard bits in the look-ahead loops, 153.6 Msps
     - -67.3 dB
     - -55 dB
     - meets
   * - front end, stage 2
     - 20-bit words in the sections, 16-bit output at 8 x the ADC scale,
       76.8 Msps
     - -62.9 dB
     - -55 dB
     - meets
   * - fine NCO and mixer
     - 24-bit phase, 18 CORDIC iterations, spurs below -100 dBc
     - -100 dB
     - -65 dB
     - meets
   * - complex halfbands
     - 0.19 LSB^2 per output sample at the 16-bit stream
     - -62.8 dB
     - -55 dB
     - meets
   * - derotator
     - 16-bit output, error below 2 LSB per part
     - -51.3 dB
     - -50 dB
     - meets
   * - FFT
     - 18-bit internal, 16-bit twiddles, fixed 2^-5 schedule, 16-bit bins
     - -58.6 dB
     - -55 dB
     - meets
   * - channel estimate
     - pilot rounding, 16-bit estimate, CORDIC angles near 2^-14 turn
     - -60.6 dB
     - -52 dB
     - meets
   * - equalizer
     - Newton-Raphson quotient within one output LSB
     - -55.9 dB
     - -52 dB
     - meets
   * - output rounding
     - 12 bit, 1.0 = 512
     - -62.0 dB
     - -58 dB
     - meets
   * - alias crosstalk
     - 74 dB alias attenuation, neighbour 6 dB stronger
     - -68.0 dB
     - -60 dB
     - meets
   * - implementation total
     -
     - -47.4 dB
     - -42 dB
     - meets

At -20 dBFS per carrier the implementation total is -53.1 dB. The ADC and
the derotator are the largest items at the low end of the level range.

Look-ahead guard bits
---------------------

The look-ahead loops of stage 1 keep G guard bits below the section word
(front end chapter, Allpass sections). The rounding of V[n] and the k floored
digits of the loop product enter the loop at the same point as the
truncation that ends it, each with a step of 2^(-G) section LSB against one
LSB for that truncation. Their noise is therefore at most a fraction
(k + 1) 2^(-2G) of the loop's own rounding noise, and it raises the stage-1
share by at most 10 log10(1 + (k + 1) 2^(-2G)) dB. With k = 6 this is
4.4 dB for G = 1, which still leaves the share more than 7 dB inside its
allocation, and 0.007 dB for G = 6. The budget alone would therefore allow a
single guard bit. The decay condition, which keeps the loops free of limit
cycles, needs six, so six are kept. With them the stage-1 share is -67.3 dB
(``make test-noise-budget``).

Limits of the budget
--------------------

The front-end shares hold the truncation inside the allpass recursions and the
rounding of the stage outputs. The passband error of the quantized filters is
not included. The derotator and equalizer shares use the stated error bounds
as uniform errors, which overstates them. A sampling clock offset adds
inter-carrier interference that no word length removes (about -34 dB averaged
over the band at 50 ppm, and -33.5 dB for the receiver with exact timing,
frequency and channel in ``make test-model``), so the noiseless EVM target
can be met only without it.
