// Booth partial products

module chd_mimo_booth
  import chd_mimo_pkg::*;
#(
    parameter int MultiplierWidth = 10,
    parameter int MultiplicandWidth = 13,
    parameter int Width = 27,
    parameter bit Negate = 1'b0,
    localparam int Digits = booth_digits(MultiplierWidth)
) (
    input  logic [  MultiplierWidth-1:0]            multiplier,
    input  logic [MultiplicandWidth-1:0]            multiplicand,
    output logic [           Digits-1:0][Width-1:0] row,
    output logic                                    last_negate
);

  localparam int RowWidth = MultiplicandWidth + 1;

  if (2 * (Digits - 1) + RowWidth > Width) begin : g_width
    $error("chd_mimo_booth: rows of %0d bits do not fit %0d", 2 * (Digits - 1) + RowWidth, Width);
  end

  logic [2*Digits:0] window;
  logic [Digits-1:0] negate;

  // Sign-extend the multiplier below and above
  assign window = (2 * Digits + 1)'($signed({multiplier, 1'b0}));

  // Recode and select each row
  for (genvar digit = 0; digit < Digits; digit++) begin : g_digit
    logic [2:0] bits;
    logic one;
    logic two;
    logic signed [RowWidth-1:0] magnitude;
    logic [RowWidth-1:0] flipped;
    logic [Width-1:0] placed;

    assign bits = window[2*digit+2:2*digit];
    assign one = bits[1] ^ bits[0];
    assign two = (bits[2] & ~bits[1] & ~bits[0]) | (~bits[2] & bits[1] & bits[0]);
    assign negate[digit] = bits[2] ^ Negate;

    always_comb begin
      if (one) begin
        magnitude = RowWidth'($signed(multiplicand));
      end else if (two) begin
        magnitude = {multiplicand, 1'b0};
      end else begin
        magnitude = '0;
      end
    end

    // Invert the row sign bit so that the row is never negative. The offsets go into the
    // caller's constant operand, and the +1 of a negated row rides in the next row's gap.
    assign flipped = magnitude ^ {RowWidth{negate[digit]}};
    assign placed = Width'({~flipped[RowWidth-1], flipped[RowWidth-2:0]}) << (2 * digit);

    if (digit == 0) begin : g_first
      assign row[digit] = placed;
    end else begin : g_next
      assign row[digit] = placed | (Width'(negate[digit-1]) << (2 * digit - 2));
    end
  end

  assign last_negate = negate[Digits-1];

endmodule
