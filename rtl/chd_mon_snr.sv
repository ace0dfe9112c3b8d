// Pilot SNR in decibels

module chd_mon_snr
  import chd_mon_log2_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        ctl_dp_reset,
    input  logic        noise_valid,
    input  logic [15:0] noise_variance,
    output logic [15:0] snr_db_q8
);

  localparam int InputWidth = 16;
  localparam int ExponentWidth = 4;
  localparam int LogWidth = ExponentWidth + Log2FractionBits;
  localparam int ProductWidth = LogWidth + 12;
  localparam int OutputShift = 2 * Log2FractionBits - 8;

  // 10 log10(2) in Q10 is 3083 = 2048 + 1024 + 8 + 2 + 1
  localparam logic [ProductWidth-1:0] FullScale = ProductWidth'(InputWidth * 3083) << Log2FractionBits;
  localparam logic [ProductWidth-1:0] Rounding = ProductWidth'(1) << (OutputShift - 1);

  // Find the leading one
  logic valid_s1;
  logic zero_s1;
  logic [ExponentWidth-1:0] exponent_s1;
  logic [InputWidth-1:0] value_s1;
  logic [ExponentWidth-1:0] exponent;

  always_comb begin
    exponent = '0;
    for (int bit_index = 0; bit_index < InputWidth; bit_index++) begin
      if (noise_variance[bit_index]) begin
        exponent = ExponentWidth'(bit_index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      zero_s1 <= 1'b0;
      exponent_s1 <= '0;
      value_s1 <= '0;
    end else begin
      valid_s1 <= noise_valid && !ctl_dp_reset;
      if (noise_valid) begin
        zero_s1 <= (noise_variance == '0);
        exponent_s1 <= exponent;
        value_s1 <= noise_variance;
      end
    end
  end

  // Normalize, look up fraction
  logic valid_s2;
  logic zero_s2;
  logic [LogWidth-1:0] log2_s2;
  logic [Log2MantissaBits-1:0] mantissa;

  assign mantissa = Log2MantissaBits'({value_s1, {Log2MantissaBits{1'b0}}} >> exponent_s1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      zero_s2  <= 1'b0;
      log2_s2  <= '0;
    end else begin
      valid_s2 <= valid_s1 && !ctl_dp_reset;
      if (valid_s1) begin
        zero_s2 <= zero_s1;
        log2_s2 <= {exponent_s1, Log2Fraction[mantissa]};
      end
    end
  end

  // Scale by 10 log10(2)
  logic valid_s3;
  logic zero_s3;
  logic [ProductWidth-1:0] high_s3;
  logic [ProductWidth-1:0] low_s3;
  logic [ProductWidth-1:0] log2_wide;

  assign log2_wide = ProductWidth'(log2_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      zero_s3  <= 1'b0;
      high_s3  <= '0;
      low_s3   <= '0;
    end else begin
      valid_s3 <= valid_s2 && !ctl_dp_reset;
      if (valid_s2) begin
        zero_s3 <= zero_s2;
        high_s3 <= (log2_wide << 11) + (log2_wide << 10);
        low_s3  <= (log2_wide << 3) + (log2_wide << 1) + log2_wide;
      end
    end
  end

  logic valid_s4;
  logic zero_s4;
  logic [ProductWidth-1:0] noise_db_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
      zero_s4 <= 1'b0;
      noise_db_s4 <= '0;
    end else begin
      valid_s4 <= valid_s3 && !ctl_dp_reset;
      if (valid_s3) begin
        zero_s4 <= zero_s3;
        noise_db_s4 <= high_s3 + low_s3;
      end
    end
  end

  // Subtract from full scale
  logic [15:0] snr_db;

  assign snr_db = 16'((FullScale - noise_db_s4 + Rounding) >> OutputShift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_db_q8 <= '0;
    end else if (ctl_dp_reset) begin
      snr_db_q8 <= '0;
    end else if (valid_s4) begin
      snr_db_q8 <= zero_s4 ? '1 : snr_db;
    end
  end

endmodule
