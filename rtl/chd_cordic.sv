// Pipelined CORDIC

module chd_cordic #(
    parameter bit Vectoring = 1'b1,
    parameter int Width = 13,
    parameter int Stages = 14,
    parameter int PhaseWidth = 12,
    parameter int Guard = 3,
    parameter int AngleGuard = 4,
    parameter bit Compensate = 1'b1,
    parameter int SideWidth = 1,
    localparam int Latency = Stages + (Compensate ? 3 : 2)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         flush,
    input  logic                         in_valid,
    input  logic signed [     Width-1:0] in_x,
    input  logic signed [     Width-1:0] in_y,
    input  logic        [PhaseWidth-1:0] in_z,
    input  logic        [ SideWidth-1:0] in_side,
    output logic                         out_valid,
    output logic signed [     Width-1:0] out_x,
    output logic signed [     Width-1:0] out_y,
    output logic        [PhaseWidth-1:0] out_z,
    output logic        [ SideWidth-1:0] out_side
);

  localparam int XWidth = Width + 2 + Guard;
  localparam int ZWidth = PhaseWidth + AngleGuard;
  localparam int GainShift = 16;
  localparam int HighWidth = XWidth + 6;
  localparam int MiddleWidth = XWidth + 8;

  typedef logic signed [XWidth-1:0] coord_t;
  typedef logic signed [ZWidth-1:0] angle_t;

  // Arctangent table in turns
  function automatic angle_t arctan_entry(int index);
    real turns;
    turns = $atan(2.0 ** (-index)) / (2.0 * 3.14159265358979323846);
    return angle_t'($rtoi($floor(turns * (2.0 ** ZWidth) + 0.5)));
  endfunction

  coord_t [Stages:0] x_q;
  coord_t [Stages:0] y_q;
  angle_t [Stages:0] z_q;
  logic [Stages:0][SideWidth-1:0] side_q;
  logic [Latency-1:0] valid_q;

  coord_t x_wide;
  coord_t y_wide;
  angle_t z_wide;
  logic flip;

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[Latency-1];

  // Pre-rotate into the right half-plane
  assign x_wide = coord_t'(in_x) <<< Guard;
  assign y_wide = coord_t'(in_y) <<< Guard;
  assign z_wide = angle_t'({in_z, {AngleGuard{1'b0}}});
  assign flip = Vectoring ? in_x[Width-1] : (z_wide[ZWidth-1] ^ z_wide[ZWidth-2]);

  always_ff @(posedge clk) begin
    x_q[0] <= flip ? -x_wide : x_wide;
    y_q[0] <= flip ? -y_wide : y_wide;
    z_q[0] <= flip ? z_wide + angle_t'({1'b1, {(ZWidth - 1) {1'b0}}}) : z_wide;
    side_q[0] <= in_side;
  end

  // Rotate one step per stage
  for (genvar stage = 0; stage < Stages; stage++) begin : g_stage
    localparam angle_t Arctan = arctan_entry(stage);
    logic counter_clockwise;

    assign counter_clockwise = Vectoring ? y_q[stage][XWidth-1] : !z_q[stage][ZWidth-1];

    always_ff @(posedge clk) begin
      if (counter_clockwise) begin
        x_q[stage+1] <= x_q[stage] - (y_q[stage] >>> stage);
        y_q[stage+1] <= y_q[stage] + (x_q[stage] >>> stage);
        z_q[stage+1] <= z_q[stage] - Arctan;
      end else begin
        x_q[stage+1] <= x_q[stage] + (y_q[stage] >>> stage);
        y_q[stage+1] <= y_q[stage] - (x_q[stage] >>> stage);
        z_q[stage+1] <= z_q[stage] + Arctan;
      end
      side_q[stage+1] <= side_q[stage];
    end
  end

  // Round the angle
  logic [PhaseWidth-1:0] z_rounded;

  if (AngleGuard > 0) begin : g_angle_round
    assign z_rounded = PhaseWidth'((z_q[Stages] + angle_t'(1 << (AngleGuard - 1))) >>> AngleGuard);
  end else begin : g_angle_plain
    assign z_rounded = z_q[Stages];
  end

  localparam int WideWidth = XWidth + GainShift + 2;

  typedef logic signed [WideWidth-1:0] wide_t;

  localparam wide_t Maximum = wide_t'((1 << (Width - 1)) - 1);
  localparam wide_t Minimum = -wide_t'(1 << (Width - 1));

  function automatic logic signed [Width-1:0] clamp_coordinate(wide_t value);
    if (value > Maximum) begin
      return Maximum[Width-1:0];
    end else if (value < Minimum) begin
      return Minimum[Width-1:0];
    end
    return value[Width-1:0];
  endfunction

  wide_t x_final;
  wide_t y_final;
  logic [PhaseWidth-1:0] z_final;
  logic [SideWidth-1:0] side_final;

  if (Compensate) begin : g_compensate
    localparam wide_t ProductHalf = wide_t'(1) <<< (GainShift + Guard - 1);

    typedef logic signed [HighWidth-1:0] high_t;
    typedef logic signed [MiddleWidth-1:0] middle_t;

    high_t x_high_q;
    high_t y_high_q;
    middle_t x_middle_q;
    middle_t y_middle_q;
    coord_t x_low_q;
    coord_t y_low_q;
    logic [PhaseWidth-1:0] z_rounded_q;
    logic [SideWidth-1:0] side_q_c;

    // Split the gain constant 39797 into 2^10 (32 + 8 - 1) + (4 - 16 - 128) + 1 so that
    // each stage adds at most three terms. A plain multiply by 39797 is too slow for one stage.
    always_ff @(posedge clk) begin
      x_high_q <= (high_t'(x_q[Stages]) <<< 5) + (high_t'(x_q[Stages]) <<< 3) - high_t'(x_q[Stages]);
      y_high_q <= (high_t'(y_q[Stages]) <<< 5) + (high_t'(y_q[Stages]) <<< 3) - high_t'(y_q[Stages]);
      x_middle_q <= (middle_t'(x_q[Stages]) <<< 2) - (middle_t'(x_q[Stages]) <<< 4)
          - (middle_t'(x_q[Stages]) <<< 7);
      y_middle_q <= (middle_t'(y_q[Stages]) <<< 2) - (middle_t'(y_q[Stages]) <<< 4)
          - (middle_t'(y_q[Stages]) <<< 7);
      x_low_q <= x_q[Stages];
      y_low_q <= y_q[Stages];
      z_rounded_q <= z_rounded;
      side_q_c <= side_q[Stages];
    end

    // Sum parts and round
    assign x_final = ((wide_t'(x_high_q) <<< 10) + wide_t'(x_middle_q) + wide_t'(x_low_q)
        + ProductHalf) >>> (GainShift + Guard);
    assign y_final = ((wide_t'(y_high_q) <<< 10) + wide_t'(y_middle_q) + wide_t'(y_low_q)
        + ProductHalf) >>> (GainShift + Guard);
    assign z_final = z_rounded_q;
    assign side_final = side_q_c;
  end else begin : g_plain
    // Round off the guard bits
    if (Guard > 0) begin : g_round
      assign x_final = (wide_t'(x_q[Stages]) + wide_t'(1 <<< (Guard - 1))) >>> Guard;
      assign y_final = (wide_t'(y_q[Stages]) + wide_t'(1 <<< (Guard - 1))) >>> Guard;
    end else begin : g_exact
      assign x_final = wide_t'(x_q[Stages]);
      assign y_final = wide_t'(y_q[Stages]);
    end
    assign z_final = z_rounded;
    assign side_final = side_q[Stages];
  end

  // Saturate and register the result
  always_ff @(posedge clk) begin
    out_x <= clamp_coordinate(x_final);
    out_y <= clamp_coordinate(y_final);
    out_z <= z_final;
    out_side <= side_final;
  end

endmodule
