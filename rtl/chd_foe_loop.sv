// Fine frequency loop filter

module chd_foe_loop
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic               enable,
    input  logic        [ 3:0] kp_shift,
    input  logic        [ 3:0] ki_shift,
    input  logic               slope_valid,
    input  logic signed [15:0] slope,
    input  logic               load,
    input  freq_t              load_value,
    output freq_t              freq
);

  localparam int ErrorShift = 8 - $clog2(SymbolsPerBeat);
  localparam int WideWidth = FreqWidth + 1;

  typedef logic signed [WideWidth-1:0] wide_t;

  localparam wide_t Maximum = wide_t'({1'b0, {(FreqWidth - 1) {1'b1}}});
  localparam wide_t Minimum = -wide_t'({1'b0, {(FreqWidth - 1) {1'b1}}}) - wide_t'(1);

  function automatic freq_t saturate(wide_t value);
    if (value > Maximum) begin
      return Maximum[FreqWidth-1:0];
    end else if (value < Minimum) begin
      return Minimum[FreqWidth-1:0];
    end
    return value[FreqWidth-1:0];
  endfunction

  // Scale slope to frequency error
  freq_t error;
  freq_t integral_step_q;
  freq_t proportional_step_q;
  logic  error_valid_q;

  assign error = freq_t'(slope) <<< ErrorShift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integral_step_q <= '0;
      proportional_step_q <= '0;
      error_valid_q <= 1'b0;
    end else if (clear) begin
      integral_step_q <= '0;
      proportional_step_q <= '0;
      error_valid_q <= 1'b0;
    end else begin
      error_valid_q <= slope_valid && enable;
      if (slope_valid) begin
        integral_step_q <= error >>> ki_shift;
        proportional_step_q <= error >>> kp_shift;
      end
    end
  end

  // Integral and proportional paths
  freq_t integral_q;
  freq_t proportional_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integral_q <= '0;
      proportional_q <= '0;
    end else if (clear) begin
      integral_q <= '0;
      proportional_q <= '0;
    end else if (load) begin
      integral_q <= load_value;
      proportional_q <= '0;
    end else begin
      if (!enable) begin
        proportional_q <= '0;
      end else if (error_valid_q) begin
        integral_q <= saturate(wide_t'(integral_q) + wide_t'(integral_step_q));
        proportional_q <= proportional_step_q;
      end
    end
  end

  // Frequency register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq <= '0;
    end else if (clear) begin
      freq <= '0;
    end else if (load) begin
      freq <= load_value;
    end else begin
      freq <= saturate(wide_t'(integral_q) + wide_t'(proportional_q));
    end
  end

endmodule
