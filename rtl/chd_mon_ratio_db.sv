// Input SNR in decibels from the band totals

module chd_mon_ratio_db
  import chd_mon_log2_pkg::*;
#(
    localparam int TotalWidth = 32
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  ctl_dp_reset,
    input  logic                  total_valid,
    input  logic [TotalWidth-1:0] power_total,
    input  logic [TotalWidth-1:0] noise_total,
    output logic [          15:0] snr_db_q8
);

  localparam int ExponentWidth = $clog2(TotalWidth);
  localparam int LogWidth = ExponentWidth + Log2FractionBits;
  localparam int DifferenceWidth = LogWidth + 2;
  localparam int ProductWidth = DifferenceWidth + 12;
  localparam int OutputShift = 2 * Log2FractionBits - 8;
  localparam int Stages = 6;

  // Es/N0 is twice the ratio of signal power to the noise power of one lane
  localparam logic signed [DifferenceWidth-1:0] RatioOffset = DifferenceWidth'(1 << Log2FractionBits);
  localparam logic signed [ProductWidth-1:0] Rounding = ProductWidth'(1) << (OutputShift - 1);

  // Track valid totals through the stages
  logic [Stages-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (ctl_dp_reset) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], total_valid};
    end
  end

  // Subtract noise from power
  logic positive_s1;
  logic zero_noise_s1;
  logic [TotalWidth-1:0] signal_s1;
  logic [TotalWidth-1:0] noise_s1;
  logic [TotalWidth:0] difference;

  assign difference = {1'b0, power_total} - {1'b0, noise_total};

  always_ff @(posedge clk) begin
    if (total_valid) begin
      positive_s1 <= !difference[TotalWidth] && difference != '0;
      zero_noise_s1 <= noise_total == '0;
      signal_s1 <= difference[TotalWidth-1:0];
      noise_s1 <= noise_total;
    end
  end

  // Find leading ones
  logic positive_s2;
  logic zero_noise_s2;
  logic [TotalWidth-1:0] signal_s2;
  logic [TotalWidth-1:0] noise_s2;
  logic [ExponentWidth-1:0] signal_exponent_s2;
  logic [ExponentWidth-1:0] noise_exponent_s2;
  logic [ExponentWidth-1:0] signal_exponent;
  logic [ExponentWidth-1:0] noise_exponent;

  always_comb begin
    signal_exponent = '0;
    noise_exponent  = '0;
    for (int bit_index = 0; bit_index < TotalWidth; bit_index++) begin
      if (signal_s1[bit_index]) begin
        signal_exponent = ExponentWidth'(bit_index);
      end
      if (noise_s1[bit_index]) begin
        noise_exponent = ExponentWidth'(bit_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      positive_s2 <= positive_s1;
      zero_noise_s2 <= zero_noise_s1;
      signal_s2 <= signal_s1;
      noise_s2 <= noise_s1;
      signal_exponent_s2 <= signal_exponent;
      noise_exponent_s2 <= noise_exponent;
    end
  end

  // Normalize, look up fractions
  logic positive_s3;
  logic zero_noise_s3;
  logic [LogWidth-1:0] signal_log2_s3;
  logic [LogWidth-1:0] noise_log2_s3;
  logic [Log2MantissaBits-1:0] signal_mantissa;
  logic [Log2MantissaBits-1:0] noise_mantissa;

  assign signal_mantissa = Log2MantissaBits'({signal_s2, {Log2MantissaBits{1'b0}}} >> signal_exponent_s2);
  assign noise_mantissa = Log2MantissaBits'({noise_s2, {Log2MantissaBits{1'b0}}} >> noise_exponent_s2);

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      positive_s3 <= positive_s2;
      zero_noise_s3 <= zero_noise_s2;
      signal_log2_s3 <= {signal_exponent_s2, Log2Fraction[signal_mantissa]};
      noise_log2_s3 <= {noise_exponent_s2, Log2Fraction[noise_mantissa]};
    end
  end

  // Take the log ratio
  logic positive_s4;
  logic zero_noise_s4;
  logic signed [DifferenceWidth-1:0] ratio_log2_s4;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      positive_s4 <= positive_s3;
      zero_noise_s4 <= zero_noise_s3;
      ratio_log2_s4 <= DifferenceWidth'(signal_log2_s3) - DifferenceWidth'(noise_log2_s3) + RatioOffset;
    end
  end

  // Scale by 10 log10(2)
  logic positive_s5;
  logic zero_noise_s5;
  logic signed [ProductWidth-1:0] high_s5;
  logic signed [ProductWidth-1:0] low_s5;
  logic signed [ProductWidth-1:0] ratio_wide;

  assign ratio_wide = ProductWidth'(ratio_log2_s4);

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      positive_s5 <= positive_s4 && (zero_noise_s4 || ratio_log2_s4 > 0);
      zero_noise_s5 <= zero_noise_s4;
      high_s5 <= (ratio_wide <<< 11) + (ratio_wide <<< 10);
      low_s5 <= (ratio_wide <<< 3) + (ratio_wide <<< 1) + ratio_wide;
    end
  end

  logic positive_s6;
  logic zero_noise_s6;
  logic signed [ProductWidth-1:0] snr_s6;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      positive_s6 <= positive_s5;
      zero_noise_s6 <= zero_noise_s5;
      snr_s6 <= high_s5 + low_s5 + Rounding;
    end
  end

  // Hold until next total
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_db_q8 <= '0;
    end else if (ctl_dp_reset) begin
      snr_db_q8 <= '0;
    end else if (valid_q[5]) begin
      if (!positive_s6) begin
        snr_db_q8 <= '0;
      end else if (zero_noise_s6) begin
        snr_db_q8 <= '1;
      end else begin
        snr_db_q8 <= 16'(snr_s6 >>> OutputShift);
      end
    end
  end

endmodule
