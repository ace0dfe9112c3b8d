// Godard timing detector

module chd_tr_detect
  import chd_pkg::*;
#(
    parameter int Bins = 6,
    localparam int ProductShift = 6,
    localparam int WidthTone = 2 * SpectrumWidth + 2 - ProductShift + $clog2(Bins) + 1,
    localparam int WidthExponent = $clog2(WidthTone),
    localparam int WidthMantissa = 15,
    localparam int WidthPre = WidthMantissa + 1,
    localparam int WidthProduct = WidthPre + WidthMantissa,
    localparam int WidthDet = 32,
    localparam int WidthLog = 7,
    localparam int LogFracBits = 16,
    localparam int WidthError = 18,
    localparam int ErrorFracBits = 14,
    localparam int WidthRotation = 16
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      clear,
    input  logic        [              3:0]           metric_shift,
    input  logic                                      edge_valid,
    input  spectrum_t   [         Pols-1:0][Bins-1:0] edge_low,
    input  spectrum_t   [         Pols-1:0][Bins-1:0] edge_high,
    output logic                                      error_valid,
    output logic signed [   WidthError-1:0]           error,
    output logic signed [   WidthError-1:0]           error_real,
    output metric_t                                   metric,
    output logic                                      metric_valid,
    output logic                                      rotation_valid,
    output logic signed [WidthRotation-1:0]           rotation_re,
    output logic signed [WidthRotation-1:0]           rotation_im
);

  localparam int PairXx = 0;
  localparam int PairXy = 1;
  localparam int PairYx = 2;
  localparam int PairYy = 3;
  localparam int Pairs = 4;
  localparam int ErrorMax = 2 ** (WidthError - 1) - 1;
  localparam int WidthScaled = WidthDet + ErrorFracBits;

  logic [Pairs-1:0] pair_valid;
  logic tone_valid;
  logic signed [Pairs-1:0][WidthTone-1:0] tone_re;
  logic signed [Pairs-1:0][WidthTone-1:0] tone_im;

  logic valid_exponent_s1;
  logic valid_shift_s2;
  logic valid_multiply_s3;
  logic valid_multiply_s4;
  logic valid_det_s5;
  logic valid_magnitude_s6;
  logic valid_log_s7;

  // Sum the pair tones
  for (genvar pair = 0; pair < Pairs; pair++) begin : g_pair
    localparam int PolLow = (pair == PairXx || pair == PairXy) ? PolX : PolY;
    localparam int PolHigh = (pair == PairXx || pair == PairYx) ? PolX : PolY;

    chd_tr_pair #(
        .Bins        (Bins),
        .ProductShift(ProductShift)
    ) u_pair (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (clear),
        .valid_in (edge_valid),
        .low      (edge_low[PolLow]),
        .high     (edge_high[PolHigh]),
        .valid_out(pair_valid[pair]),
        .tone_re  (tone_re[pair]),
        .tone_im  (tone_im[pair])
    );
  end

  assign tone_valid = &pair_valid;

  // Track valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_exponent_s1 <= 1'b0;
      valid_shift_s2 <= 1'b0;
      valid_multiply_s3 <= 1'b0;
      valid_multiply_s4 <= 1'b0;
      valid_det_s5 <= 1'b0;
      valid_magnitude_s6 <= 1'b0;
      valid_log_s7 <= 1'b0;
    end else begin
      valid_exponent_s1 <= tone_valid && !clear;
      valid_shift_s2 <= valid_exponent_s1 && !clear;
      valid_multiply_s3 <= valid_shift_s2 && !clear;
      valid_multiply_s4 <= valid_multiply_s3 && !clear;
      valid_det_s5 <= valid_multiply_s4 && !clear;
      valid_magnitude_s6 <= valid_det_s5 && !clear;
      valid_log_s7 <= valid_magnitude_s6 && !clear;
    end
  end

  // Find M's block exponent
  logic [WidthTone-1:0] tone_or;
  logic [WidthExponent-1:0] tone_lead;
  logic tone_any;
  logic [WidthExponent-1:0] exponent;

  always_comb begin
    tone_or = '0;
    for (int pair = 0; pair < Pairs; pair++) begin
      tone_or |= tone_re[pair] ^ {WidthTone{tone_re[pair][WidthTone-1]}};
      tone_or |= tone_im[pair] ^ {WidthTone{tone_im[pair][WidthTone-1]}};
    end
    tone_lead = '0;
    tone_any  = 1'b0;
    for (int bit_index = 0; bit_index < WidthTone; bit_index++) begin
      if (tone_or[bit_index]) begin
        tone_lead = WidthExponent'(bit_index);
        tone_any  = 1'b1;
      end
    end
    exponent = '0;
    if (tone_any && tone_lead > WidthExponent'(WidthMantissa - 2)) begin
      exponent = tone_lead - WidthExponent'(WidthMantissa - 2);
    end
  end

  // Shift by the whole eights of the exponent here, where the exponent leaves time, and by
  // the rest in the next stage ahead of the pre-adds.
  localparam int FineBits = 3;

  logic [WidthExponent-1:0] coarse;
  logic signed [Pairs-1:0][WidthTone-1:0] tone_re_s1;
  logic signed [Pairs-1:0][WidthTone-1:0] tone_im_s1;
  logic [WidthExponent-1:0] exponent_s1;

  assign coarse = {exponent[WidthExponent-1:FineBits], FineBits'(0)};

  always_ff @(posedge clk) begin
    if (tone_valid) begin
      for (int pair = 0; pair < Pairs; pair++) begin
        tone_re_s1[pair] <= $signed(tone_re[pair]) >>> coarse;
        tone_im_s1[pair] <= $signed(tone_im[pair]) >>> coarse;
      end
      exponent_s1 <= exponent;
    end
  end

  // Shift mantissas
  logic signed [Pairs-1:0][WidthMantissa-1:0] mantissa_re;
  logic signed [Pairs-1:0][WidthMantissa-1:0] mantissa_im;

  always_comb begin
    for (int pair = 0; pair < Pairs; pair++) begin
      mantissa_re[pair] = WidthMantissa'($signed(tone_re_s1[pair]) >>> exponent_s1[FineBits-1:0]);
      mantissa_im[pair] = WidthMantissa'($signed(tone_im_s1[pair]) >>> exponent_s1[FineBits-1:0]);
    end
  end

  // Pre-add for Mxx*Myy and Mxy*Myx, k1 = c(a+b), k2 = a(d-c), k3 = b(c+d)
  logic signed [1:0][WidthPre-1:0] pre_first_s2;
  logic signed [1:0][WidthPre-1:0] pre_second_s2;
  logic signed [1:0][WidthPre-1:0] pre_third_s2;
  logic signed [1:0][WidthMantissa-1:0] factor_first_s2;
  logic signed [1:0][WidthMantissa-1:0] factor_second_s2;
  logic signed [1:0][WidthMantissa-1:0] factor_third_s2;
  logic [WidthExponent:0] exponent_double_s2;

  for (genvar term = 0; term < 2; term++) begin : g_pre
    localparam int Left = (term == 0) ? PairXx : PairXy;
    localparam int Right = (term == 0) ? PairYy : PairYx;

    always_ff @(posedge clk) begin
      if (valid_exponent_s1) begin
        pre_first_s2[term] <= WidthPre'($signed(
            mantissa_re[Left]
        )) + WidthPre'($signed(
            mantissa_im[Left]
        ));
        pre_second_s2[term] <= WidthPre'($signed(
            mantissa_im[Right]
        )) - WidthPre'($signed(
            mantissa_re[Right]
        ));
        pre_third_s2[term] <= WidthPre'($signed(
            mantissa_re[Right]
        )) + WidthPre'($signed(
            mantissa_im[Right]
        ));
        factor_first_s2[term] <= mantissa_re[Right];
        factor_second_s2[term] <= mantissa_re[Left];
        factor_third_s2[term] <= mantissa_im[Left];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_exponent_s1) begin
      exponent_double_s2 <= {exponent_s1, 1'b0};
    end
  end

  logic signed [1:0][WidthProduct-1:0] product_first_s4;
  logic signed [1:0][WidthProduct-1:0] product_second_s4;
  logic signed [1:0][WidthProduct-1:0] product_third_s4;

  for (genvar term = 0; term < 2; term++) begin : g_term
    chd_tr_mul #(
        .WidthA(WidthPre),
        .WidthB(WidthMantissa)
    ) u_mul_first (
        .clk       (clk),
        .enable_s1 (valid_shift_s2),
        .enable_s2 (valid_multiply_s3),
        .operand_a (pre_first_s2[term]),
        .operand_b (factor_first_s2[term]),
        .product_s2(product_first_s4[term])
    );

    chd_tr_mul #(
        .WidthA(WidthPre),
        .WidthB(WidthMantissa)
    ) u_mul_second (
        .clk       (clk),
        .enable_s1 (valid_shift_s2),
        .enable_s2 (valid_multiply_s3),
        .operand_a (pre_second_s2[term]),
        .operand_b (factor_second_s2[term]),
        .product_s2(product_second_s4[term])
    );

    chd_tr_mul #(
        .WidthA(WidthPre),
        .WidthB(WidthMantissa)
    ) u_mul_third (
        .clk       (clk),
        .enable_s1 (valid_shift_s2),
        .enable_s2 (valid_multiply_s3),
        .operand_a (pre_third_s2[term]),
        .operand_b (factor_third_s2[term]),
        .product_s2(product_third_s4[term])
    );
  end

  logic [WidthExponent:0] exponent_double_s3;
  logic [WidthExponent:0] exponent_double_s4;
  logic [WidthExponent:0] exponent_double_s5;
  logic [WidthExponent:0] exponent_double_s6;
  logic [WidthExponent:0] exponent_double_s7;

  always_ff @(posedge clk) begin
    if (valid_shift_s2) exponent_double_s3 <= exponent_double_s2;
    if (valid_multiply_s3) exponent_double_s4 <= exponent_double_s3;
    if (valid_multiply_s4) exponent_double_s5 <= exponent_double_s4;
    if (valid_det_s5) exponent_double_s6 <= exponent_double_s5;
    if (valid_magnitude_s6) exponent_double_s7 <= exponent_double_s6;
  end

  // Sum the determinant
  logic signed [WidthDet-1:0] det_re_s5;
  logic signed [WidthDet-1:0] det_im_s5;

  always_ff @(posedge clk) begin
    if (valid_multiply_s4) begin
      det_re_s5 <= WidthDet'($signed(
          product_first_s4[0]
      )) - WidthDet'($signed(
          product_third_s4[0]
      )) - WidthDet'($signed(
          product_first_s4[1]
      )) + WidthDet'($signed(
          product_third_s4[1]
      ));
      det_im_s5 <= WidthDet'($signed(
          product_first_s4[0]
      )) + WidthDet'($signed(
          product_second_s4[0]
      )) - WidthDet'($signed(
          product_first_s4[1]
      )) - WidthDet'($signed(
          product_second_s4[1]
      ));
    end
  end

  // Take larger part as magnitude
  logic [WidthDet-2:0] magnitude_re;
  logic [WidthDet-2:0] magnitude_im;
  logic [WidthDet-2:0] magnitude_s6;
  logic signed [WidthDet-1:0] det_re_s6;
  logic signed [WidthDet-1:0] det_im_s6;

  assign magnitude_re = (WidthDet - 1)'(det_re_s5 ^ {WidthDet{det_re_s5[WidthDet-1]}});
  assign magnitude_im = (WidthDet - 1)'(det_im_s5 ^ {WidthDet{det_im_s5[WidthDet-1]}});

  always_ff @(posedge clk) begin
    if (valid_det_s5) begin
      magnitude_s6 <= (magnitude_re > magnitude_im) ? magnitude_re : magnitude_im;
      det_re_s6 <= det_re_s5;
      det_im_s6 <= det_im_s5;
    end
  end

  // Take log2 and determinant
  localparam int WidthLead = $clog2(WidthDet);
  logic [WidthLead-1:0] lead;
  // Normalizing shifts keep only the bits below the leading one
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WidthDet-2:0] normalized;
  logic signed [2*WidthDet-2:0] scaled_re;
  logic signed [2*WidthDet-2:0] scaled_im;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LogFracBits-1:0] log_fraction;
  logic [MetricWidth-1:0] log_magnitude;

  always_comb begin
    lead = '0;
    for (int bit_index = 0; bit_index < WidthDet - 1; bit_index++) begin
      if (magnitude_s6[bit_index]) begin
        lead = WidthLead'(bit_index);
      end
    end
    normalized = magnitude_s6 << (WidthLead'(WidthDet - 2) - lead);
    log_fraction = normalized[WidthDet-3-:LogFracBits];
    scaled_re = ((2 * WidthDet - 1)'(det_re_s6) <<< (WidthLead'(WidthDet - 2) - lead)) >>> 16;
    scaled_im = ((2 * WidthDet - 1)'(det_im_s6) <<< (WidthLead'(WidthDet - 2) - lead)) >>> 16;
    log_magnitude = '0;
    if (magnitude_s6 != '0) begin
      log_magnitude = {
        (MetricWidth - LogFracBits)'(lead) + (MetricWidth - LogFracBits)'(exponent_double_s6),
        log_fraction
      };
    end
  end

  logic [MetricWidth-1:0] log_magnitude_s7;
  logic signed [WidthDet-1:0] det_im_s7;

  always_ff @(posedge clk) begin
    if (valid_magnitude_s6) begin
      log_magnitude_s7 <= log_magnitude;
      det_im_s7 <= det_im_s6;
      rotation_re <= (magnitude_s6 != '0) ? WidthRotation'(scaled_re) : '0;
      rotation_im <= (magnitude_s6 != '0) ? WidthRotation'(scaled_im) : '0;
    end
  end

  // Flag rotation samples
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotation_valid <= 1'b0;
    end else begin
      rotation_valid <= valid_magnitude_s6 && !clear;
    end
  end

  // Average the log magnitude
  metric_t average_q;
  logic average_loaded_q;
  logic [15:0] average_count_q;
  metric_t average_next;

  assign average_next = average_q + (log_magnitude_s7 >> metric_shift) - (average_q >> metric_shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      average_q <= '0;
      average_loaded_q <= 1'b0;
      average_count_q <= '0;
    end else if (clear) begin
      average_q <= '0;
      average_loaded_q <= 1'b0;
      average_count_q <= '0;
    end else if (valid_log_s7) begin
      average_q <= average_loaded_q ? average_next : log_magnitude_s7;
      average_loaded_q <= 1'b1;
      if (average_count_q != '1) begin
        average_count_q <= average_count_q + 16'd1;
      end
    end
  end

  assign metric = average_q;
  assign metric_valid = average_count_q >= (16'd1 << metric_shift);

  // Normalize by average's integer
  logic [WidthLog-1:0] average_integer;
  logic signed [WidthLog+1:0] error_shift_signed;
  logic [5:0] error_shift;

  always_comb begin
    average_integer = average_q[LogFracBits+:WidthLog];
    error_shift_signed = $signed({2'b00, average_integer}) - $signed({3'b000, exponent_double_s7});
    if (error_shift_signed < 0) begin
      error_shift = '0;
    end else if (error_shift_signed > 63) begin
      error_shift = 6'd63;
    end else begin
      error_shift = error_shift_signed[5:0];
    end
  end

  function automatic logic signed [WidthError-1:0] normalize(logic signed [WidthDet-1:0] value,
                                                             logic [5:0] shift);
    logic signed [WidthScaled-1:0] scaled;
    scaled = (WidthScaled'(value) <<< ErrorFracBits) >>> shift;
    if (scaled > $signed(WidthScaled'(ErrorMax))) begin
      return WidthError'(ErrorMax);
    end else if (scaled < -$signed(WidthScaled'(ErrorMax))) begin
      return -WidthError'(ErrorMax);
    end
    return WidthError'(scaled);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid <= 1'b0;
    end else begin
      error_valid <= valid_log_s7 && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_log_s7) begin
      error <= normalize(det_im_s7, error_shift);
      error_real <= WidthError'(rotation_re);
    end
  end

endmodule
