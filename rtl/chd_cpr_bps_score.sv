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
  localparam int ScoreShift = 10;
  localparam int ScoreMaximum = 511;

  typedef enum logic [1:0] {
    RingInner  = 2'd0,
    RingMiddle = 2'd1,
    RingOuter  = 2'd2
  } ring_t;

  // Angle to the nearest point of the ring
  logic [9:0] offset;
  logic signed [10:0] corner_step;
  logic signed [10:0] low_step;
  logic signed [10:0] high_step;
  logic [9:0] corner_distance;
  logic [9:0] low_distance;
  logic [9:0] high_distance;
  ring_t ring;
  ring_t ring_q;
  logic [9:0] distance_q;
  logic [MagWidth-1:0] mag_q;

  assign offset = 10'(phase - test_phase);
  assign corner_step = $signed({1'b0, offset}) - 11'(CornerAngle);
  assign low_step = $signed({1'b0, offset}) - 11'(MiddleLow);
  assign high_step = $signed({1'b0, offset}) - 11'(MiddleHigh);
  assign corner_distance = 10'(corner_step < 0 ? -corner_step : corner_step);
  assign low_distance = 10'(low_step < 0 ? -low_step : low_step);
  assign high_distance = 10'(high_step < 0 ? -high_step : high_step);

  always_comb begin
    if (mag < MagWidth'(InnerLimit)) begin
      ring = RingInner;
    end else if (mag > MagWidth'(OuterLimit)) begin
      ring = RingOuter;
    end else begin
      ring = RingMiddle;
    end
  end

  always_ff @(posedge clk) begin
    ring_q <= ring;
    mag_q  <= mag;
    if (ring == RingMiddle) begin
      distance_q <= (low_distance < high_distance) ? low_distance : high_distance;
    end else begin
      distance_q <= corner_distance;
    end
  end

  // Look up the ring table
  logic [RingTableBits-1:0] index;
  ring_weight_t weight_q;
  logic [MagWidth-1:0] mag_w_q;

  assign index = (distance_q > 10'd511) ? '1 : RingTableBits'(distance_q >> 2);

  always_ff @(posedge clk) begin
    mag_w_q <= mag_q;
    case (ring_q)
      RingInner: weight_q <= InnerTable[index];
      RingOuter: weight_q <= OuterTable[index];
      default:   weight_q <= MiddleTable[index];
    endcase
  end

  // Weight by the magnitude
  logic [MagWidth+8:0] product_q;

  always_ff @(posedge clk) begin
    product_q <= mag_w_q * weight_q;
  end

  // Scale and saturate
  logic [MagWidth+8:0] scaled;

  assign scaled = product_q >> ScoreShift;

  always_ff @(posedge clk) begin
    if (scaled > (MagWidth + 9)'(ScoreMaximum)) begin
      score <= 9'(ScoreMaximum);
    end else begin
      score <= 9'(scaled);
    end
  end

endmodule
