// Carrier phase recovery for one polarization

module chd_cpr_pol
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16,
    localparam int Blocks = SymbolsPerBeat / 8,
    localparam int AdvanceWidth = 14 + $clog2(Blocks)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             flush,
    input  logic                             clear,
    input  mode_t                            mode,
    input  logic                             in_valid,
    input  polar_t      [SymbolsPerBeat-1:0] in_polar,
    output logic                             release_beat,
    output logic                             slope_valid,
    output logic signed [  AdvanceWidth-1:0] advance,
    output logic                             out_valid,
    output symbol_t     [SymbolsPerBeat-1:0] out_symbol,
    output logic        [        Blocks-1:0] out_marginal
);

  localparam int P = SymbolsPerBeat;
  localparam int Quarters = P / 4;
  localparam int PhasorWidth = 10;
  localparam int PhasorInput = 291;
  localparam int QuarterWidth = 12;
  localparam int WindowWidth = 15;
  localparam int AngleWidth = 16;
  localparam int EstimateWidth = 14;
  localparam int OutWidth = EqWidth + 1;
  localparam int InnerLimit = 586;
  localparam int OuterLimit = 948;
  localparam int PolarBits = $bits(polar_t);
  localparam int Levels = $clog2(Blocks);
  localparam int SymbolDelay = 3 + 16 + 1 + Levels + 1;
  localparam int EstimateDelay = 14 + 3 + 16;

  typedef logic signed [PhasorWidth-1:0] phasor_t;
  typedef logic signed [QuarterWidth-1:0] quarter_t;

  // Raise to the fourth power
  logic [P-1:0] phasor_valid;
  phasor_t [P-1:0] phasor_x;
  phasor_t [P-1:0] phasor_y;
  polar_t [P-1:0] phasor_polar;

  for (genvar n = 0; n < P; n++) begin : g_phasor
    logic   usable;
    phase_t residual;
    phase_t fourth_power;

    // Add half a turn so that QPSK points at odd multiples of 45 degrees give phase 0
    assign fourth_power = {in_polar[n].phase[PhaseWidth-3:0], 2'b00} ^ phase_t'(1 << (PhaseWidth - 1));

    assign usable = (mode == ModeQpsk) || (in_polar[n].mag < MagWidth'(InnerLimit))
        || (in_polar[n].mag > MagWidth'(OuterLimit));

    chd_cordic #(
        .Vectoring (1'b0),
        .Width     (PhasorWidth),
        .Stages    (10),
        .PhaseWidth(PhaseWidth),
        .Guard     (2),
        .AngleGuard(3),
        .Compensate(1'b0),
        .SideWidth (PolarBits)
    ) u_phasor (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (in_valid),
        .in_x     (usable ? phasor_t'(PhasorInput) : '0),
        .in_y     ('0),
        .in_z     (fourth_power),
        .in_side  (in_polar[n]),
        .out_valid(phasor_valid[n]),
        .out_x    (phasor_x[n]),
        .out_y    (phasor_y[n]),
        .out_z    (residual),
        .out_side (phasor_polar[n])
    );

    /* verilator lint_off UNUSEDSIGNAL */
    // Drop the CORDIC residual
    logic unused_residual;
    assign unused_residual = ^residual;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Form quarter sums
  quarter_t [2*Quarters-1:0] pair_x_q;
  quarter_t [2*Quarters-1:0] pair_y_q;
  quarter_t [Quarters-1:0] quarter_x_q;
  quarter_t [Quarters-1:0] quarter_y_q;
  polar_t [P-1:0] pair_polar_q;
  polar_t [P-1:0] quarter_polar_q;
  logic [1:0] quarter_valid_q;

  always_ff @(posedge clk) begin
    for (int m = 0; m < 2 * Quarters; m++) begin
      pair_x_q[m] <= quarter_t'(phasor_x[2*m]) + quarter_t'(phasor_x[2*m+1]);
      pair_y_q[m] <= quarter_t'(phasor_y[2*m]) + quarter_t'(phasor_y[2*m+1]);
    end
    for (int m = 0; m < Quarters; m++) begin
      quarter_x_q[m] <= pair_x_q[2*m] + pair_x_q[2*m+1];
      quarter_y_q[m] <= pair_y_q[2*m] + pair_y_q[2*m+1];
    end
    pair_polar_q <= phasor_polar;
    quarter_polar_q <= pair_polar_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quarter_valid_q <= '0;
    end else if (flush) begin
      quarter_valid_q <= '0;
    end else begin
      quarter_valid_q <= {quarter_valid_q[0], phasor_valid[0]};
    end
  end

  // Hold and sum windows
  logic window_valid;
  logic [Blocks-1:0][WindowWidth-1:0] window_x;
  logic [Blocks-1:0][WindowWidth-1:0] window_y;

  chd_cpr_window #(
      .SymbolsPerBeat(P),
      .QuarterWidth  (QuarterWidth),
      .WindowWidth   (WindowWidth)
  ) u_window (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .quarter_valid(quarter_valid_q[1]),
      .quarter_x    (quarter_x_q),
      .quarter_y    (quarter_y_q),
      .release_beat (release_beat),
      .window_valid (window_valid),
      .window_x     (window_x),
      .window_y     (window_y)
  );

  // Hold the beat's symbols
  polar_t [P-1:0] held_polar_q;
  polar_t [P-1:0] released_polar_q;

  always_ff @(posedge clk) begin
    if (quarter_valid_q[1]) begin
      held_polar_q <= quarter_polar_q;
    end
    released_polar_q <= held_polar_q;
  end

  // Take fourth-power angles
  logic [Blocks-1:0] angle_valid;
  logic [Blocks-1:0][EstimateWidth-1:0] estimate;

  for (genvar b = 0; b < Blocks; b++) begin : g_angle
    logic [AngleWidth-1:0] angle;
    logic signed [WindowWidth-1:0] magnitude;
    logic signed [WindowWidth-1:0] residual;
    logic side;

    chd_cordic #(
        .Vectoring (1'b1),
        .Width     (WindowWidth),
        .Stages    (14),
        .PhaseWidth(AngleWidth),
        .Guard     (4),
        .AngleGuard(2),
        .Compensate(1'b0),
        .SideWidth (1)
    ) u_angle (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (window_valid),
        .in_x     (window_x[b]),
        .in_y     (window_y[b]),
        .in_z     ('0),
        .in_side  (1'b0),
        .out_valid(angle_valid[b]),
        .out_x    (magnitude),
        .out_y    (residual),
        .out_z    (angle),
        .out_side (side)
    );

    // Divide the angle by four
    assign estimate[b] = EstimateWidth'($signed(angle) >>> 2);

    /* verilator lint_off UNUSEDSIGNAL */
    // Keep only the angle
    logic unused_angle;
    assign unused_angle = ^{magnitude, residual, side, angle[1:0]};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Search phases for 16QAM
  logic [Blocks-1:0][EstimateWidth-1:0] search_estimate;
  logic search_selected;

  chd_cpr_bps #(
      .SymbolsPerBeat(P)
  ) u_bps (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .in_polar     (in_polar),
      .quarter_valid(quarter_valid_q[1]),
      .held_polar   (held_polar_q),
      .new_head     (quarter_polar_q[11:0]),
      .estimate     (search_estimate)
  );

  // Keep the mode of the beat being held
  logic held_qam_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_qam_q <= 1'b0;
    end else if (flush) begin
      held_qam_q <= 1'b0;
    end else if (in_valid) begin
      held_qam_q <= (mode == Mode16qam);
    end
  end

  // Select with the held beat's own mode. The beat that releases it may already
  // carry a new set, and the held beat still holds symbols of the old superframe.
  chd_cpr_delay #(
      .Width(1),
      .Depth(EstimateDelay)
  ) u_mode_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .in_data (held_qam_q),
      .out_data(search_selected)
  );

  // Unwrap the phase
  logic unwrap_valid;
  logic unwrap_restarted;
  logic [Blocks-1:0][15:0] unwrapped;
  logic [Blocks-1:0] marginal;
  phase_t [Blocks-1:0] rotation;

  chd_cpr_unwrap #(
      .Blocks       (Blocks),
      .EstimateWidth(EstimateWidth),
      .PhaseWidth   (16)
  ) u_unwrap (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .clear         (clear),
      .estimate_valid(angle_valid[0]),
      .estimate      (search_selected ? search_estimate : estimate),
      .unwrap_valid  (unwrap_valid),
      .restarted     (unwrap_restarted),
      .unwrapped     (unwrapped),
      .marginal      (marginal),
      .rotation      (rotation),
      .advance       (advance)
  );

  assign slope_valid = unwrap_valid;

  // Delay the symbols
  polar_t [P-1:0] correct_polar;

  chd_cpr_delay #(
      .Width(P * PolarBits),
      .Depth(SymbolDelay - 1)
  ) u_symbol_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .in_data (released_polar_q),
      .out_data(correct_polar)
  );

  // Correct each phase
  logic corrected_valid_q;
  logic [P-1:0][MagWidth-1:0] corrected_mag_q;
  phase_t [P-1:0] corrected_phase_q;
  logic [Blocks-1:0] corrected_marginal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_valid_q <= 1'b0;
    end else if (flush) begin
      corrected_valid_q <= 1'b0;
    end else begin
      corrected_valid_q <= unwrap_valid;
    end
  end

  for (genvar n = 0; n < P; n++) begin : g_correct
    always_ff @(posedge clk) begin
      corrected_mag_q[n]   <= correct_polar[n].mag;
      corrected_phase_q[n] <= correct_polar[n].phase - rotation[n/8];
    end
  end

  always_ff @(posedge clk) begin
    corrected_marginal_q <= marginal;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Keep the full unwrapped phase and the restart flag for the bound checker.
  logic unused_unwrapped;
  assign unused_unwrapped = ^{unwrapped, unwrap_restarted};
  /* verilator lint_on UNUSEDSIGNAL */

  // Return to Cartesian form
  logic [P-1:0] cartesian_valid;
  logic [P-1:0][OutWidth-1:0] cartesian_x;
  logic [P-1:0][OutWidth-1:0] cartesian_y;

  // Carry flags as side band
  logic [Blocks-1:0] cartesian_side;

  for (genvar n = 0; n < P; n++) begin : g_cartesian
    phase_t residual;
    logic   side;

    chd_cordic #(
        .Vectoring (1'b0),
        .Width     (OutWidth),
        .Stages    (14),
        .PhaseWidth(PhaseWidth),
        .Guard     (5),
        .AngleGuard(4),
        .Compensate(1'b1),
        .SideWidth (1)
    ) u_cartesian (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (corrected_valid_q),
        .in_x     ({1'b0, corrected_mag_q[n]}),
        .in_y     ('0),
        .in_z     (corrected_phase_q[n]),
        .in_side  ((n % SubBlockSymbols == 0) && corrected_marginal_q[n/SubBlockSymbols]),
        .out_valid(cartesian_valid[n]),
        .out_x    (cartesian_x[n]),
        .out_y    (cartesian_y[n]),
        .out_z    (residual),
        .out_side (side)
    );

    if (n % SubBlockSymbols == 0) begin : g_marginal
      assign cartesian_side[n/SubBlockSymbols] = side;
    end

    /* verilator lint_off UNUSEDSIGNAL */
    // Drop the CORDIC residual
    logic unused_cartesian;
    assign unused_cartesian = ^{residual, side};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Saturate the symbols
  function automatic logic signed [EqWidth-1:0] saturate(logic signed [OutWidth-1:0] value);
    if (value > OutWidth'((1 << (EqWidth - 1)) - 1)) begin
      return EqWidth'((1 << (EqWidth - 1)) - 1);
    end else if (value < -OutWidth'(1 << (EqWidth - 1))) begin
      return EqWidth'(-(1 << (EqWidth - 1)));
    end
    return value[EqWidth-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (flush) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= cartesian_valid[0];
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < P; n++) begin
      out_symbol[n].re <= saturate(cartesian_x[n]);
      out_symbol[n].im <= saturate(cartesian_y[n]);
    end
    for (int b = 0; b < Blocks; b++) begin
      out_marginal[b] <= cartesian_side[b];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Use one valid for each kind of CORDIC, because the instances run in step.
  logic unused_valid;
  assign unused_valid = ^{phasor_valid, angle_valid, cartesian_valid};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
