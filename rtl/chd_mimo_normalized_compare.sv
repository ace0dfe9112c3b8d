// Normalized correlation compare

module chd_mimo_normalized_compare
  import chd_mimo_pkg::*;
#(
    parameter int ValueWidth = CrossWidth
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic                         value_valid,
    input  logic        [           7:0] threshold,
    input  logic signed [ValueWidth-1:0] cross_re,
    input  logic signed [ValueWidth-1:0] cross_im,
    input  logic        [ValueWidth-1:0] energy_x,
    input  logic        [ValueWidth-1:0] energy_y,
    output logic                         above
);

  localparam int Quantities = 4;
  localparam int CrossRe = 0;
  localparam int CrossIm = 1;
  localparam int EnergyX = 2;
  localparam int EnergyY = 3;
  localparam int NormSteps = 5;
  localparam int SquareStage = NormSteps;
  localparam int LimitStage = NormSteps + 1;
  localparam int CompareStage = NormSteps + 2;
  localparam int CrossSquareWidth = 2 * (NormWidth + 1);
  localparam int PairWidth = 2 * NormWidth;
  localparam int CompareWidth = CrossSquareWidth + 9;

  typedef logic [Quantities-1:0][ValueWidth-1:0] values_t;

  logic [CompareStage:0] valid_q;
  logic [7:0] threshold_q[LimitStage];
  values_t value;
  values_t shifted_q[NormSteps];
  logic signed [NormWidth:0] norm[Quantities];
  logic [CrossSquareWidth-1:0] square_re_q;
  logic [CrossSquareWidth-1:0] square_im_q;
  logic [PairWidth-1:0] pair_q;
  logic [CrossSquareWidth:0] cross_power_q;
  logic [CrossSquareWidth:0] cross_power_s2;
  logic [CompareWidth-1:0] limit_low_q;
  logic [CompareWidth-1:0] limit_high_q;
  logic [CompareWidth-1:0] limit_q;
  logic above_q;

  // Shift all four by the same step if either energy is still too wide
  function automatic values_t shift_step(values_t source, int shift);
    values_t result;
    result = source;
    if (((source[EnergyX] | source[EnergyY]) >> (NormWidth - 1 + shift)) != '0) begin
      for (int quantity = 0; quantity < Quantities; quantity++) begin
        result[quantity] = $signed(source[quantity]) >>> shift;
      end
    end
    return result;
  endfunction

  assign value[CrossRe] = cross_re;
  assign value[CrossIm] = cross_im;
  assign value[EnergyX] = energy_x;
  assign value[EnergyY] = energy_y;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[CompareStage-1:0], value_valid};
    end
  end

  // Carry the threshold to the limit stage
  always_ff @(posedge clk) begin
    if (value_valid) begin
      threshold_q[0] <= threshold;
    end
    for (int stage = 1; stage < LimitStage; stage++) begin
      if (valid_q[stage-1]) begin
        threshold_q[stage] <= threshold_q[stage-1];
      end
    end
  end

  // Normalize by 16, 8, 4, 2 and 1, one step per stage
  always_ff @(posedge clk) begin
    if (value_valid) begin
      shifted_q[0] <= shift_step(value, 16);
    end
    for (int step = 1; step < NormSteps; step++) begin
      if (valid_q[step-1]) begin
        shifted_q[step] <= shift_step(shifted_q[step-1], 16 >> step);
      end
    end
  end

  always_comb begin
    for (int quantity = 0; quantity < Quantities; quantity++) begin
      norm[quantity] = shifted_q[NormSteps-1][quantity][NormWidth:0];
    end
  end

  // Square and multiply the normalized values
  always_ff @(posedge clk) begin
    if (valid_q[SquareStage-1]) begin
      square_re_q <= CrossSquareWidth'(norm[CrossRe]) * CrossSquareWidth'(norm[CrossRe]);
      square_im_q <= CrossSquareWidth'(norm[CrossIm]) * CrossSquareWidth'(norm[CrossIm]);
      pair_q <= PairWidth'(norm[EnergyX][NormWidth-1:0]) * PairWidth'(norm[EnergyY][NormWidth-1:0]);
    end
  end

  // Form the limit in two halves
  always_ff @(posedge clk) begin
    if (valid_q[LimitStage-1]) begin
      cross_power_q <= (CrossSquareWidth + 1)'(square_re_q) + (CrossSquareWidth + 1)'(square_im_q);
      limit_low_q <= CompareWidth'(pair_q[NormWidth-1:0]) * CompareWidth'(threshold_q[LimitStage-1]);
      limit_high_q <= CompareWidth'(pair_q[PairWidth-1:NormWidth])
          * CompareWidth'(threshold_q[LimitStage-1]);
    end
    if (valid_q[CompareStage-1]) begin
      limit_q <= (limit_high_q << NormWidth) + limit_low_q;
      cross_power_s2 <= cross_power_q;
    end
  end

  // Compare in a stage of its own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_q <= 1'b0;
    end else if (clear) begin
      above_q <= 1'b0;
    end else begin
      above_q <= valid_q[CompareStage] && ({cross_power_s2, 8'd0} > CompareWidth'(limit_q));
    end
  end

  assign above = above_q;

endmodule
