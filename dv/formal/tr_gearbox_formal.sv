// Gearbox proof harness

module tr_gearbox_formal
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 2,
    localparam int Samples = 2 * SymbolsPerBeat,
    localparam int Residue = 2 * Samples,
    localparam int Combined = 3 * Samples + 1,
    localparam int WidthFill = $clog2(Combined + 1),
    localparam int PositionWidth = 8
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               clear,
    input logic                               counter_clear,
    input logic                               block_valid,
    input sample_t      [Pols-1:0][Samples:0] block_sample,
    input slip_t                              block_window,
    input beat_number_t                       block_in_beat
);

  logic beat_valid;
  sample_t [Pols-1:0][Samples-1:0] beat_sample;
  beat_tag_t beat_tag;
  logic overflow;
  counter_t overflow_count;

  chd_tr_gearbox #(
      .SymbolsPerBeat(SymbolsPerBeat)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .counter_clear (counter_clear),
      .block_valid   (block_valid),
      .block_sample  (block_sample),
      .block_window  (block_window),
      .block_in_beat (block_in_beat),
      .beat_valid    (beat_valid),
      .beat_sample   (beat_sample),
      .beat_tag      (beat_tag),
      .overflow      (overflow),
      .overflow_count(overflow_count)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Count stream positions
  logic [WidthFill-1:0] length_in;
  logic [PositionWidth-1:0] taken_q;
  logic [PositionWidth-1:0] sent_q;
  logic [PositionWidth-1:0] dropped_q;
  logic [PositionWidth-1:0] beat_start_q;
  logic [PositionWidth-1:0] pending;
  logic [WidthFill-1:0] stage_length;

  // Decode the block length
  assign stage_length = dut.option_s1[3] ? WidthFill'(Samples + 1)
      : dut.option_s1[1] ? WidthFill'(Samples - 1) : WidthFill'(Samples);

  always_comb begin
    case (block_window)
      SlipAdvance: length_in = WidthFill'(Samples + 1);
      SlipRetard: length_in = WidthFill'(Samples - 1);
      default: length_in = WidthFill'(Samples);
    endcase
    pending = PositionWidth'(dut.fill_q) + (dut.valid_s1 ? PositionWidth'(stage_length) : '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
      sent_q <= '0;
      dropped_q <= '0;
      beat_start_q <= '0;
    end else if (clear) begin
      taken_q <= '0;
      sent_q <= '0;
      dropped_q <= '0;
      beat_start_q <= '0;
    end else begin
      if (block_valid) taken_q <= taken_q + PositionWidth'(length_in);
      if (dut.fire) begin
        beat_start_q <= sent_q + dropped_q;
        sent_q <= sent_q + PositionWidth'(Samples);
      end
      if (dut.drop) dropped_q <= dropped_q + PositionWidth'(Samples);
    end
  end

  // Track one sample
  logic [PositionWidth-1:0] tracked_position;
  logic tracked_seen_q;
  sample_t tracked_value_q;
  logic tracked_in_block;
  logic [PositionWidth-1:0] tracked_offset;
  logic [PositionWidth-1:0] beat_offset;

  // Hold a free start value, so the position is any constant.
  always_ff @(posedge clk) tracked_position <= tracked_position;

  assign tracked_offset = tracked_position - taken_q;
  assign tracked_in_block = block_valid && !clear && tracked_offset < PositionWidth'(length_in);
  assign beat_offset = tracked_position - beat_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_seen_q <= 1'b0;
      tracked_value_q <= '0;
    end else if (clear) begin
      tracked_seen_q <= 1'b0;
    end else if (tracked_in_block) begin
      tracked_seen_q <= 1'b1;
      tracked_value_q <= block_sample[PolX][tracked_offset[WidthFill-1:0]];
    end
  end

  // Locate the tracked sample. The proof is not inductive without it.
  logic [PositionWidth-1:0] consumed;
  logic [PositionWidth-1:0] residue_offset;
  logic [PositionWidth-1:0] stage_offset;

  assign consumed = sent_q + dropped_q;
  assign residue_offset = tracked_position - consumed;
  assign stage_offset = tracked_position - (taken_q - PositionWidth'(stage_length));

  always_comb begin
    if (started && rst_n && !clear) begin
      for (int index = 0; index < Residue; index++) begin
        assert (WidthFill'(index) < dut.fill_q
            || dut.residue_q[PolX][index] == '0);
      end
      for (int index = 0; index <= Samples; index++) begin
        assert (!dut.valid_s1 || WidthFill'(index) < stage_length
            || dut.sample_s1[PolX][index] == '0);
      end
      stage_length_legal: assert (!dut.valid_s1 || (stage_length >= WidthFill'(Samples - 1)
          && stage_length <= WidthFill'(Samples + 1)));
      tracked_in_residue: assert (!(tracked_seen_q
          && residue_offset < PositionWidth'(dut.fill_q))
          || dut.residue_q[PolX][residue_offset[WidthFill-1:0]] == tracked_value_q);
      tracked_in_stage: assert (!(tracked_seen_q && dut.valid_s1
          && stage_offset < PositionWidth'(stage_length))
          || dut.sample_s1[PolX][stage_offset[WidthFill-1:0]] == tracked_value_q);
      tracked_recorded: assert (tracked_seen_q || residue_offset >= taken_q - consumed);
    end
  end

  // Check the properties
  always_comb begin
    if (started && rst_n && !clear) begin
      conservation: assert (taken_q == sent_q + dropped_q + pending);
      fill_bound: assert (dut.fill_q <= WidthFill'(Residue));
      drop_only_when_full: assert (!dut.drop || (PositionWidth'(dut.fill_q) + (dut.valid_s1 ?
          PositionWidth'(stage_length) : '0) > PositionWidth'(Residue + Samples)));
      beat_when_available: assert (dut.fire == (pending >= PositionWidth'(Samples)));
      order_kept: assert (!(beat_valid && tracked_seen_q && beat_offset < PositionWidth'(Samples))
          || beat_sample[PolX][beat_offset[WidthFill-1:0]] == tracked_value_q);
    end
  end

endmodule
