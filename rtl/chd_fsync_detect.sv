// Training-word detector

module chd_fsync_detect
  import chd_pkg::*;
  import chd_frame_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    localparam int BeatWidth = $clog2(SuperframeSymbols / SymbolsPerBeat),
    localparam int IndexWidth = $clog2(SymbolsPerBeat)
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             clear,
    input  logic                                             step,
    input  logic    [               5:0]                     threshold,
    input  symbol_t [SymbolsPerBeat-1:0]                     symbol_s1,
    input  logic    [     BeatWidth-1:0]                     beat_s1,
    output logic                                             detect_valid,
    output logic    [     BeatWidth-1:0]                     detect_beat,
    output logic    [ SequenceWords-1:0][SymbolsPerBeat-1:0] detect_hit,
    output logic                                             found,
    output logic                                             found_word,
    output logic    [    IndexWidth-1:0]                     found_index,
    output logic    [               1:0]                     found_rotation
);

  localparam int P = SymbolsPerBeat;
  localparam int Window = P + WordSymbols;
  localparam int CountSteps = 3;
  localparam int HitStep = 1 + CountSteps + 1;
  localparam int Steps = HitStep + 1 + 1 + CountSteps + 2;

  logic [WordSymbols-1:0][1:0] history_q;
  logic [Window-1:0][1:0] window;
  logic [SequenceWords-1:0][P-1:0][63:0] agree_d1;
  logic [SequenceWords-1:0][P-1:0][6:0] count_d4;
  logic [SequenceWords-1:0][P-1:0] hit_d5;
  logic [Steps:1] valid_q;
  logic [Steps:1][BeatWidth-1:0] beat_q;
  logic [HitStep+1:1][Window-1:0][1:0] window_q;
  logic [Steps:HitStep+1][SequenceWords-1:0][P-1:0] hit_q;
  logic found_d6;
  logic word_d6;
  logic [IndexWidth-1:0] index_d6;
  logic [Steps:HitStep+1] found_q;
  logic [Steps:HitStep+1] word_q;
  logic [Steps:HitStep+1][IndexWidth-1:0] index_q;
  logic [3:0][63:0] offset_d7;
  logic [3:0][6:0] offset_count;
  logic [1:0] rotation;
  logic [1:0][1:0] pair_index_q;
  logic [1:0][6:0] pair_count_q;

  // Slice quadrants into window
  always_comb begin
    window[WordSymbols-1:0] = history_q;
    for (int index = 0; index < P; index++) begin
      window[WordSymbols+index] = {
        symbol_s1[index].im[EqWidth-1],
        symbol_s1[index].re[EqWidth-1] ^ symbol_s1[index].im[EqWidth-1]
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else if (clear) begin
      history_q <= '0;
    end else if (step) begin
      history_q <= window[Window-1:P];
    end
  end

  // Compare words at every position
  always_ff @(posedge clk) begin
    if (step) begin
      for (int word = 0; word < SequenceWords; word++) begin
        for (int index = 0; index < P; index++) begin
          agree_d1[word][index][0] <= 1'b0;
          for (int symbol = 1; symbol < WordSymbols; symbol++) begin
            agree_d1[word][index][symbol] <=
                (window[index+1+symbol] - window[index+symbol])
                == (word == 0 ? WordX[symbol] - WordX[symbol-1] : WordY[symbol] - WordY[symbol-1]);
          end
        end
      end
    end
  end

  for (genvar word = 0; word < SequenceWords; word++) begin : g_word
    for (genvar index = 0; index < P; index++) begin : g_index
      chd_fsync_popcount u_count (
          .clk  (clk),
          .step (step),
          .bits (agree_d1[word][index]),
          .count(count_d4[word][index])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      for (int word = 0; word < SequenceWords; word++) begin
        for (int index = 0; index < P; index++) begin
          hit_d5[word][index] <= count_d4[word][index] >= {1'b0, threshold};
        end
      end
    end
  end

  // Take lowest hit, X first
  always_comb begin
    found_d6 = 1'b0;
    word_d6  = 1'b0;
    index_d6 = '0;
    for (int index = P - 1; index >= 0; index--) begin
      if (hit_d5[0][index] || hit_d5[1][index]) begin
        found_d6 = 1'b1;
        word_d6  = !hit_d5[0][index];
        index_d6 = IndexWidth'(index);
      end
    end
  end

  // Count winning word offsets
  always_ff @(posedge clk) begin
    if (step) begin
      for (int symbol = 0; symbol < WordSymbols; symbol++) begin
        logic [1:0] offset;
        offset = window_q[HitStep+1][int'(index_q[HitStep+1])+1+symbol]
            - (word_q[HitStep+1] ? WordY[symbol] : WordX[symbol]);
        for (int value = 0; value < 4; value++) begin
          offset_d7[value][symbol] <= offset == 2'(value);
        end
      end
    end
  end

  for (genvar value = 0; value < 4; value++) begin : g_offset
    chd_fsync_popcount u_count (
        .clk  (clk),
        .step (step),
        .bits (offset_d7[value]),
        .count(offset_count[value])
    );
  end

  // Pick most frequent offset
  always_ff @(posedge clk) begin
    if (step) begin
      pair_index_q[0] <= (offset_count[1] > offset_count[0]) ? 2'd1 : 2'd0;
      pair_count_q[0] <= (offset_count[1] > offset_count[0]) ? offset_count[1] : offset_count[0];
      pair_index_q[1] <= (offset_count[3] > offset_count[2]) ? 2'd3 : 2'd2;
      pair_count_q[1] <= (offset_count[3] > offset_count[2]) ? offset_count[3] : offset_count[2];
    end
  end

  assign rotation = (pair_count_q[1] > pair_count_q[0]) ? pair_index_q[1] : pair_index_q[0];

  // Carry beat, window and hits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else if (step) begin
      valid_q <= {valid_q[Steps-1:1], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      beat_q <= {beat_q[Steps-1:1], beat_s1};
      window_q <= {window_q[HitStep:1], window};
      hit_q <= {hit_q[Steps-1:HitStep+1], hit_d5};
      found_q <= {found_q[Steps-1:HitStep+1], found_d6};
      word_q <= {word_q[Steps-1:HitStep+1], word_d6};
      index_q <= {index_q[Steps-1:HitStep+1], index_d6};
      found_rotation <= rotation;
    end
  end

  assign detect_valid = valid_q[Steps];
  assign detect_beat = beat_q[Steps];
  assign detect_hit = hit_q[Steps];
  assign found = found_q[Steps] && valid_q[Steps];
  assign found_word = word_q[Steps];
  assign found_index = index_q[Steps];

endmodule
