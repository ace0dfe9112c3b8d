// Front-end internal types

package chd_fe_pkg;

  localparam int FeDataWidth = 12;
  localparam int FeCoefWidth = 10;
  localparam int FeProductWidth = FeDataWidth + FeCoefWidth;
  localparam int FeLowBits = 6;

  typedef logic signed [FeDataWidth-1:0] fe_data_t;
  typedef logic signed [10:0] fe_level_t;
  typedef logic signed [FeProductWidth-1:0] fe_product_t;
  typedef logic signed [FeDataWidth-FeLowBits+FeCoefWidth-1:0] fe_high_t;
  typedef logic signed [FeLowBits+FeCoefWidth:0] fe_low_t;
  typedef logic signed [FeProductWidth:0] fe_pair_t;
  typedef logic signed [FeProductWidth+1:0] fe_quad_t;

  // Clamp to data range
  function automatic fe_data_t fe_saturate(input logic signed [31:0] value);
    if (value > 32'sd2047) begin
      return 12'sd2047;
    end else if (value < -32'sd2048) begin
      return -12'sd2048;
    end
    return FeDataWidth'(value);
  endfunction

endpackage
