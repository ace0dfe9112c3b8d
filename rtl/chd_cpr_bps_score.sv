// Blind phase search symbol score

module chd_cpr_bps_score
  import chd_pkg::*;
  import chd_cpr_bps_pkg::*;
(
    input  logic                  clk,
    input  logic   [MagWidth-1:0] mag,
    input  phase_t                phase,
    input  phase_t                test_phase,
    output logic   [         8:0] score
);

  localparam int InnerLimit = 586;
  localparam int OuterLimit = 948;
  localparam int CornerAngle = 512;
  localparam int MiddleLow = 210;
  localparam int MiddleHigh = 814;
  localparam int ScaledWidth = 8;
  localparam int ScaleShift = 3;
  localparam int ScoreShift = 10 - ScaleShift;
  localparam int ScoreMaximum = 511;

  typedef enum logic [1:0] {
    RingInner  = 2'd0,
    RingMiddle = 2'd1,
    RingOuter  = 2'd2
  } ring_t;

  // Fold angle, ring and magnitude
  logic [9:0] offset_q;
  ring_t ring;
  ring_t ring_q;
  logic [ScaledWidth-1:0] scaled_mag;
  logic [ScaledWidth-1:0] mag_q;

  always_comb begin
    if (mag < MagWidth'(InnerLimit)) begin
      ring = RingInner;
    end else if (mag > MagWidth'(OuterLimit)) begin
      ring = RingOuter;
    end else begin
      ring = RingMiddle;
    end
  end

  // Clamp the magnitude at 2,047 and keep eight bits to fit an 8 x 9 weight multiply.
  assign scaled_mag = mag[MagWidth-1] ? '1 : mag[MagWidth-2-:ScaledWidth];

  /* verilator lint_off UNUSEDSIGNAL */
  // Drop low magnitude bits
  logic unused_mag;
  assign unused_mag = ^mag[ScaleShift-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    offset_q <= 10'(phase - test_phase);
    ring_q <= ring;
    mag_q <= scaled_mag;
  end

  // Step to nearest ring point
  logic [9:0] nearest;
  logic signed [9:0] step_q;
  ring_t ring_s_q;
  logic [ScaledWidth-1:0] mag_s_q;

  always_comb begin
    if (ring_q != RingMiddle) begin
      nearest = 10'(CornerAngle);
    end else if (offset_q[9]) begin
      nearest = 10'(MiddleHigh);
    end else begin
      nearest = 10'(MiddleLow);
    end
  end

  always_ff @(posedge clk) begin
    step_q   <= 10'($signed({1'b0, offset_q}) - $signed({1'b0, nearest}));
    ring_s_q <= ring_q;
    mag_s_q  <= mag_q;
  end

  // Fold a negative step by inverting it instead of negating it, to avoid a carry.
  logic [RingTableBits-1:0] index;
  ring_weight_t weight_q;
  logic [ScaledWidth-1:0] mag_w_q;

  assign index = step_q[9] ? ~step_q[8:2] : step_q[8:2];

  /* verilator lint_off UNUSEDSIGNAL */
  // Drop low step bits
  logic unused_step;
  assign unused_step = ^step_q[1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    mag_w_q <= mag_s_q;
    case (ring_s_q)
      RingInner: weight_q <= InnerTable[index];
      RingOuter: weight_q <= OuterTable[index];
      default:   weight_q <= MiddleTable[index];
    endcase
  end

  // Weight by the magnitude
  logic [ScaledWidth+8:0] product_q;

  always_ff @(posedge clk) begin
    product_q <= mag_w_q * weight_q;
  end

  // Scale and saturate
  logic [ScaledWidth+8:0] scaled;

  assign scaled = product_q >> ScoreShift;

  always_ff @(posedge clk) begin
    if (scaled > (ScaledWidth + 9)'(ScoreMaximum)) begin
      score <= 9'(ScoreMaximum);
    end else begin
      score <= 9'(scaled);
    end
  end

endmodule
