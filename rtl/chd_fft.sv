// Fully parallel pipelined FFT

module chd_fft
  import chd_fft_twiddle_pkg::*;
#(
    parameter int Points = 64,
    parameter bit Inverse = 1'b0,
    parameter int Width = 14,
    parameter logic [31:0] ScaleSchedule = '1,
    parameter int TagWidth = 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic in_valid,
    input logic [TagWidth-1:0] in_tag,
    input logic signed [Points-1:0][Width-1:0] in_re,
    input logic signed [Points-1:0][Width-1:0] in_im,
    output logic out_valid,
    output logic [TagWidth-1:0] out_tag,
    output logic signed [Points-1:0][Width-1:0] out_re,
    output logic signed [Points-1:0][Width-1:0] out_im,
    input logic sat_clear,
    output logic [$clog2(Points)-1:0] sat_flag
);

  localparam int Stages = $clog2(Points);
  localparam int Quarter = Points / 4;
  localparam int TwiddleDepth = 3;

  // Exponent of W_N applied to a wire after a stage. The first stage of each
  // radix-2^2 pair keeps only its trivial part and defers the rest past the
  // second stage, whose wires then carry the combined exponent.
  function automatic int exponent(int stage, int position);
    int span;
    int offset;
    int prev_span;
    int prev_offset;
    int deferred;
    int own;
    if (stage == Stages - 1) begin
      return 0;
    end
    span   = Points >> (stage + 1);
    offset = position % (2 * span);
    if (stage % 2 == 0) begin
      return offset >= span ? ((offset - span) / (span / 2)) * Quarter : 0;
    end
    prev_span = Points >> stage;
    prev_offset = position % (2 * prev_span);
    deferred = prev_offset >= prev_span ? ((prev_offset - prev_span) % (prev_span / 2)) << (stage - 1) : 0;
    own = offset >= span ? (offset - span) << stage : 0;
    return (deferred + own) % Points;
  endfunction

  function automatic int directed_exponent(int stage, int position);
    return Inverse ? (Points - exponent(stage, position)) % Points : exponent(stage, position);
  endfunction

  function automatic bit is_trivial(int stage, int position);
    return directed_exponent(stage, position) % Quarter == 0;
  endfunction

  function automatic bit has_multipliers(int stage);
    for (int position = 0; position < Points; position++) begin
      if (!is_trivial(stage, position)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Locate butterfly register slots
  function automatic int butterfly_slot(int stage);
    int slot = stage;
    for (int earlier = 0; earlier < stage; earlier++) begin
      if (has_multipliers(earlier)) begin
        slot += TwiddleDepth;
      end
    end
    return slot;
  endfunction

  // Fold quarter turns into butterflies
  function automatic int input_turns(int stage, int position);
    if (stage == 0 || !is_trivial(stage - 1, position)) begin
      return 0;
    end
    return directed_exponent(stage - 1, position) / Quarter;
  endfunction

  function automatic int bit_reverse(int value);
    int reversed = 0;
    for (int index = 0; index < Stages; index++) begin
      reversed = (reversed << 1) | ((value >>> index) & 1);
    end
    return reversed;
  endfunction

  localparam int Latency = butterfly_slot(Stages - 1) + 1;

  typedef logic signed [Width-1:0] component_t;

  component_t stage_re[Stages+1][Points];
  component_t stage_im[Stages+1][Points];
  component_t butterfly_re[Stages][Points];
  component_t butterfly_im[Stages][Points];
  logic [Points/2-1:0] butterfly_saturated[Stages];
  logic [Points-1:0] twiddle_saturated[Stages];
  logic [Latency:0] slot_valid;
  logic [Latency-1:0] valid_q;
  logic [TagWidth-1:0] slot_tag[Latency+1];
  logic [Stages-1:0] stage_saturated_q;

  // Parameter checks
  if (Points < 64 || Points > TwiddleMaxPoints || (1 << Stages) != Points) begin : g_points_check
    $error("chd_fft: Points must be a power of two from 64 to %0d", TwiddleMaxPoints);
  end

  // Valid and tag pipeline
  assign slot_valid[0] = in_valid;
  assign slot_valid[Latency:1] = valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= slot_valid[Latency-1:0];
    end
  end

  assign slot_tag[0] = in_tag;

  for (genvar slot = 0; slot < Latency; slot++) begin : g_tag
    always_ff @(posedge clk) begin
      if (slot_valid[slot]) begin
        slot_tag[slot+1] <= slot_tag[slot];
      end
    end
  end

  assign out_valid = valid_q[Latency-1];
  assign out_tag   = slot_tag[Latency];

  // Input wires
  for (genvar position = 0; position < Points; position++) begin : g_input
    assign stage_re[0][position] = $signed(in_re[position]);
    assign stage_im[0][position] = $signed(in_im[position]);
  end

  for (genvar stage = 0; stage < Stages; stage++) begin : g_stage
    localparam int Span = Points >> (stage + 1);
    localparam int Slot = butterfly_slot(stage);
    localparam bit Multiplied = has_multipliers(stage);

    // Place the butterflies
    for (genvar pair = 0; pair < Points / 2; pair++) begin : g_butterfly
      localparam int Top = (pair / Span) * 2 * Span + pair % Span;
      localparam int Bottom = Top + Span;

      chd_fft_butterfly #(
          .Width(Width),
          .TopTurns(input_turns(stage, Top)),
          .BottomTurns(input_turns(stage, Bottom)),
          .Scale(ScaleSchedule[stage])
      ) u_butterfly (
          .clk(clk),
          .enable(slot_valid[Slot]),
          .top_re(stage_re[stage][Top]),
          .top_im(stage_im[stage][Top]),
          .bottom_re(stage_re[stage][Bottom]),
          .bottom_im(stage_im[stage][Bottom]),
          .sum_re_q(butterfly_re[stage][Top]),
          .sum_im_q(butterfly_im[stage][Top]),
          .diff_re_q(butterfly_re[stage][Bottom]),
          .diff_im_q(butterfly_im[stage][Bottom]),
          .saturated_q(butterfly_saturated[stage][pair])
      );
    end

    // Apply twiddles, delay trivial ones
    for (genvar position = 0; position < Points; position++) begin : g_wire
      if (!Multiplied) begin : g_pass
        assign stage_re[stage+1][position] = butterfly_re[stage][position];
        assign stage_im[stage+1][position] = butterfly_im[stage][position];
        assign twiddle_saturated[stage][position] = 1'b0;
      end else if (is_trivial(stage, position)) begin : g_delay
        component_t delay_re[TwiddleDepth+1];
        component_t delay_im[TwiddleDepth+1];

        assign delay_re[0] = butterfly_re[stage][position];
        assign delay_im[0] = butterfly_im[stage][position];

        for (genvar tap = 0; tap < TwiddleDepth; tap++) begin : g_tap
          always_ff @(posedge clk) begin
            if (slot_valid[Slot+1+tap]) begin
              delay_re[tap+1] <= delay_re[tap];
              delay_im[tap+1] <= delay_im[tap];
            end
          end
        end

        assign stage_re[stage+1][position] = delay_re[TwiddleDepth];
        assign stage_im[stage+1][position] = delay_im[TwiddleDepth];
        assign twiddle_saturated[stage][position] = 1'b0;
      end else begin : g_multiply
        localparam int Entry = directed_exponent(stage, position) * (TwiddleMaxPoints / Points);

        chd_fft_twiddle #(
            .Width(Width),
            .CoefFracBits(TwiddleFracBits),
            .CoefRe(int'(TwiddleRe[Entry])),
            .CoefIm(int'(TwiddleIm[Entry]))
        ) u_twiddle (
            .clk(clk),
            .pre_enable(slot_valid[Slot+1]),
            .product_enable(slot_valid[Slot+2]),
            .sum_enable(slot_valid[Slot+3]),
            .in_re(butterfly_re[stage][position]),
            .in_im(butterfly_im[stage][position]),
            .out_re_q(stage_re[stage+1][position]),
            .out_im_q(stage_im[stage+1][position]),
            .saturated_q(twiddle_saturated[stage][position])
        );
      end
    end

    // Saturation events of this stage
    logic twiddle_event;

    if (Multiplied) begin : g_twiddle_event
      assign twiddle_event = slot_valid[Slot+1+TwiddleDepth] && (|twiddle_saturated[stage]);
    end else begin : g_no_twiddle_event
      assign twiddle_event = 1'b0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_saturated_q[stage] <= 1'b0;
      end else begin
        stage_saturated_q[stage] <= (slot_valid[Slot+1] && (|butterfly_saturated[stage]))
            || twiddle_event;
      end
    end
  end

  // Output in natural order
  for (genvar bin = 0; bin < Points; bin++) begin : g_output
    assign out_re[bin] = $unsigned(stage_re[Stages][bit_reverse(bin)]);
    assign out_im[bin] = $unsigned(stage_im[Stages][bit_reverse(bin)]);
  end

  // Keep an event of the clearing cycle in the sticky flags.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_flag <= '0;
    end else begin
      sat_flag <= (sat_clear ? '0 : sat_flag) | stage_saturated_q;
    end
  end

endmodule
