// Gradient terms of one filter for one symbol

module chd_mimo_gradient_slice
  import chd_pkg::*;
  import chd_mimo_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             enable,
    input  logic [   ErrorWidth-1:0]                         error_re,
    input  logic [   ErrorWidth-1:0]                         error_im,
    input  logic [ErrorSumWidth-1:0]                         error_sum,
    input  logic [         Taps-1:0][           XgWidth-1:0] sample_re,
    input  logic [         Taps-1:0][             XgWidth:0] sample_nsum,
    input  logic [         Taps-1:0][             XgWidth:0] sample_diff,
    output logic [         Taps-1:0][GradientSliceWidth-1:0] sum_re,
    output logic [         Taps-1:0][GradientSliceWidth-1:0] carry_re,
    output logic [         Taps-1:0][GradientSliceWidth-1:0] sum_im,
    output logic [         Taps-1:0][GradientSliceWidth-1:0] carry_im
);

  localparam int Width = GradientSliceWidth;
  localparam int UDigits = booth_digits(XgWidth);
  localparam int SumDigits = booth_digits(XgWidth + 1);
  localparam int Operands = UDigits + SumDigits + 2;

  // Bias every term by 2^(Width - 1), a multiple of 2^GradientTermWidth, so that all operands
  // are positive and no carry leaves the tree. The 2P biases vanish in the beat gradient sum.
  localparam longint Bias = longint'(1) << (Width - 1);
  localparam longint Offset = booth_offset(
      XgWidth, ErrorSumWidth
  ) + booth_offset(
      XgWidth + 1, ErrorWidth
  );
  localparam logic [Width-1:0] Constant = Width'(Bias - Offset);

  if ((Offset > Bias) || (Bias < (longint'(1) << (GradientTermWidth - 1))) ||
      (Bias + (longint'(1) << (GradientTermWidth - 1)) > (longint'(1) << Width))) begin : g_bias
    $error("chd_mimo_gradient_slice: bias does not cover the row offsets in %0d bits", Width);
  end

  // Form e times conj(xg) per tap, k1 = u(er + ei), k2 = er(-u - v) and k3 = ei(v - u), real
  // part k1 + k3, imaginary part k1 + k2
  for (genvar index = 0; index < Taps; index++) begin : g_tap
    logic [BoothMaxDigits:0][WordWidth-1:0] k1_row;
    logic [BoothMaxDigits:0][WordWidth-1:0] k2_row;
    logic [BoothMaxDigits:0][WordWidth-1:0] k3_row;
    logic [1:0][Operands-1:0][Width-1:0] operand;
    logic [1:0][1:0][Width-1:0] vector_q;

    assign k1_row = booth_rows(
        WordWidth'($signed(
            sample_re[index]
        )),
        XgWidth,
        WordWidth'($signed(
            error_sum
        )),
        ErrorSumWidth,
        1'b0
    );
    assign k2_row = booth_rows(
        WordWidth'($signed(
            sample_nsum[index]
        )),
        XgWidth + 1,
        WordWidth'($signed(
            error_re
        )),
        ErrorWidth,
        1'b0
    );
    assign k3_row = booth_rows(
        WordWidth'($signed(
            sample_diff[index]
        )),
        XgWidth + 1,
        WordWidth'($signed(
            error_im
        )),
        ErrorWidth,
        1'b0
    );

    for (genvar digit = 0; digit < UDigits; digit++) begin : g_k1
      assign operand[0][digit] = Width'(k1_row[digit]);
      assign operand[1][digit] = Width'(k1_row[digit]);
    end

    for (genvar digit = 0; digit < SumDigits; digit++) begin : g_k23
      assign operand[0][UDigits+digit] = Width'(k3_row[digit]);
      assign operand[1][UDigits+digit] = Width'(k2_row[digit]);
    end

    assign operand[0][Operands-2] = Width'(k1_row[BoothMaxDigits] + k3_row[BoothMaxDigits]);
    assign operand[1][Operands-2] = Width'(k1_row[BoothMaxDigits] + k2_row[BoothMaxDigits]);
    assign operand[0][Operands-1] = Constant;
    assign operand[1][Operands-1] = Constant;

    // Compress each part to two vectors in the product stage
    for (genvar part = 0; part < 2; part++) begin : g_part
      always_ff @(posedge clk) begin
        if (enable) begin
          vector_q[part] <= csa#(Operands, Width, csa_levels(Operands))::compress(operand[part]);
        end
      end
    end

    assign sum_re[index]   = vector_q[0][0];
    assign carry_re[index] = vector_q[0][1];
    assign sum_im[index]   = vector_q[1][0];
    assign carry_im[index] = vector_q[1][1];
  end

endmodule
