// Determinant rotation rate for the integrator preload

module chd_tr_rotation
  import chd_pkg::*;
#(
    localparam int WidthSample = 16,
    localparam int WidthPre = WidthSample + 1,
    localparam int WidthProduct = WidthPre + WidthSample,
    localparam int WidthCross = WidthProduct + 1,
    localparam int CrossShift = 4,
    localparam int WidthAverage = 32,
    localparam int QuotientBits = 20,
    localparam int WidthScale = 15,
    localparam int ScaleShift = 8,
    localparam int AverageShift = 8
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  logic                          sample_valid,
    input  logic signed [WidthSample-1:0] sample_re,
    input  logic signed [WidthSample-1:0] sample_im,
    output freq_t                         preload_rate
);

  // 2^16 / (4 pi), scaled by 2^8 below, for a rotation over two band edges
  localparam logic signed [WidthScale-1:0] RateScale = WidthScale'(5215);
  localparam int WidthRateProduct = QuotientBits + 1 + WidthScale;
  localparam logic signed [WidthRateProduct-1:0] RateMax =
      WidthRateProduct'(2 ** (FreqWidth - 1) - 1);

  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic signed [WidthSample-1:0] previous_re_q;
  logic signed [WidthSample-1:0] previous_im_q;
  logic signed [WidthSample-1:0] earlier_re_q;
  logic signed [WidthSample-1:0] earlier_im_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      previous_re_q <= '0;
      previous_im_q <= '0;
      earlier_re_q <= '0;
      earlier_im_q <= '0;
    end else if (clear) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      previous_re_q <= '0;
      previous_im_q <= '0;
      earlier_re_q <= '0;
      earlier_im_q <= '0;
    end else begin
      valid_s1 <= sample_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      if (sample_valid) begin
        previous_re_q <= sample_re;
        previous_im_q <= sample_im;
        earlier_re_q  <= previous_re_q;
        earlier_im_q  <= previous_im_q;
      end
    end
  end

  // Pre-add d(n) * conj(d(n-2)), whose blocks do not overlap
  logic signed [WidthPre-1:0] pre_first_s1;
  logic signed [WidthPre-1:0] pre_second_s1;
  logic signed [WidthPre-1:0] pre_third_s1;
  logic signed [WidthSample-1:0] factor_first_s1;
  logic signed [WidthSample-1:0] factor_second_s1;
  logic signed [WidthSample-1:0] factor_third_s1;

  always_ff @(posedge clk) begin
    if (sample_valid) begin
      pre_first_s1 <= WidthPre'(sample_re) + WidthPre'(sample_im);
      pre_second_s1 <= -WidthPre'(earlier_im_q) - WidthPre'(earlier_re_q);
      pre_third_s1 <= WidthPre'(earlier_re_q) - WidthPre'(earlier_im_q);
      factor_first_s1 <= earlier_re_q;
      factor_second_s1 <= sample_re;
      factor_third_s1 <= sample_im;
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

  // Divide |Im| by Re, one bit per cycle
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
  logic [WidthAverage:0] remainder_doubled;

  assign numerator = average_im_q[WidthAverage-1] ? WidthAverage'(-average_im_q)
      : WidthAverage'(average_im_q);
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
          end else if (numerator >= WidthAverage'(average_re_q)) begin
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

  // Scale to integrator units
  logic done;
  logic done_s1;
  logic done_s2;
  logic negative_s1;
  logic negative_s2;
  logic signed [WidthRateProduct-1:0] rate_product_s2;
  logic signed [WidthRateProduct-1:0] rate_scaled;

  assign done = divide_state_q == DivideDone;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_s1 <= 1'b0;
      done_s2 <= 1'b0;
    end else begin
      done_s1 <= done && !clear;
      done_s2 <= done_s1 && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (done) negative_s1 <= negative_q;
    if (done_s1) negative_s2 <= negative_s1;
  end

  chd_tr_mul #(
      .WidthA(QuotientBits + 1),
      .WidthB(WidthScale)
  ) u_mul_scale (
      .clk       (clk),
      .enable_s1 (done),
      .enable_s2 (done_s1),
      .operand_a ($signed({1'b0, quotient_q})),
      .operand_b (RateScale),
      .product_s2(rate_product_s2)
  );

  assign rate_scaled = rate_product_s2 >>> ScaleShift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preload_rate <= '0;
    end else if (clear) begin
      preload_rate <= '0;
    end else if (done_s2) begin
      if (rate_scaled > RateMax) begin
        preload_rate <= negative_s2 ? -FreqWidth'(RateMax) : FreqWidth'(RateMax);
      end else begin
        preload_rate <= negative_s2 ? -FreqWidth'(rate_scaled) : FreqWidth'(rate_scaled);
      end
    end
  end

endmodule
