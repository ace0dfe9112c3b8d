// Coarse frequency estimator

module chd_foe_coarse
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  clear,
    input  logic                                  start,
    input  mode_t                                 mode,
    input  logic   [     3:0]                     beats_log2,
    input  logic                                  polar_valid,
    input  polar_t [Pols-1:0][SymbolsPerBeat-1:0] polar,
    output logic                                  estimate_valid,
    output freq_t                                 estimate
);

  localparam int P = SymbolsPerBeat;
  localparam int Terms = Pols * P;
  localparam int Levels = $clog2(Terms);
  localparam int PhasorWidth = 10;
  localparam int PhasorAmplitude = 511;
  localparam int TableBits = 8;
  localparam int SumWidth = PhasorWidth + Levels;
  localparam int SumShift = (Levels > 4) ? Levels - 4 : 0;
  localparam int AccWidth = 30;
  localparam int LowWidth = 15;
  localparam int AngleInputWidth = 14;
  localparam int AngleWidth = 20;
  localparam int CountWidth = 15;
  localparam int MaxLog2 = 15;
  localparam int InnerLimit = 586;
  localparam int OuterLimit = 948;

  typedef logic signed [PhasorWidth-1:0] phasor_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [AccWidth-1:0] acc_t;
  typedef logic [AngleInputWidth-1:0] threshold_t;

  // Entry k stands for the differences 16k to 16k + 12, which are multiples of four, and
  // sits at their centre 16k + 6 so that the table adds no bias to the estimate
  function automatic phasor_t table_cos(int index);
    real angle;
    angle = 2.0 * 3.14159265358979323846 * (index + 0.375) / (2.0 ** TableBits);
    return phasor_t'($rtoi($floor(PhasorAmplitude * $cos(angle) + 0.5)));
  endfunction

  function automatic phasor_t table_sin(int index);
    real angle;
    angle = 2.0 * 3.14159265358979323846 * (index + 0.375) / (2.0 ** TableBits);
    return phasor_t'($rtoi($floor(PhasorAmplitude * $sin(angle) + 0.5)));
  endfunction

  function automatic logic ring_usable(logic [MagWidth-1:0] mag);
    return (mag < MagWidth'(InnerLimit)) || (mag > MagWidth'(OuterLimit));
  endfunction

  // Phasor tables
  phasor_t cos_table[1<<TableBits];
  phasor_t sin_table[1<<TableBits];

  for (genvar index = 0; index < (1 << TableBits); index++) begin : g_table
    assign cos_table[index] = table_cos(index);
    assign sin_table[index] = table_sin(index);
  end

  // Differences of consecutive phases
  phase_t [Pols-1:0] last_phase_q;
  logic [Pols-1:0] last_usable_q;
  phase_t [Terms-1:0] delta_q;
  logic [Terms-1:0] usable_q;
  logic diff_valid_q;

  for (genvar pol = 0; pol < Pols; pol++) begin : g_pol
    for (genvar n = 0; n < P; n++) begin : g_symbol
      phase_t previous_phase;
      logic   previous_usable;
      logic   usable;

      if (n == 0) begin : g_first
        assign previous_phase  = last_phase_q[pol];
        assign previous_usable = last_usable_q[pol];
      end else begin : g_next
        assign previous_phase  = polar[pol][n-1].phase;
        assign previous_usable = ring_usable(polar[pol][n-1].mag);
      end

      assign usable = (mode == ModeQpsk) || (ring_usable(polar[pol][n].mag) && previous_usable);

      always_ff @(posedge clk) begin
        if (polar_valid) begin
          delta_q[pol*P+n]  <= (polar[pol][n].phase - previous_phase) << 2;
          usable_q[pol*P+n] <= usable;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_phase_q[pol]  <= '0;
        last_usable_q[pol] <= 1'b1;
      end else if (polar_valid) begin
        last_phase_q[pol]  <= polar[pol][P-1].phase;
        last_usable_q[pol] <= ring_usable(polar[pol][P-1].mag);
      end
    end
  end

  // Look up the unit phasors
  sum_t [Levels:0][Terms-1:0] tree_x_q;
  sum_t [Levels:0][Terms-1:0] tree_y_q;
  logic [Levels:0] tree_valid_q;

  for (genvar term = 0; term < Terms; term++) begin : g_phasor
    logic [TableBits-1:0] index;

    assign index = delta_q[term][PhaseWidth-1-:TableBits];

    always_ff @(posedge clk) begin
      tree_x_q[0][term] <= usable_q[term] ? sum_t'(cos_table[index]) : '0;
      tree_y_q[0][term] <= usable_q[term] ? sum_t'(sin_table[index]) : '0;
    end
  end

  // Sum the beat
  for (genvar level = 1; level <= Levels; level++) begin : g_level
    for (genvar term = 0; term < (Terms >> level); term++) begin : g_term
      always_ff @(posedge clk) begin
        tree_x_q[level][term] <= tree_x_q[level-1][2*term] + tree_x_q[level-1][2*term+1];
        tree_y_q[level][term] <= tree_y_q[level-1][2*term] + tree_y_q[level-1][2*term+1];
      end
    end
    for (genvar term = Terms >> level; term < Terms; term++) begin : g_unused
      assign tree_x_q[level][term] = '0;
      assign tree_y_q[level][term] = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_valid_q <= 1'b0;
      tree_valid_q <= '0;
    end else if (clear) begin
      diff_valid_q <= 1'b0;
      tree_valid_q <= '0;
    end else begin
      diff_valid_q <= polar_valid;
      tree_valid_q <= {tree_valid_q[Levels-1:0], diff_valid_q};
    end
  end

  // Accumulate over the window in two halves. The carry out of the low half is
  // added to the high half one cycle later to keep each carry chain at 15 bits.
  typedef logic [LowWidth-1:0] low_t;
  typedef logic signed [AccWidth-LowWidth-1:0] high_t;

  low_t acc_x_low_q;
  low_t acc_y_low_q;
  high_t acc_x_high_q;
  high_t acc_y_high_q;
  logic carry_x_q;
  logic carry_y_q;
  logic collecting_q;
  logic restart_q;
  logic [CountWidth-1:0] beat_count_q;
  logic [3:0] window_log2_q;
  logic [3:0] full_log2_q;
  logic window_full_q;
  logic [CountWidth-1:0] last_count;
  logic adding;
  logic window_end;
  logic accept;
  acc_t beat_x;
  acc_t beat_y;
  sum_t beat_x_scaled;
  sum_t beat_y_scaled;
  low_t base_x_low;
  low_t base_y_low;
  high_t base_x_high;
  high_t base_y_high;
  logic base_x_carry;
  logic base_y_carry;
  logic [LowWidth:0] low_x_sum;
  logic [LowWidth:0] low_y_sum;

  assign last_count = ~({CountWidth{1'b1}} << window_log2_q);
  assign beat_x_scaled = tree_x_q[Levels][0] >>> SumShift;
  assign beat_y_scaled = tree_y_q[Levels][0] >>> SumShift;
  assign beat_x = acc_t'(beat_x_scaled);
  assign beat_y = acc_t'(beat_y_scaled);
  assign adding = collecting_q && tree_valid_q[Levels];
  assign window_end = adding && (beat_count_q == last_count);

  // Start from zero on the cycle after the longest window has ended
  assign base_x_low = restart_q ? '0 : acc_x_low_q;
  assign base_y_low = restart_q ? '0 : acc_y_low_q;
  assign base_x_high = restart_q ? '0 : acc_x_high_q;
  assign base_y_high = restart_q ? '0 : acc_y_high_q;
  assign base_x_carry = carry_x_q && !restart_q;
  assign base_y_carry = carry_y_q && !restart_q;
  assign low_x_sum = {1'b0, base_x_low} + {1'b0, beat_x[LowWidth-1:0]};
  assign low_y_sum = {1'b0, base_y_low} + {1'b0, beat_y[LowWidth-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_x_low_q <= '0;
      acc_y_low_q <= '0;
      acc_x_high_q <= '0;
      acc_y_high_q <= '0;
      carry_x_q <= 1'b0;
      carry_y_q <= 1'b0;
      collecting_q <= 1'b0;
      restart_q <= 1'b0;
      beat_count_q <= '0;
      window_log2_q <= '0;
      window_full_q <= 1'b0;
    end else if (clear || start || accept) begin
      acc_x_low_q <= '0;
      acc_y_low_q <= '0;
      acc_x_high_q <= '0;
      acc_y_high_q <= '0;
      carry_x_q <= 1'b0;
      carry_y_q <= 1'b0;
      collecting_q <= start && !clear;
      restart_q <= 1'b0;
      beat_count_q <= '0;
      window_log2_q <= beats_log2;
      window_full_q <= 1'b0;
    end else begin
      window_full_q <= window_end;
      restart_q <= window_end && (window_log2_q == 4'(MaxLog2));
      acc_x_high_q <= base_x_high + (adding ? high_t'(beat_x >>> LowWidth) : '0)
          + high_t'(base_x_carry);
      acc_y_high_q <= base_y_high + (adding ? high_t'(beat_y >>> LowWidth) : '0)
          + high_t'(base_y_carry);
      carry_x_q <= adding && low_x_sum[LowWidth];
      carry_y_q <= adding && low_y_sum[LowWidth];
      if (adding) begin
        acc_x_low_q  <= low_x_sum[LowWidth-1:0];
        acc_y_low_q  <= low_y_sum[LowWidth-1:0];
        beat_count_q <= beat_count_q + CountWidth'(1);
      end else if (restart_q) begin
        acc_x_low_q <= '0;
        acc_y_low_q <= '0;
      end

      // Double the window, or go back to the shortest after the longest
      if (window_end) begin
        window_log2_q <= (window_log2_q == 4'(MaxLog2)) ? beats_log2 : window_log2_q + 4'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (window_end) begin
      full_log2_q <= window_log2_q;
    end
  end

  // Normalize by window length
  logic norm_valid_q;
  logic signed [AngleInputWidth-1:0] norm_x_q;
  logic signed [AngleInputWidth-1:0] norm_y_q;
  logic [3:0] norm_log2_q;
  acc_t acc_x;
  acc_t acc_y;

  assign acc_x = {acc_x_high_q + high_t'(carry_x_q), acc_x_low_q};
  assign acc_y = {acc_y_high_q + high_t'(carry_y_q), acc_y_low_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_q <= 1'b0;
    end else begin
      norm_valid_q <= window_full_q && !clear && !start && !accept;
    end
  end

  always_ff @(posedge clk) begin
    if (window_full_q) begin
      norm_x_q <= AngleInputWidth'(acc_x >>> full_log2_q);
      norm_y_q <= AngleInputWidth'(acc_y >>> full_log2_q);
      norm_log2_q <= full_log2_q;
    end
  end

  // Angle and magnitude of the summed phasor
  logic angle_valid;
  logic [AngleWidth-1:0] angle;
  logic signed [AngleInputWidth-1:0] angle_magnitude;
  logic signed [AngleInputWidth-1:0] angle_residual;
  logic [3:0] angle_log2;

  chd_cordic #(
      .Vectoring (1'b1),
      .Width     (AngleInputWidth),
      .Stages    (20),
      .PhaseWidth(AngleWidth),
      .Guard     (8),
      .AngleGuard(4),
      .Compensate(1'b0),
      .SideWidth (4)
  ) u_angle (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (clear || start || accept),
      .in_valid (norm_valid_q),
      .in_x     (norm_x_q),
      .in_y     (norm_y_q),
      .in_z     ('0),
      .in_side  (norm_log2_q),
      .out_valid(angle_valid),
      .out_x    (angle_magnitude),
      .out_y    (angle_residual),
      .out_z    (angle),
      .out_side (angle_log2)
  );

  // Acceptance thresholds by window length
  threshold_t threshold_table[MaxLog2+1];

  for (genvar log2 = 0; log2 <= MaxLog2; log2++) begin : g_threshold
    assign threshold_table[log2] = foe_coarse_threshold(P, log2);
  end

  // Compare the magnitude with the threshold of its window
  logic result_valid_q;
  logic result_pass_q;
  logic [AngleWidth-1:0] result_angle_q;
  logic angle_pass;

  assign angle_pass = !angle_magnitude[AngleInputWidth-1]
      && (threshold_t'(angle_magnitude) >= threshold_table[angle_log2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= angle_valid && !clear && !start && !accept;
    end
  end

  always_ff @(posedge clk) begin
    if (angle_valid) begin
      result_pass_q  <= angle_pass;
      result_angle_q <= angle;
    end
  end

  // Take the first window that passes and drop the longer ones behind it
  assign accept = result_valid_q && result_pass_q;

  // Quarter the fourth-power angle
  assign estimate_valid = accept && !clear && !start;
  assign estimate = freq_t'($signed(result_angle_q)) <<< 2;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the angle and the magnitude of the coarse sum are needed
  logic unused_angle;
  assign unused_angle = ^angle_residual;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
