// Clock-tone pair sum

module chd_tr_pair
  import chd_pkg::*;
#(
    parameter int Bins = 6,
    parameter int ProductShift = 6,
    localparam int WidthPre = SpectrumWidth + 2,
    localparam int WidthProduct = WidthPre + SpectrumWidth,
    localparam int WidthTerm = WidthProduct - ProductShift,
    localparam int WidthSum = WidthTerm + $clog2(Bins),
    localparam int WidthTone = WidthSum + 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  logic                        valid_in,
    input  spectrum_t   [     Bins-1:0] low,
    input  spectrum_t   [     Bins-1:0] high,
    output logic                        valid_out,
    output logic signed [WidthTone-1:0] tone_re,
    output logic signed [WidthTone-1:0] tone_im
);

  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic sum_valid;

  logic signed [Bins-1:0][WidthPre-1:0] pre_first_s1;
  logic signed [Bins-1:0][WidthPre-1:0] pre_second_s1;
  logic signed [Bins-1:0][WidthPre-1:0] pre_third_s1;
  logic signed [Bins-1:0][SpectrumWidth-1:0] low_re_s1;
  logic signed [Bins-1:0][SpectrumWidth-1:0] low_im_s1;
  logic signed [Bins-1:0][SpectrumWidth-1:0] high_re_s1;

  logic signed [Bins-1:0][WidthTerm-1:0] term_first;
  logic signed [Bins-1:0][WidthTerm-1:0] term_second;
  logic signed [Bins-1:0][WidthTerm-1:0] term_third;
  logic signed [Bins-1:0][2:0][WidthTerm-1:0] term;
  logic signed [2:0][WidthSum-1:0] sum;
  logic signed [WidthSum-1:0] sum_first;
  logic signed [WidthSum-1:0] sum_second;
  logic signed [WidthSum-1:0] sum_third;

  // Track valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      valid_s2  <= 1'b0;
      valid_s3  <= 1'b0;
      valid_out <= 1'b0;
    end else begin
      valid_s1  <= valid_in && !clear;
      valid_s2  <= valid_s1 && !clear;
      valid_s3  <= valid_s2 && !clear;
      valid_out <= sum_valid && !clear;
    end
  end

  // Pre-add for three real multiplies
  always_ff @(posedge clk) begin
    if (valid_in) begin
      for (int bin = 0; bin < Bins; bin++) begin
        pre_first_s1[bin] <= WidthPre'(low[bin].re) + WidthPre'(low[bin].im);
        pre_second_s1[bin] <= -WidthPre'(high[bin].im) - WidthPre'(high[bin].re);
        pre_third_s1[bin] <= WidthPre'(high[bin].re) - WidthPre'(high[bin].im);
        low_re_s1[bin] <= low[bin].re;
        low_im_s1[bin] <= low[bin].im;
        high_re_s1[bin] <= high[bin].re;
      end
    end
  end

  // Multiply per bin
  for (genvar bin = 0; bin < Bins; bin++) begin : g_bin
    logic signed [WidthProduct-1:0] product_first;
    logic signed [WidthProduct-1:0] product_second;
    logic signed [WidthProduct-1:0] product_third;

    chd_tr_mul #(
        .WidthA(WidthPre),
        .WidthB(SpectrumWidth)
    ) u_mul_first (
        .clk       (clk),
        .enable_s1 (valid_s1),
        .enable_s2 (valid_s2),
        .operand_a (pre_first_s1[bin]),
        .operand_b (high_re_s1[bin]),
        .product_s2(product_first)
    );

    chd_tr_mul #(
        .WidthA(WidthPre),
        .WidthB(SpectrumWidth)
    ) u_mul_second (
        .clk       (clk),
        .enable_s1 (valid_s1),
        .enable_s2 (valid_s2),
        .operand_a (pre_second_s1[bin]),
        .operand_b (low_re_s1[bin]),
        .product_s2(product_second)
    );

    chd_tr_mul #(
        .WidthA(WidthPre),
        .WidthB(SpectrumWidth)
    ) u_mul_third (
        .clk       (clk),
        .enable_s1 (valid_s1),
        .enable_s2 (valid_s2),
        .operand_a (pre_third_s1[bin]),
        .operand_b (low_im_s1[bin]),
        .product_s2(product_third)
    );

    // Drop product fraction
    assign term_first[bin]  = WidthTerm'(product_first >>> ProductShift);
    assign term_second[bin] = WidthTerm'(product_second >>> ProductShift);
    assign term_third[bin]  = WidthTerm'(product_third >>> ProductShift);
  end

  // Sum over the band edge
  for (genvar bin = 0; bin < Bins; bin++) begin : g_operand
    assign term[bin] = {term_third[bin], term_second[bin], term_first[bin]};
  end

  chd_tr_tree #(
      .Count  (Bins),
      .WidthIn(WidthTerm),
      .Sums   (3)
  ) u_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .valid_in (valid_s3),
      .operand  (term),
      .valid_out(sum_valid),
      .sum      (sum)
  );

  assign sum_first  = sum[0];
  assign sum_second = sum[1];
  assign sum_third  = sum[2];

  // Combine into the tone sum
  always_ff @(posedge clk) begin
    if (sum_valid) begin
      tone_re <= WidthTone'(sum_first) - WidthTone'(sum_third);
      tone_im <= WidthTone'(sum_first) + WidthTone'(sum_second);
    end
  end

endmodule
