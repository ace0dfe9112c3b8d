// Frame synchronizer

module chd_fsync
  import chd_pkg::*;
  import chd_frame_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    localparam int SubBlocks = SymbolsPerBeat / SubBlockSymbols
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_dp_reset,
    input commit_t ctl_dp_commit,
    input fsync_cfg_t ctl_fsync_cfg,
    input fsync_ctrl_t ctl_fsync_ctrl,

    input logic                                     cpr_fsync_valid,
    input symbol_t   [Pols-1:0][SymbolsPerBeat-1:0] cpr_fsync_symbol,
    input logic      [Pols-1:0][     SubBlocks-1:0] cpr_fsync_marginal,
    input beat_tag_t                                cpr_fsync_tag,

    output logic fsync_mimo_singularity,

    output logic                                                    fsync_llr_valid,
    output symbol_t   [          Pols-1:0][SymbolsPerBeat-1:0]      fsync_llr_symbol,
    output logic      [SymbolsPerBeat-1:0]                          fsync_llr_mask,
    output logic      [SymbolsPerBeat-1:0]                          fsync_llr_pilot,
    output logic      [          Pols-1:0][SymbolsPerBeat-1:0][1:0] fsync_llr_reference,
    output logic                                                    fsync_llr_sf_start,
    output beat_tag_t                                               fsync_llr_tag,

    output fsync_status_t fsync_ctl_status
);

  localparam int P = SymbolsPerBeat;
  localparam int Beats = SuperframeSymbols / P;
  localparam int BeatWidth = $clog2(Beats);
  localparam int IndexWidth = $clog2(P);
  localparam int DelayWidth = $clog2(P + 17);
  localparam int TableSlots = 8;
  localparam int SlotLanes = (P > SlotSymbols) ? P / SlotSymbols : 1;
  localparam int PilotCountWidth = $clog2(2 * SlotLanes + 1);
  localparam int Wait = (P > SlotSymbols) ? 4 : 8 * SlotSymbols / P;
  localparam int Pipe = (P > SlotSymbols) ? 5 : 4;
  localparam int Hold = Wait + Pipe;
  localparam int LookAhead = Hold + 3;
  localparam int HoldWidth = $bits(symbol_t) * Pols * P + Pols * P;
  localparam int SlotBeats = (P < SlotSymbols) ? SlotSymbols / P : 1;
  localparam int Ahead = (P >= 64) ? P / 32 : 1;
  localparam int FillWidth = $clog2(LookAhead + 1);

  fsync_cfg_t cfg_active;
  logic step;
  logic search_clear;
  logic track_clear;

  logic [BeatWidth-1:0] beat_s1;
  symbol_t [Pols-1:0][P-1:0] symbol_s1;
  logic [Pols-1:0][P-1:0] marginal_s1;
  beat_tag_t tag_s1;

  logic [Pols-1:0] detect_valid;
  logic [Pols-1:0][BeatWidth-1:0] detect_beat;
  logic [Pols-1:0][SequenceWords-1:0][P-1:0] detect_hit;
  logic [Pols-1:0] found;
  logic [Pols-1:0] found_word;
  logic [Pols-1:0][IndexWidth-1:0] found_index;
  logic [Pols-1:0][1:0] found_rotation;

  logic locked;
  logic swapped;
  logic word_found;
  logic singularity;
  logic [Pols-1:0][1:0] rotation;
  logic [DelayWidth-1:0] delay_x;
  logic [P+16:0] select_x;
  logic [P+16:0] select_y;
  logic [BeatWidth-1:0] sf_beat;

  beat_tag_t tag_next;
  logic [BeatWidth-1:0] beat_next;
  symbol_t [Pols-1:0][P-1:0] symbol_a0;
  logic [Pols-1:0][P-1:0] marginal_a0;
  logic [Pols-1:0][P-1:0] late_a0;
  logic slot_start;
  beat_tag_t tag_a0;
  logic [BeatWidth-1:0] beat_a0;
  logic tracked_a0;
  logic tracking_q;

  logic [Pols-1:0][TableSlots-1:0][1:0] offset_table;
  logic [Pols-1:0][1:0] offset;
  logic [Pols-1:0][2:0] slip_add;

  symbol_t [Pols-1:0][P-1:0] symbol_dl;
  logic [Pols-1:0][P-1:0] late_dl;
  logic [Hold:1][BeatWidth-1:0] beat_dl;
  logic [Hold:1] tracked_dl;
  beat_tag_t [Hold:1] tag_dl;
  mode_t [Hold:1] mode_dl;
  logic [Hold:1] diff_decode_dl;

  logic [PilotCountWidth-1:0] pilots_o2;
  logic [PilotCountWidth-1:0] errors_o2;
  logic [FillWidth-1:0] fill_q;
  logic filled;
  logic output_valid_q;

  assign step = cpr_fsync_valid && !ctl_dp_reset;
  assign search_clear = ctl_dp_reset || ctl_fsync_ctrl.search_restart;
  assign track_clear = search_clear || !locked;

  // Number the input beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_s1 <= '0;
    end else if (ctl_dp_reset) begin
      beat_s1 <= '0;
    end else if (step) begin
      beat_s1 <= beat_s1 + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      symbol_s1 <= cpr_fsync_symbol;
      tag_s1 <= cpr_fsync_tag;
      for (int pol = 0; pol < Pols; pol++) begin
        for (int index = 0; index < P; index++) begin
          marginal_s1[pol][index] <= (index % SubBlockSymbols == 0)
              && cpr_fsync_marginal[pol][index/SubBlockSymbols];
        end
      end
    end
  end

  for (genvar pol = 0; pol < Pols; pol++) begin : g_detect
    chd_fsync_detect #(
        .SymbolsPerBeat(P)
    ) u_detect (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (ctl_dp_reset),
        .step          (step),
        .threshold     (cfg_active.detect_threshold),
        .symbol_s1     (symbol_s1[pol]),
        .beat_s1       (beat_s1),
        .detect_valid  (detect_valid[pol]),
        .detect_beat   (detect_beat[pol]),
        .detect_hit    (detect_hit[pol]),
        .found         (found[pol]),
        .found_word    (found_word[pol]),
        .found_index   (found_index[pol]),
        .found_rotation(found_rotation[pol])
    );
  end

  chd_fsync_track #(
      .SymbolsPerBeat(P)
  ) u_track (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (search_clear),
      .step             (step),
      .missing_limit    (cfg_active.missing_limit),
      .detect_valid     (detect_valid[PolX]),
      .detect_beat      (detect_beat[PolX]),
      .detect_hit       (detect_hit),
      .found            (found),
      .found_word       (found_word),
      .found_index      (found_index),
      .found_rotation   (found_rotation),
      .locked           (locked),
      .swapped          (swapped),
      .word_found       (word_found),
      .singularity      (singularity),
      .singularity_pulse(fsync_mimo_singularity),
      .rotation         (rotation),
      .delay_x          (delay_x),
      .select_x         (select_x),
      .select_y         (select_y),
      .sf_beat          (sf_beat)
  );

  chd_fsync_align #(
      .SymbolsPerBeat(P)
  ) u_align (
      .clk        (clk),
      .step       (step),
      .clear      (track_clear),
      .slot_start (slot_start),
      .symbol_s1  (symbol_s1),
      .marginal_s1(marginal_s1),
      .tag_s1     (tag_s1),
      .swapped    (swapped),
      .delay_x    (delay_x),
      .select_x   (select_x),
      .select_y   (select_y),
      .tag_next   (tag_next),
      .symbol_a0  (symbol_a0),
      .marginal_a0(marginal_a0),
      .late_a0    (late_a0),
      .tag_a0     (tag_a0)
  );

  // Load the committed configuration
  chd_cfg_commit #(
      .Width    ($bits(fsync_cfg_t)),
      .OutDomain(1'b1)
  ) u_commit (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_dp_reset (ctl_dp_reset),
      .ctl_dp_commit(ctl_dp_commit),
      .cfg_next     (ctl_fsync_cfg),
      .beat_valid   (step),
      .beat_tag     (tag_next),
      .cfg_active   (cfg_active)
  );

  // Track from a superframe start
  assign beat_next = beat_s1 - sf_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_a0 <= '0;
      tracked_a0 <= 1'b0;
      tracking_q <= 1'b0;
    end else if (track_clear) begin
      beat_a0 <= '0;
      tracked_a0 <= 1'b0;
      tracking_q <= 1'b0;
    end else if (step) begin
      beat_a0 <= beat_next;
      tracked_a0 <= tracking_q || beat_next == '0;
      if (beat_next == '0) tracking_q <= 1'b1;
    end
  end

  // Start marks on the slot grid
  assign slot_start = track_clear || (int'(beat_next) & (SlotBeats - 1)) == 0;

  for (genvar pol = 0; pol < Pols; pol++) begin : g_slip
    chd_fsync_slip #(
        .SymbolsPerBeat(P),
        .Pol           (pol[0])
    ) u_slip (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (track_clear),
        .step          (step),
        .symbol_a0     (symbol_a0[pol]),
        .late_a0       (late_a0[pol]),
        .flag_a0       (marginal_a0[pol]),
        .beat_a0       (beat_a0),
        .tracked_a0    (tracked_a0),
        .initial_offset(rotation[pol]),
        .offset_table  (offset_table[pol]),
        .offset        (offset[pol]),
        .slip_add      (slip_add[pol])
    );
  end

  // Hold beat data in RAM
  chd_delay_line #(
      .Delay(Hold),
      .Width(HoldWidth)
  ) u_hold (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (ctl_dp_reset),
      .step    (step),
      .in_data ({late_a0, symbol_a0}),
      .out_data({late_dl, symbol_dl})
  );

  // Hold control and settings in flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_dl <= '0;
      tag_dl <= '0;
      mode_dl <= {Hold{ModeQpsk}};
      diff_decode_dl <= '0;
    end else if (ctl_dp_reset) begin
      beat_dl <= '0;
      tag_dl <= '0;
      mode_dl <= {Hold{ModeQpsk}};
      diff_decode_dl <= '0;
    end else if (step) begin
      beat_dl <= {beat_dl[Hold-1:1], beat_a0};
      tag_dl <= {tag_dl[Hold-1:1], tag_a0};
      mode_dl <= {mode_dl[Hold-1:1], cfg_active.mode};
      diff_decode_dl <= {diff_decode_dl[Hold-1:1], cfg_active.diff_decode};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_dl <= '0;
    end else if (track_clear) begin
      tracked_dl <= '0;
    end else if (step) begin
      tracked_dl <= {tracked_dl[Hold-1:1], tracked_a0};
    end
  end

  chd_fsync_output #(
      .SymbolsPerBeat(P)
  ) u_output (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (ctl_dp_reset),
      .step          (step),
      .symbol_dl     (symbol_dl),
      .late_dl       (late_dl),
      .beat_dl       (beat_dl[Hold]),
      .tracked_dl    (tracked_dl[Hold] && locked),
      .tag_dl        (tag_dl[Hold]),
      .mode_dl       (mode_dl[Hold]),
      .diff_decode_dl(diff_decode_dl[Hold]),
      .offset_table  (offset_table),
      .symbol_o2     (fsync_llr_symbol),
      .mask_o2       (fsync_llr_mask),
      .known_o2      (fsync_llr_pilot),
      .reference_o2  (fsync_llr_reference),
      .sf_start_o2   (fsync_llr_sf_start),
      .tag_o2        (fsync_llr_tag),
      .pilots_o2     (pilots_o2),
      .errors_o2     (errors_o2)
  );

  // Start once the line is full
  assign filled = fill_q == FillWidth'(LookAhead);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
      output_valid_q <= 1'b0;
    end else if (ctl_dp_reset) begin
      fill_q <= '0;
      output_valid_q <= 1'b0;
    end else begin
      if (step && !filled) fill_q <= fill_q + 1'b1;
      output_valid_q <= step && filled;
    end
  end

  // Drop output during soft reset
  assign fsync_llr_valid = output_valid_q && !ctl_dp_reset;

  // Count slips and pilot errors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsync_ctl_status.slip_count <= '0;
      fsync_ctl_status.pilot_error_count <= '0;
      fsync_ctl_status.pilot_count <= '0;
    end else if (ctl_dp_reset || ctl_fsync_ctrl.counter_clear) begin
      fsync_ctl_status.slip_count <= '0;
      fsync_ctl_status.pilot_error_count <= '0;
      fsync_ctl_status.pilot_count <= '0;
    end else if (step) begin
      fsync_ctl_status.slip_count <= saturate_add(
          fsync_ctl_status.slip_count, CounterWidth'(slip_add[PolX]) + CounterWidth'(slip_add[PolY])
      );
      if (filled) begin
        fsync_ctl_status.pilot_error_count <= saturate_add(
            fsync_ctl_status.pilot_error_count, CounterWidth'(errors_o2)
        );
        fsync_ctl_status.pilot_count <= saturate_add(
            fsync_ctl_status.pilot_count, CounterWidth'(pilots_o2)
        );
      end
    end
  end

  // Report each step's counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsync_ctl_status.pilot_error_increment <= '0;
      fsync_ctl_status.pilot_increment <= '0;
    end else begin
      fsync_ctl_status.pilot_error_increment <= (step && filled) ? 8'(errors_o2) : '0;
      fsync_ctl_status.pilot_increment <= (step && filled) ? 8'(pilots_o2) : '0;
    end
  end

  function automatic counter_t saturate_add(input counter_t count, input counter_t increment);
    logic [CounterWidth:0] sum;
    sum = {1'b0, count} + {1'b0, increment};
    return sum[CounterWidth] ? '1 : sum[CounterWidth-1:0];
  endfunction

  // Report the coming start tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsync_ctl_status.sf_out_beat  <= '0;
      fsync_ctl_status.sf_in_beat   <= '0;
      fsync_ctl_status.sf_tag_valid <= 1'b0;
    end else if (track_clear) begin
      fsync_ctl_status.sf_out_beat  <= '0;
      fsync_ctl_status.sf_in_beat   <= '0;
      fsync_ctl_status.sf_tag_valid <= 1'b0;
    end else if (step && beat_next == '0) begin
      fsync_ctl_status.sf_out_beat  <= tag_next.out_beat + BeatNumberWidth'(Ahead * Beats);
      fsync_ctl_status.sf_in_beat   <= tag_next.in_beat + BeatNumberWidth'(Ahead * Beats);
      fsync_ctl_status.sf_tag_valid <= 1'b1;
    end
  end

  assign fsync_ctl_status.locked = locked;
  assign fsync_ctl_status.word_found = word_found;
  assign fsync_ctl_status.swapped = swapped;
  assign fsync_ctl_status.quadrant_x = tracking_q ? offset[PolX] : rotation[PolX];
  assign fsync_ctl_status.quadrant_y = tracking_q ? offset[PolY] : rotation[PolY];
  assign fsync_ctl_status.singularity = singularity;

endmodule
