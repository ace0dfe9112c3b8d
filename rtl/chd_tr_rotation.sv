// Determinant rotation rate

module chd_tr_rotation
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    localparam int WindowEdges = 512 / SymbolsPerBeat,
    localparam int WindowLog2 = $clog2(WindowEdges),
    localparam int WidthSum = 16 + WindowLog2,
    localparam int WidthSample = 16,
    localparam int WidthPre = WidthSample + 1,
    localparam int WidthProduct = WidthPre + WidthSample,
    localparam int WidthCross = WidthProduct + 1,
    localparam int CrossShift = 4,
    localparam int WidthAverage = 32,
    localparam int QuotientBits = 20,
    localparam int WidthScale = 15,
    localparam int ScaleShift = 16 - $clog2(SymbolsPerBeat),
    localparam int AverageShift = $clog2(SymbolsPerBeat),
    localparam int WidthCoarse = 12,
    localparam int WidthCoarseProduct = 2 * WidthCoarse + 2
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  logic                          sample_valid,
    input  logic signed [WidthSample-1:0] sample_re,
    input  logic signed [WidthSample-1:0] sample_im,
    output freq_t                         preload_rate
);

  // 2^20 / (64 pi), for a rotation over 32 band edges at P = 16
  localparam logic signed [WidthScale-1:0] RateScale = WidthScale'(5215);
  localparam int WidthRateProduct = QuotientBits + 2 + WidthScale;
  // Clamp at 150 ppm of drift, 2P * 150e-6 * 2^28 per beat, or at the integrator rail
  localparam longint RateLimitDrift = longint'(SymbolsPerBeat) * 80531;
  localparam longint RateRail = 2 ** (FreqWidth - 1) - 1;
  localparam logic signed [WidthRateProduct-1:0] RateMax =
      WidthRateProduct'(RateLimitDrift < RateRail ? RateLimitDrift : RateRail);

  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic window_valid;
  logic [WindowLog2-1:0] window_count_q;
  logic signed [WidthSum-1:0] sum_re_q;
  logic signed [WidthSum-1:0] sum_im_q;
  logic signed [WidthSum-1:0] sum_re_next;
  logic signed [WidthSum-1:0] sum_im_next;
  logic signed [WidthSample-1:0] window_re_q;
  logic signed [WidthSample-1:0] window_im_q;
  logic signed [WidthSample-1:0] previous_re_q;
  logic signed [WidthSample-1:0] previous_im_q;

  assign sum_re_next = sum_re_q + WidthSum'(sample_re);
  assign sum_im_next = sum_im_q + WidthSum'(sample_im);

  // Window averages of d
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid <= 1'b0;
      window_count_q <= '0;
      sum_re_q <= '0;
      sum_im_q <= '0;
      window_re_q <= '0;
      window_im_q <= '0;
    end else if (clear) begin
      window_valid <= 1'b0;
      window_count_q <= '0;
      sum_re_q <= '0;
      sum_im_q <= '0;
      window_re_q <= '0;
      window_im_q <= '0;
    end else begin
      window_valid <= 1'b0;
      if (sample_valid) begin
        window_count_q <= window_count_q + 1'b1;
        if (window_count_q == WindowLog2'(WindowEdges - 1)) begin
          window_valid <= 1'b1;
          window_re_q <= WidthSample'(sum_re_next >>> WindowLog2);
          window_im_q <= WidthSample'(sum_im_next >>> WindowLog2);
          sum_re_q <= '0;
          sum_im_q <= '0;
        end else begin
          sum_re_q <= sum_re_next;
          sum_im_q <= sum_im_next;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      previous_re_q <= '0;
      previous_im_q <= '0;
    end else if (clear) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      previous_re_q <= '0;
      previous_im_q <= '0;
    end else begin
      valid_s1 <= window_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      if (window_valid) begin
        previous_re_q <= window_re_q;
        previous_im_q <= window_im_q;
      end
    end
  end

  // Pre-add the conjugate product
  logic signed [WidthPre-1:0] pre_first_s1;
  logic signed [WidthPre-1:0] pre_second_s1;
  logic signed [WidthPre-1:0] pre_third_s1;
  logic signed [WidthSample-1:0] factor_first_s1;
  logic signed [WidthSample-1:0] factor_second_s1;
  logic signed [WidthSample-1:0] factor_third_s1;

  always_ff @(posedge clk) begin
    if (window_valid) begin
      pre_first_s1 <= WidthPre'(window_re_q) + WidthPre'(window_im_q);
      pre_second_s1 <= -WidthPre'(previous_im_q) - WidthPre'(previous_re_q);
      pre_third_s1 <= WidthPre'(previous_re_q) - WidthPre'(previous_im_q);
      factor_first_s1 <= previous_re_q;
      factor_second_s1 <= window_re_q;
      factor_third_s1 <= window_im_q;
    end
  end

  logic signed [WidthProduct-1:0] product_first_s3;
  logic signed [WidthProduct-1:0] product_second_s3;
  logic signed [WidthProduct-1:0] product_third_s3;

  chd_tr_mul #(
      .WidthA(WidthPre),
      .WidthB(WidthSample)
  ) u_mul_first (
      .clk       (clk),
      .enable_s1 (valid_s1),
      .enable_s2 (valid_s2),
      .operand_a (pre_first_s1),
      .operand_b (factor_first_s1),
      .product_s2(product_first_s3)
  );

  chd_tr_mul #(
      .WidthA(WidthPre),
      .WidthB(WidthSample)
  ) u_mul_second (
      .clk       (clk),
      .enable_s1 (valid_s1),
      .enable_s2 (valid_s2),
      .operand_a (pre_second_s1),
      .operand_b (factor_second_s1),
      .product_s2(product_second_s3)
  );

  chd_tr_mul #(
      .WidthA(WidthPre),
      .WidthB(WidthSample)
  ) u_mul_third (
      .clk       (clk),
      .enable_s1 (valid_s1),
      .enable_s2 (valid_s2),
      .operand_a (pre_third_s1),
      .operand_b (factor_third_s1),
      .product_s2(product_third_s3)
  );

  // Form the cross product
  logic signed [  WidthCross-1:0] cross_re;
  logic signed [  WidthCross-1:0] cross_im;
  logic signed [WidthAverage-1:0] cross_re_s4;
  logic signed [WidthAverage-1:0] cross_im_s4;

  assign cross_re = WidthCross'(product_first_s3) - WidthCross'(product_third_s3);
  assign cross_im = WidthCross'(product_first_s3) + WidthCross'(product_second_s3);

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      cross_re_s4 <= WidthAverage'(cross_re >>> CrossShift);
      cross_im_s4 <= WidthAverage'(cross_im >>> CrossShift);
    end
  end

  // Average the cross product
  logic signed [WidthAverage-1:0] average_re_q;
  logic signed [WidthAverage-1:0] average_im_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      average_re_q <= '0;
      average_im_q <= '0;
    end else if (clear) begin
      average_re_q <= '0;
      average_im_q <= '0;
    end else if (valid_s4) begin
      average_re_q <= average_re_q + (cross_re_s4 >>> AverageShift)
          - (average_re_q >>> AverageShift);
      average_im_q <= average_im_q + (cross_im_s4 >>> AverageShift)
          - (average_im_q >>> AverageShift);
    end
  end

  // Divide |Im| by Re
  typedef enum logic [1:0] {
    DivideLoad = 2'd0,
    DivideRun  = 2'd1,
    DivideDone = 2'd2
  } divide_state_t;

  divide_state_t divide_state_q;
  logic [WidthAverage-1:0] remainder_q;
  logic [WidthAverage-1:0] divisor_q;
  logic [QuotientBits-1:0] quotient_q;
  logic [4:0] divide_count_q;
  logic negative_q;
  logic [WidthAverage-1:0] numerator;
  logic signed [WidthAverage:0] magnitude_sum;
  logic signed [WidthAverage:0] magnitude_difference;
  logic saturate;
  logic [WidthAverage:0] remainder_doubled;

  assign numerator = average_im_q[WidthAverage-1] ? WidthAverage'(-average_im_q)
      : WidthAverage'(average_im_q);

  // Compare |Im| with Re from the signed values, so the negation and the compare run in parallel
  assign magnitude_sum = (WidthAverage + 1)'(average_im_q) + (WidthAverage + 1)'(average_re_q);
  assign magnitude_difference = (WidthAverage + 1)'(average_im_q)
      - (WidthAverage + 1)'(average_re_q);
  assign saturate = average_im_q[WidthAverage-1] ? (magnitude_sum <= 0) : (magnitude_difference >= 0);
  assign remainder_doubled = {remainder_q, 1'b0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      divide_state_q <= DivideLoad;
      remainder_q <= '0;
      divisor_q <= '0;
      quotient_q <= '0;
      divide_count_q <= '0;
      negative_q <= 1'b0;
    end else if (clear) begin
      divide_state_q <= DivideLoad;
      remainder_q <= '0;
      divisor_q <= '0;
      quotient_q <= '0;
      divide_count_q <= '0;
      negative_q <= 1'b0;
    end else begin
      case (divide_state_q)
        DivideLoad: begin
          negative_q <= average_im_q[WidthAverage-1];
          remainder_q <= numerator;
          divisor_q <= WidthAverage'(average_re_q);
          quotient_q <= '0;
          divide_count_q <= '0;
          if (average_re_q <= 0) begin
            divide_state_q <= DivideDone;
          end else if (saturate) begin
            quotient_q <= '1;
            divide_state_q <= DivideDone;
          end else begin
            divide_state_q <= DivideRun;
          end
        end
        DivideRun: begin
          if (remainder_doubled >= {1'b0, divisor_q}) begin
            remainder_q <= WidthAverage'(remainder_doubled - {1'b0, divisor_q});
            quotient_q  <= {quotient_q[QuotientBits-2:0], 1'b1};
          end else begin
            remainder_q <= WidthAverage'(remainder_doubled);
            quotient_q  <= {quotient_q[QuotientBits-2:0], 1'b0};
          end
          divide_count_q <= divide_count_q + 5'd1;
          if (divide_count_q == 5'(QuotientBits - 1)) begin
            divide_state_q <= DivideDone;
          end
        end
        default: begin
          divide_state_q <= DivideLoad;
        end
      endcase
    end
  end

  // Tangent to angle
  logic [6:1] done_q;
  logic [6:1] negative_q_s;
  logic [QuotientBits-1:0] quotient_s[1:4];
  // Only the upper twelve fraction bits of t^2 are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WidthCoarseProduct-1:0] square_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [WidthCoarseProduct-1:0] cube_s4;
  logic signed [QuotientBits+1:0] angle_s5;
  logic signed [WidthCoarse:0] coarse_s2;
  logic signed [WidthCoarse:0] square_coarse_s2;
  logic done;

  assign done = divide_state_q == DivideDone;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else if (clear) begin
      done_q <= '0;
    end else begin
      done_q <= {done_q[5:1], done};
    end
  end

  always_ff @(posedge clk) begin
    if (done) begin
      quotient_s[1]   <= quotient_q;
      negative_q_s[1] <= negative_q;
    end
    for (int stage = 2; stage <= 4; stage++) begin
      if (done_q[stage-1]) begin
        quotient_s[stage] <= quotient_s[stage-1];
      end
    end
    for (int stage = 2; stage <= 6; stage++) begin
      if (done_q[stage-1]) begin
        negative_q_s[stage] <= negative_q_s[stage-1];
      end
    end
  end

  chd_tr_mul #(
      .WidthA(WidthCoarse + 1),
      .WidthB(WidthCoarse + 1)
  ) u_mul_square (
      .clk       (clk),
      .enable_s1 (done),
      .enable_s2 (done_q[1]),
      .operand_a ($signed({1'b0, quotient_q[QuotientBits-1-:WidthCoarse]})),
      .operand_b ($signed({1'b0, quotient_q[QuotientBits-1-:WidthCoarse]})),
      .product_s2(square_s2)
  );

  assign coarse_s2 = $signed({1'b0, quotient_s[2][QuotientBits-1-:WidthCoarse]});
  assign square_coarse_s2 = $signed({1'b0, square_s2[2*WidthCoarse-1-:WidthCoarse]});

  chd_tr_mul #(
      .WidthA(WidthCoarse + 1),
      .WidthB(WidthCoarse + 1)
  ) u_mul_cube (
      .clk       (clk),
      .enable_s1 (done_q[2]),
      .enable_s2 (done_q[3]),
      .operand_a (square_coarse_s2),
      .operand_b (coarse_s2),
      .product_s2(cube_s4)
  );

  // t^3 carries 24 fractional bits, the quotient 20, and a quarter of it is taken
  always_ff @(posedge clk) begin
    if (done_q[4]) begin
      angle_s5 <= $signed({2'b00, quotient_s[4]}) -
          (QuotientBits + 2)'(cube_s4 >>> (2 * WidthCoarse - QuotientBits + 2));
    end
  end

  // Scale and clamp
  logic signed [WidthRateProduct-1:0] rate_product_s7;
  logic signed [WidthRateProduct-1:0] rate_scaled;

  chd_tr_mul #(
      .WidthA(QuotientBits + 2),
      .WidthB(WidthScale)
  ) u_mul_scale (
      .clk       (clk),
      .enable_s1 (done_q[5]),
      .enable_s2 (done_q[6]),
      .operand_a (angle_s5),
      .operand_b (RateScale),
      .product_s2(rate_product_s7)
  );

  assign rate_scaled = rate_product_s7 >>> ScaleShift;

  logic done_s7;
  logic negative_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_s7 <= 1'b0;
    end else begin
      done_s7 <= done_q[6] && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (done_q[6]) begin
      negative_s7 <= negative_q_s[6];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preload_rate <= '0;
    end else if (clear) begin
      preload_rate <= '0;
    end else if (done_s7) begin
      if (rate_scaled > RateMax) begin
        preload_rate <= negative_s7 ? -FreqWidth'(RateMax) : FreqWidth'(RateMax);
      end else begin
        preload_rate <= negative_s7 ? -FreqWidth'(rate_scaled) : FreqWidth'(rate_scaled);
      end
    end
  end

endmodule
