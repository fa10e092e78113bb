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
     - APB read data
   * - pready_o
     - out
     - 1
     - APB ready
   * - pslverr_o
     - out
     - 1
     - APB error response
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
Symbols of different carriers never interleave inside a symbol.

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
     - set on every transfer of the first symbol delivered for the carrier
       after one or more of its data symbols were dropped or discarded

The master follows the AXI4-Stream rules: once m_axis_tvalid_o is asserted,
tdata, tuser and tlast hold until the transfer completes. m_axis_tvalid_o is low
while the internal reset is asserted.

Reset
-----

rst_ni resets the whole block. Its release is synchronized, so the internal
reset ends on the second rising edge of clk_i after rst_ni rises. While the
internal reset is asserted, pready_o and m_axis_tvalid_o are low, the ADC
input is ignored and irq_o is low. An APB transfer that is under way when the
internal reset ends completes with the zero-wait-state timing of normal
operation from that clock on, so an access in the first cycle after rst_ni
rises waits until the internal reset is released and is never lost.

There is no other reset domain. A carrier restart (enable, disable, retune,
loss of lock) is a logical flush of one carrier, described under the
registers and the units.
