module iw_eq_pilot
  import iw_pkg::*;
(
    input  logic [VW-1:0] v_i,
    input  logic [   1:0] cycle_i,
    output logic          pilot_o
);

  localparam int unsigned NumDigits = VW / 2;

  localparam logic [VW-1:0] ContPilot[NumContPilots] = '{
      10'd9,
      10'd81,
      10'd129,
      10'd177,
      10'd228,
      10'd276,
      10'd324,
      10'd363,
      10'd405,
      10'd444,
      10'd492,
      10'd540,
      10'd591,
      10'd639,
      10'd687,
      10'd759
  };

  logic [3:0] digit_sum;
  logic mod3_is_one;
  logic scattered;
  logic continual;

  // v mod 3 from the sum of its base-4 digits
  always_comb begin
    digit_sum = '0;
    for (int d = 0; d < NumDigits; d++) begin
      digit_sum = digit_sum + 4'(v_i[2*d+:2]);
    end
    mod3_is_one = (digit_sum == 4'd1) || (digit_sum == 4'd4) || (digit_sum == 4'd7)
        || (digit_sum == 4'd10) || (digit_sum == 4'd13);
  end

  // v mod 12 = 1 + 3 (m mod 4) holds when v mod 3 = 1 and v mod 4 = 1 - m mod 4
  assign scattered = mod3_is_one && (v_i[1:0] == 2'(2'd1 - cycle_i));

  always_comb begin
    continual = 1'b0;
    for (int k = 0; k < NumContPilots; k++) begin
      if (v_i == ContPilot[k]) continual = 1'b1;
    end
  end

  assign pilot_o = scattered || continual;

endmodule
