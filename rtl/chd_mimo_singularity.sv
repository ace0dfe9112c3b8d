// Output cross-correlation test

module chd_mimo_singularity
  import chd_pkg::*;
  import chd_mimo_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                clear,
    input  logic                                                restart,
    input  logic                                                beat_valid,
    input  logic [     4:0]                                     window_log2,
    input  logic [     7:0]                                     threshold,
    input  logic [Pols-1:0][SymbolsPerBeat-1:0][   ZgWidth-1:0] reduced_re,
    input  logic [Pols-1:0][SymbolsPerBeat-1:0][   ZgWidth-1:0] reduced_im,
    input  logic [Pols-1:0][SymbolsPerBeat-1:0][PowerWidth-1:0] power,
    output logic                                                singular
);

  localparam int P = SymbolsPerBeat;
  localparam int Log2Symbols = $clog2(P);
  localparam int ProductWidth = 2 * ZgWidth;
  localparam int BeatWidth = PowerWidth + Log2Symbols + 2;
  localparam int TreeOperands = 2 * P;
  localparam int TreeLevels = csa_levels(TreeOperands);
  localparam int Quantities = 4;
  localparam int CrossRe = 0;
  localparam int CrossIm = 1;
  localparam int PowerX = 2;
  localparam int PowerY = 3;
  localparam int CountWidth = WindowLog2Max + 1;
  localparam int LowWidth = CrossWidth / 2;
  localparam int HighWidth = CrossWidth - LowWidth;
  localparam int ResolveStages = 3;

  // Pre-adds, products and beat trees
  logic [TreeLevels+2:0] valid_q;
  logic signed [ZgWidth:0] sum_x_q[P];
  logic signed [ZgWidth:0] nsum_y_q[P];
  logic signed [ZgWidth:0] diff_y_q[P];
  logic signed [ZgWidth-1:0] re_x_q[P];
  logic signed [ZgWidth-1:0] im_x_q[P];
  logic signed [ZgWidth-1:0] re_y_q[P];
  logic [PowerWidth-1:0] power_x_q[P];
  logic [PowerWidth-1:0] power_y_q[P];
  logic signed [ProductWidth-1:0] k1_q[P];
  logic signed [ProductWidth-1:0] k2_q[P];
  logic signed [ProductWidth-1:0] k3_q[P];
  logic [PowerWidth-1:0] power_x_s2[P];
  logic [PowerWidth-1:0] power_y_s2[P];
  logic [Quantities-1:0][TreeOperands-1:0][BeatWidth-1:0] operand;
  logic [Quantities-1:0][BeatWidth-1:0] tree_sum;
  logic [Quantities-1:0][BeatWidth-1:0] tree_carry;
  logic signed [BeatWidth-1:0] beat_q[Quantities];

  // Window accumulation
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] last_count;
  logic [4:0] window_clamped;
  logic window_end;
  logic [CrossWidth-1:0] acc_sum_q[Quantities];
  logic [CrossWidth-1:0] acc_carry_q[Quantities];
  logic [CrossWidth-1:0] next_sum[Quantities];
  logic [CrossWidth-1:0] next_carry[Quantities];

  // Evaluate the window
  logic [ResolveStages-1:0] eval_valid_q;
  logic [7:0] eval_threshold_q[ResolveStages];
  logic [CrossWidth-1:0] final_sum_q[Quantities];
  logic [CrossWidth-1:0] final_carry_q[Quantities];
  logic [LowWidth:0] low_q[Quantities];
  logic [HighWidth-1:0] high_sum_q[Quantities];
  logic [HighWidth-1:0] high_carry_q[Quantities];
  logic signed [CrossWidth-1:0] value_q[Quantities];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear || restart) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[TreeLevels+1:0], beat_valid};
    end
  end

  // Pre-add the symbols
  always_ff @(posedge clk) begin
    if (beat_valid) begin
      for (int symbol = 0; symbol < P; symbol++) begin
        sum_x_q[symbol] <= $signed(reduced_re[PolX][symbol]) + $signed(reduced_im[PolX][symbol]);
        nsum_y_q[symbol] <= -$signed(reduced_re[PolY][symbol]) - $signed(reduced_im[PolY][symbol]);
        diff_y_q[symbol] <= $signed(reduced_im[PolY][symbol]) - $signed(reduced_re[PolY][symbol]);
        re_x_q[symbol] <= reduced_re[PolX][symbol];
        im_x_q[symbol] <= reduced_im[PolX][symbol];
        re_y_q[symbol] <= reduced_re[PolY][symbol];
        power_x_q[symbol] <= power[PolX][symbol];
        power_y_q[symbol] <= power[PolY][symbol];
      end
    end
  end

  // Multiply zx by conj(zy)
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int symbol = 0; symbol < P; symbol++) begin
        k1_q[symbol] <= re_y_q[symbol] * sum_x_q[symbol];
        k2_q[symbol] <= re_x_q[symbol] * nsum_y_q[symbol];
        k3_q[symbol] <= im_x_q[symbol] * diff_y_q[symbol];
        power_x_s2[symbol] <= power_x_q[symbol];
        power_y_s2[symbol] <= power_y_q[symbol];
      end
    end
  end

  always_comb begin
    for (int symbol = 0; symbol < P; symbol++) begin
      operand[CrossRe][2*symbol] = BeatWidth'(k1_q[symbol]);
      operand[CrossRe][2*symbol+1] = BeatWidth'(k3_q[symbol]);
      operand[CrossIm][2*symbol] = BeatWidth'(k1_q[symbol]);
      operand[CrossIm][2*symbol+1] = BeatWidth'(k2_q[symbol]);
      operand[PowerX][symbol] = BeatWidth'(power_x_s2[symbol]);
      operand[PowerY][symbol] = BeatWidth'(power_y_s2[symbol]);
      operand[PowerX][P+symbol] = '0;
      operand[PowerY][P+symbol] = '0;
    end
  end

  for (genvar quantity = 0; quantity < Quantities; quantity++) begin : g_tree
    chd_mimo_csa_tree #(
        .Operands(TreeOperands),
        .Width   (BeatWidth)
    ) u_tree (
        .clk         (clk),
        .level_enable(valid_q[TreeLevels:1]),
        .operand     (operand[quantity]),
        .sum_vector  (tree_sum[quantity]),
        .carry_vector(tree_carry[quantity])
    );
  end

  always_ff @(posedge clk) begin
    if (valid_q[TreeLevels+1]) begin
      for (int quantity = 0; quantity < Quantities; quantity++) begin
        beat_q[quantity] <= tree_sum[quantity] + tree_carry[quantity];
      end
    end
  end

  // Count beats and accumulate
  assign window_clamped = (window_log2 > 5'(WindowLog2Max)) ? 5'(WindowLog2Max) : window_log2;
  assign last_count = (window_clamped > 5'(Log2Symbols))
      ? (CountWidth'(1) << (window_clamped - 5'(Log2Symbols))) - 1'b1 : '0;
  assign window_end = valid_q[TreeLevels+2] && (count_q >= last_count);

  always_comb begin
    for (int quantity = 0; quantity < Quantities; quantity++) begin
      logic [CrossWidth-1:0] beat_wide;
      beat_wide = CrossWidth'(beat_q[quantity]);
      next_sum[quantity] = acc_sum_q[quantity] ^ acc_carry_q[quantity] ^ beat_wide;
      next_carry[quantity] = ((acc_sum_q[quantity] & acc_carry_q[quantity])
          | (acc_sum_q[quantity] & beat_wide) | (acc_carry_q[quantity] & beat_wide)) << 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      for (int quantity = 0; quantity < Quantities; quantity++) begin
        acc_sum_q[quantity]   <= '0;
        acc_carry_q[quantity] <= '0;
      end
    end else if (clear || restart || window_end) begin
      count_q <= '0;
      for (int quantity = 0; quantity < Quantities; quantity++) begin
        acc_sum_q[quantity]   <= '0;
        acc_carry_q[quantity] <= '0;
      end
    end else if (valid_q[TreeLevels+2]) begin
      count_q <= count_q + 1'b1;
      for (int quantity = 0; quantity < Quantities; quantity++) begin
        acc_sum_q[quantity]   <= next_sum[quantity];
        acc_carry_q[quantity] <= next_carry[quantity];
      end
    end
  end

  // Resolve the window sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_valid_q <= '0;
    end else if (clear || restart) begin
      eval_valid_q <= '0;
    end else begin
      eval_valid_q <= {eval_valid_q[ResolveStages-2:0], window_end};
    end
  end

  always_ff @(posedge clk) begin
    if (window_end) begin
      for (int quantity = 0; quantity < Quantities; quantity++) begin
        final_sum_q[quantity]   <= next_sum[quantity];
        final_carry_q[quantity] <= next_carry[quantity];
      end
      eval_threshold_q[0] <= threshold;
    end
    for (int stage = 1; stage < ResolveStages; stage++) begin
      if (eval_valid_q[stage-1]) begin
        eval_threshold_q[stage] <= eval_threshold_q[stage-1];
      end
    end
    if (eval_valid_q[0]) begin
      for (int quantity = 0; quantity < Quantities; quantity++) begin
        low_q[quantity] <= {1'b0, final_sum_q[quantity][LowWidth-1:0]}
            + {1'b0, final_carry_q[quantity][LowWidth-1:0]};
        high_sum_q[quantity] <= final_sum_q[quantity][CrossWidth-1:LowWidth];
        high_carry_q[quantity] <= final_carry_q[quantity][CrossWidth-1:LowWidth];
      end
    end
    if (eval_valid_q[1]) begin
      for (int quantity = 0; quantity < Quantities; quantity++) begin
        value_q[quantity] <= {
          high_sum_q[quantity] + high_carry_q[quantity] + HighWidth'(low_q[quantity][LowWidth]),
          low_q[quantity][LowWidth-1:0]
        };
      end
    end
  end

  // Normalize and compare
  chd_mimo_normalized_compare #(
      .ValueWidth(CrossWidth)
  ) u_compare (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear || restart),
      .value_valid(eval_valid_q[ResolveStages-1]),
      .threshold  (eval_threshold_q[ResolveStages-1]),
      .cross_re   (value_q[CrossRe]),
      .cross_im   (value_q[CrossIm]),
      .energy_x   (value_q[PowerX]),
      .energy_y   (value_q[PowerY]),
      .above      (singular)
  );

endmodule
