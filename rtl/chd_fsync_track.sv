// Candidate tracking and lock

module chd_fsync_track
  import chd_pkg::*;
  import chd_frame_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    localparam int BeatWidth = $clog2(SuperframeSymbols / SymbolsPerBeat),
    localparam int IndexWidth = $clog2(SymbolsPerBeat),
    localparam int PositionWidth = $clog2(SuperframeSymbols),
    localparam int DelayWidth = $clog2(SymbolsPerBeat + 17),
    localparam int Delays = SymbolsPerBeat + 17
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         clear,
    input  logic                                                         step,
    input  logic [           3:0]                                        missing_limit,
    input  logic                                                         detect_valid,
    input  logic [ BeatWidth-1:0]                                        detect_beat,
    input  logic [      Pols-1:0][SequenceWords-1:0][SymbolsPerBeat-1:0] detect_hit,
    input  logic [      Pols-1:0]                                        found,
    input  logic [      Pols-1:0]                                        found_word,
    input  logic [      Pols-1:0][   IndexWidth-1:0]                     found_index,
    input  logic [      Pols-1:0][              1:0]                     found_rotation,
    output logic                                                         locked,
    output logic                                                         swapped,
    output logic                                                         word_found,
    output logic                                                         singularity,
    output logic                                                         singularity_pulse,
    output logic [      Pols-1:0][              1:0]                     rotation,
    output logic [DelayWidth-1:0]                                        delay_x,
    output logic [    Delays-1:0]                                        select_x,
    output logic [    Delays-1:0]                                        select_y,
    output logic [ BeatWidth-1:0]                                        sf_beat
);

  localparam int MaxSkew = 8;

  logic [Pols-1:0] candidate_q;
  logic [Pols-1:0] confirmed_q;
  logic [Pols-1:0] word_q;
  logic [Pols-1:0][PositionWidth-1:0] last_q;
  logic [Pols-1:0][1:0] rotation_q;
  logic [Pols-1:0][3:0] miss_q;
  logic [Pols-1:0] seen_q;
  logic singularity_q;
  logic [Pols-1:0] expected;
  logic [Pols-1:0] present;
  logic [Pols-1:0] drop;
  logic [3:0] limit;
  logic x_stream;
  logic signed [PositionWidth-1:0] skew_q;
  logic [IndexWidth-1:0] barrel_q;
  logic [DelayWidth-1:0] target_x_q;
  logic [DelayWidth-1:0] target_y_q;
  logic lock_ready;
  logic [PositionWidth-1:0] sf_position;

  assign limit = (missing_limit == 4'd0) ? 4'd1 : missing_limit;

  // Check candidates at last symbol
  always_comb begin
    for (int pol = 0; pol < Pols; pol++) begin
      expected[pol] = candidate_q[pol] && (detect_beat == last_q[pol][PositionWidth-1:IndexWidth]);
      present[pol] = detect_hit[pol][word_q[pol]][last_q[pol][IndexWidth-1:0]];
      drop[pol] = locked && expected[pol] && !present[pol] && (miss_q[pol] + 4'd1 >= limit);
    end
  end

  // Lock on two confirmed candidates
  assign x_stream = word_q[0];
  assign lock_ready = &confirmed_q && (word_q[0] != word_q[1])
      && (skew_q <= PositionWidth'(MaxSkew)) && (skew_q >= -PositionWidth'(MaxSkew));

  // Register the skew and the barrel shift, because a candidate is stable long before its lock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_q   <= '0;
      barrel_q <= '0;
    end else begin
      skew_q   <= $signed(last_q[!x_stream] - last_q[x_stream]);
      barrel_q <= IndexWidth'(PositionWidth'(WordSymbols - 1 - MaxSkew) - last_q[x_stream]);
    end
  end

  // Form both delays early
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_x_q <= '0;
      target_y_q <= '0;
    end else begin
      target_x_q <= DelayWidth'(MaxSkew) + DelayWidth'(barrel_q);
      target_y_q <= DelayWidth'(MaxSkew) + DelayWidth'(barrel_q) - DelayWidth'(skew_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_q <= '0;
      confirmed_q <= '0;
      word_q <= '0;
      last_q <= '0;
      rotation_q <= '0;
      miss_q <= '0;
      seen_q <= '0;
      locked <= 1'b0;
      swapped <= 1'b0;
    end else if (clear || (step && detect_valid && |drop)) begin
      candidate_q <= '0;
      confirmed_q <= '0;
      word_q <= '0;
      last_q <= '0;
      rotation_q <= '0;
      miss_q <= '0;
      seen_q <= '0;
      locked <= 1'b0;
      swapped <= 1'b0;
    end else if (step && detect_valid) begin
      for (int pol = 0; pol < Pols; pol++) begin
        if (locked) begin
          if (expected[pol]) begin
            seen_q[pol] <= present[pol];
            miss_q[pol] <= present[pol] ? 4'd0 : miss_q[pol] + 4'd1;
          end
        end else if (expected[pol] && present[pol]) begin
          confirmed_q[pol] <= 1'b1;
          seen_q[pol] <= 1'b1;
          if (found[pol] && found_word[pol] == word_q[pol]
              && found_index[pol] == last_q[pol][IndexWidth-1:0]) begin
            rotation_q[pol] <= found_rotation[pol];
          end
        end else if (expected[pol] || !candidate_q[pol]) begin
          candidate_q[pol] <= found[pol];
          confirmed_q[pol] <= 1'b0;
          seen_q[pol] <= 1'b0;
          word_q[pol] <= found_word[pol];
          last_q[pol] <= {detect_beat, found_index[pol]};
          rotation_q[pol] <= found_rotation[pol];
        end
      end
      if (!locked && lock_ready) begin
        locked  <= 1'b1;
        swapped <= x_stream;
      end
    end
  end

  // Align starts to beat boundary
  assign sf_position = last_q[x_stream] + PositionWidth'(barrel_q)
      - PositionWidth'(WordSymbols - 1 - MaxSkew);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_x  <= '0;
      select_x <= Delays'(1);
      select_y <= Delays'(1);
      sf_beat  <= '0;
    end else if (clear || !locked) begin
      delay_x  <= '0;
      select_x <= Delays'(1);
      select_y <= Delays'(1);
      sf_beat  <= '0;
      if (!clear && step && detect_valid && !locked && lock_ready) begin
        delay_x  <= target_x_q;
        select_x <= Delays'(1) << target_x_q;
        select_y <= Delays'(1) << target_y_q;
        sf_beat  <= BeatWidth'(sf_position >> IndexWidth);
      end
    end
  end

  // Flag a repeated word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      singularity_q <= 1'b0;
      singularity_pulse <= 1'b0;
    end else if (clear) begin
      singularity_q <= 1'b0;
      singularity_pulse <= 1'b0;
    end else begin
      singularity_q <= &candidate_q && (word_q[0] == word_q[1]);
      singularity_pulse <= &candidate_q && (word_q[0] == word_q[1]) && !singularity_q;
    end
  end

  assign singularity = singularity_q;
  assign word_found = &seen_q;
  assign rotation[PolX] = rotation_q[swapped];
  assign rotation[PolY] = rotation_q[!swapped];

endmodule
