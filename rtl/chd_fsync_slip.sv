// Pilot offset decisions for one output polarization

module chd_fsync_slip
  import chd_pkg::*;
  import chd_frame_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    parameter bit Pol = 1'b0,
    localparam int BeatWidth = $clog2(SuperframeSymbols / SymbolsPerBeat),
    localparam int SlotLanes = (SymbolsPerBeat > SlotSymbols) ? SymbolsPerBeat / SlotSymbols : 1,
    localparam int RingSlots = 16
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,
    input  logic                              step,
    input  symbol_t [SymbolsPerBeat-1:0]      symbol_a0,
    input  logic    [     BeatWidth-1:0]      beat_a0,
    input  logic                              tracked_a0,
    input  logic                              start_a0,
    input  logic    [               1:0]      initial_offset,
    output logic    [     RingSlots-1:0][1:0] offset_table,
    output logic    [               1:0]      offset,
    output logic    [               2:0]      slip_add
);

  localparam int P = SymbolsPerBeat;
  localparam int Window = 8;
  localparam int SoftWidth = EqWidth + 1;
  localparam int SumWidth = 18;
  localparam int TrainingBeat = (WordSymbols - 1) / P;
  localparam int TrainingFirst = (WordSymbols - Window) % P;
  localparam int PrefixWidth = SumWidth + 1;
  localparam int TrainParts = 3;

  typedef logic signed [SoftWidth-1:0] soft_t;
  typedef logic signed [SoftWidth:0] cross_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [PrefixWidth-1:0] prefix_t;
  typedef logic signed [PrefixWidth+1:0] compare_t;
  typedef logic signed [SoftWidth+1:0] part_t;
  typedef logic signed [SoftWidth+2:0] total_t;

  soft_t [Window-1:0] train_u_p1;
  soft_t [Window-1:0] train_v_p1;
  part_t [TrainParts-1:0] train_u_p2;
  part_t [TrainParts-1:0] train_v_p2;
  total_t train_u_p3;
  total_t train_v_p3;
  soft_t [3:1][SlotLanes-1:0] pilot_u_q;
  soft_t [3:1][SlotLanes-1:0] pilot_v_q;
  cross_t [3:1][SlotLanes-1:0] pilot_a_q;
  cross_t [3:1][SlotLanes-1:0] pilot_b_q;
  logic [4:1][SlotLanes-1:0] lane_valid_q;
  logic [3:1][SlotLanes-1:0] lane_training_q;
  logic [4:1] start_q;
  sum_t [SlotLanes-1:0] lane_u;
  sum_t [SlotLanes-1:0] lane_v;
  sum_t [SlotLanes-1:0] lane_a;
  sum_t [SlotLanes-1:0] lane_b;

  sum_t running_u_q;
  sum_t running_v_q;
  sum_t running_a_q;
  sum_t running_b_q;
  sum_t [RingSlots-1:0] ring_u_q;
  sum_t [RingSlots-1:0] ring_v_q;
  sum_t [RingSlots-1:0] ring_a_q;
  sum_t [RingSlots-1:0] ring_b_q;
  logic [3:0] write_index_q;
  logic [3:0] written_q;
  logic [SlotLanes-1:0][3:0] decide_slot_w;

  prefix_t [SlotLanes-1:0][Window:1] prefix_u_d1;
  prefix_t [SlotLanes-1:0][Window:1] prefix_v_d1;
  prefix_t [SlotLanes-1:0][Window:1] prefix_a_d1;
  prefix_t [SlotLanes-1:0][Window:1] prefix_b_d1;
  logic [SlotLanes-1:0][7:0] pass_d2;
  logic [SlotLanes-1:0][3:0][2:0] at_least_d2;
  logic [SlotLanes-1:0][3:0][1:0] next_d3;
  logic [4:1][SlotLanes-1:0] decide_q;
  logic [4:1][SlotLanes-1:0][3:0] slot_q;
  logic [1:0] offset_q;

  // Turn a known symbol back by its known quadrant
  function automatic soft_t [1:0] soft_value(input symbol_t symbol, input logic [1:0] known);
    soft_t re;
    soft_t im;
    soft_t [1:0] value;
    re = SoftWidth'(symbol.re);
    im = SoftWidth'(symbol.im);
    case (known)
      2'd0: value = {im - re, re + im};
      2'd1: value = {-re - im, im - re};
      2'd2: value = {re - im, -re - im};
      default: value = {re + im, re - im};
    endcase
    return value;
  endfunction

  // Form the candidate combinations v - u and v + u of a known symbol
  function automatic cross_t [1:0] cross_value(input symbol_t symbol, input logic [1:0] known);
    cross_t re;
    cross_t im;
    cross_t [1:0] value;
    re = (SoftWidth + 1)'(symbol.re) <<< 1;
    im = (SoftWidth + 1)'(symbol.im) <<< 1;
    case (known)
      2'd0: value = {im, -re};
      2'd1: value = {-re, -im};
      2'd2: value = {-im, re};
      default: value = {re, im};
    endcase
    return value;
  endfunction

  function automatic logic [1:0] known_pilot(input logic [$clog2(SlotCount)-1:0] slot);
    return Pol ? SlotPilotsY[slot] : SlotPilotsX[slot];
  endfunction

  function automatic logic [1:0] known_word(input int index);
    return Pol ? WordY[index] : WordX[index];
  endfunction

  // Take the soft values of this beat's pilots and training tail
  always_ff @(posedge clk) begin
    if (step) begin
      for (int symbol = 0; symbol < Window; symbol++) begin
        soft_t [1:0] value;
        value =
            soft_value(symbol_a0[TrainingFirst+symbol], known_word(WordSymbols - Window + symbol));
        train_u_p1[symbol] <= value[0];
        train_v_p1[symbol] <= value[1];
      end
      for (int lane = 0; lane < SlotLanes; lane++) begin
        int position;
        logic [1:0] known;
        soft_t [1:0] value;
        cross_t [1:0] combined;
        position = int'(beat_a0) * P + lane * SlotSymbols;
        known = known_pilot($clog2(SlotCount)'(position / SlotSymbols));
        value = soft_value(symbol_a0[lane*SlotSymbols%P], known);
        combined = cross_value(symbol_a0[lane*SlotSymbols%P], known);
        pilot_u_q[1][lane] <= value[0];
        pilot_v_q[1][lane] <= value[1];
        pilot_a_q[1][lane] <= combined[0];
        pilot_b_q[1][lane] <= combined[1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= '0;
      lane_training_q <= '0;
      start_q <= '0;
    end else if (clear) begin
      lane_valid_q <= '0;
      lane_training_q <= '0;
      start_q <= '0;
    end else if (step) begin
      for (int lane = 0; lane < SlotLanes; lane++) begin
        int position;
        position = int'(beat_a0) * P + lane * SlotSymbols;
        if (P >= SlotSymbols) begin
          lane_valid_q[1][lane] <= tracked_a0;
          lane_training_q[1][lane] <= position == 0;
        end else begin
          lane_valid_q[1][lane] <= tracked_a0
              && (int'(beat_a0) == TrainingBeat || (position % SlotSymbols == 0 && position != 0));
          lane_training_q[1][lane] <= int'(beat_a0) == TrainingBeat;
        end
      end
      start_q[1] <= start_a0;
      lane_valid_q[4:2] <= lane_valid_q[3:1];
      lane_training_q[3:2] <= lane_training_q[2:1];
      start_q[4:2] <= start_q[3:1];
    end
  end

  // Sum the training tail in two levels of three
  always_ff @(posedge clk) begin
    if (step) begin
      for (int part = 0; part < TrainParts; part++) begin
        part_t sum_u;
        part_t sum_v;
        sum_u = '0;
        sum_v = '0;
        for (int symbol = 3 * part; symbol < 3 * part + 3 && symbol < Window; symbol++) begin
          sum_u = sum_u + part_t'(train_u_p1[symbol]);
          sum_v = sum_v + part_t'(train_v_p1[symbol]);
        end
        train_u_p2[part] <= sum_u;
        train_v_p2[part] <= sum_v;
      end
      train_u_p3 <= total_t'(train_u_p2[0]) + total_t'(train_u_p2[1]) + total_t'(train_u_p2[2]);
      train_v_p3 <= total_t'(train_v_p2[0]) + total_t'(train_v_p2[1]) + total_t'(train_v_p2[2]);
      pilot_u_q[3:2] <= pilot_u_q[2:1];
      pilot_v_q[3:2] <= pilot_v_q[2:1];
      pilot_a_q[3:2] <= pilot_a_q[2:1];
      pilot_b_q[3:2] <= pilot_b_q[2:1];
    end
  end

  // Add up the slot values of the beat lane by lane, so that the ring update
  // below needs one two-operand add per lane
  always_ff @(posedge clk) begin
    if (step) begin
      soft_t train_u;
      soft_t train_v;
      sum_t  sum_u;
      sum_t  sum_v;
      sum_t  sum_a;
      sum_t  sum_b;
      train_u = SoftWidth'(train_u_p3 >>> 3);
      train_v = SoftWidth'(train_v_p3 >>> 3);
      sum_u   = '0;
      sum_v   = '0;
      sum_a   = '0;
      sum_b   = '0;
      for (int lane = 0; lane < SlotLanes; lane++) begin
        if (lane_valid_q[3][lane] && lane_training_q[3][lane]) begin
          sum_u = sum_u + SumWidth'(train_u);
          sum_v = sum_v + SumWidth'(train_v);
          sum_a = sum_a + SumWidth'(train_v) - SumWidth'(train_u);
          sum_b = sum_b + SumWidth'(train_v) + SumWidth'(train_u);
        end else if (lane_valid_q[3][lane]) begin
          sum_u = sum_u + SumWidth'(pilot_u_q[3][lane]);
          sum_v = sum_v + SumWidth'(pilot_v_q[3][lane]);
          sum_a = sum_a + SumWidth'(pilot_a_q[3][lane]);
          sum_b = sum_b + SumWidth'(pilot_b_q[3][lane]);
        end
        lane_u[lane] <= sum_u;
        lane_v[lane] <= sum_v;
        lane_a[lane] <= sum_a;
        lane_b[lane] <= sum_b;
      end
    end
  end

  // Accumulate the slot values into the ring of running sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_u_q <= '0;
      running_v_q <= '0;
      running_a_q <= '0;
      running_b_q <= '0;
      ring_u_q <= '0;
      ring_v_q <= '0;
      ring_a_q <= '0;
      ring_b_q <= '0;
      write_index_q <= '0;
      written_q <= '0;
      decide_q[1] <= '0;
      slot_q[1] <= '0;
    end else if (clear) begin
      running_u_q <= '0;
      running_v_q <= '0;
      running_a_q <= '0;
      running_b_q <= '0;
      ring_u_q <= '0;
      ring_v_q <= '0;
      ring_a_q <= '0;
      ring_b_q <= '0;
      write_index_q <= '0;
      written_q <= '0;
      decide_q[1] <= '0;
      slot_q[1] <= '0;
    end else if (step) begin
      sum_t base_u;
      sum_t base_v;
      sum_t base_a;
      sum_t base_b;
      logic [3:0] index;
      logic [3:0] count;
      base_u = start_q[4] ? '0 : running_u_q;
      base_v = start_q[4] ? '0 : running_v_q;
      base_a = start_q[4] ? '0 : running_a_q;
      base_b = start_q[4] ? '0 : running_b_q;
      index  = start_q[4] ? 4'd0 : write_index_q;
      count  = start_q[4] ? 4'd0 : written_q;
      if (start_q[4]) begin
        ring_u_q[0] <= '0;
        ring_v_q[0] <= '0;
        ring_a_q[0] <= '0;
        ring_b_q[0] <= '0;
      end
      for (int lane = 0; lane < SlotLanes; lane++) begin
        decide_q[1][lane] <= 1'b0;
        slot_q[1][lane]   <= index - 4'd7;
        if (lane_valid_q[4][lane]) begin
          ring_u_q[index+4'd1] <= base_u + lane_u[lane];
          ring_v_q[index+4'd1] <= base_v + lane_v[lane];
          ring_a_q[index+4'd1] <= base_a + lane_a[lane];
          ring_b_q[index+4'd1] <= base_b + lane_b[lane];
          decide_q[1][lane] <= count >= 4'd7;
          index = index + 4'd1;
          if (count < 4'd8) count = count + 4'd1;
        end
      end
      running_u_q <= base_u + lane_u[SlotLanes-1];
      running_v_q <= base_v + lane_v[SlotLanes-1];
      running_a_q <= base_a + lane_a[SlotLanes-1];
      running_b_q <= base_b + lane_b[SlotLanes-1];
      write_index_q <= index;
      written_q <= count;
    end
  end

  assign decide_slot_w = slot_q[1];

  // Take differences of the running sums at their own width, because they wrap
  always_ff @(posedge clk) begin
    if (step) begin
      for (int lane = 0; lane < SlotLanes; lane++) begin
        for (int m = 1; m <= Window; m++) begin
          prefix_u_d1[lane][m] <= PrefixWidth'(sum_t'(ring_u_q[decide_slot_w[lane]+4'(m)]
              - ring_u_q[decide_slot_w[lane]]));
          prefix_v_d1[lane][m] <= PrefixWidth'(sum_t'(ring_v_q[decide_slot_w[lane]+4'(m)]
              - ring_v_q[decide_slot_w[lane]]));
          prefix_a_d1[lane][m] <= PrefixWidth'(sum_t'(ring_a_q[decide_slot_w[lane]+4'(m)]
              - ring_a_q[decide_slot_w[lane]]));
          prefix_b_d1[lane][m] <= PrefixWidth'(sum_t'(ring_b_q[decide_slot_w[lane]+4'(m)]
              - ring_b_q[decide_slot_w[lane]]));
        end
      end
    end
  end

  // Test every prefix for each sign of each difference
  always_ff @(posedge clk) begin
    if (step) begin
      for (int lane = 0; lane < SlotLanes; lane++) begin
        logic [7:0] pass;
        pass = '1;
        for (int m = 1; m <= Window; m++) begin
          if (prefix_u_d1[lane][m] <= 0) pass[0] = 1'b0;
          if (prefix_u_d1[lane][m] >= 0) pass[1] = 1'b0;
          if (prefix_v_d1[lane][m] <= 0) pass[2] = 1'b0;
          if (prefix_v_d1[lane][m] >= 0) pass[3] = 1'b0;
          if (prefix_a_d1[lane][m] <= 0) pass[4] = 1'b0;
          if (prefix_a_d1[lane][m] >= 0) pass[5] = 1'b0;
          if (prefix_b_d1[lane][m] <= 0) pass[6] = 1'b0;
          if (prefix_b_d1[lane][m] >= 0) pass[7] = 1'b0;
        end
        pass_d2[lane] <= pass;
      end
    end
  end

  // Compare the full sums of the candidates in pairs, one addition each
  always_ff @(posedge clk) begin
    if (step) begin
      for (int lane = 0; lane < SlotLanes; lane++) begin
        compare_t twice_u;
        compare_t twice_v;
        compare_t total_a;
        compare_t total_b;
        compare_t a_plus_b;
        compare_t a_plus_2u;
        compare_t twice_u_minus_b;
        compare_t a_minus_b;
        compare_t twice_v_minus_b;
        compare_t twice_v_minus_a;
        twice_u = compare_t'(prefix_u_d1[lane][Window]) <<< 1;
        twice_v = compare_t'(prefix_v_d1[lane][Window]) <<< 1;
        total_a = compare_t'(prefix_a_d1[lane][Window]);
        total_b = compare_t'(prefix_b_d1[lane][Window]);
        a_plus_b = total_a + total_b;
        a_plus_2u = total_a + twice_u;
        twice_u_minus_b = twice_u - total_b;
        a_minus_b = total_a - total_b;
        twice_v_minus_b = twice_v - total_b;
        twice_v_minus_a = twice_v - total_a;
        at_least_d2[lane][0] <= {twice_u_minus_b >= 0, a_plus_2u >= 0, a_plus_b >= 0};
        at_least_d2[lane][1] <= {twice_v_minus_a >= 0, twice_v_minus_b >= 0, a_minus_b >= 0};
        at_least_d2[lane][2] <= {twice_u_minus_b <= 0, a_plus_2u <= 0, a_plus_b <= 0};
        at_least_d2[lane][3] <= {twice_v_minus_a <= 0, twice_v_minus_b <= 0, a_minus_b <= 0};
      end
    end
  end

  // Choose the next offset for each current offset, the lowest candidate on a tie
  always_ff @(posedge clk) begin
    if (step) begin
      for (int lane = 0; lane < SlotLanes; lane++) begin
        logic [7:0] pass;
        pass = pass_d2[lane];
        for (int current = 0; current < 4; current++) begin
          logic [2:0] candidate_pass;
          logic [2:0] at_least;
          logic [2:0] wins;
          case (current)
            0: candidate_pass = {pass[1], pass[7], pass[4]};
            1: candidate_pass = {pass[3], pass[5], pass[7]};
            2: candidate_pass = {pass[0], pass[6], pass[5]};
            default: candidate_pass = {pass[2], pass[4], pass[6]};
          endcase
          at_least = at_least_d2[lane][current];
          wins[0] = candidate_pass[0] && (!candidate_pass[1] || at_least[0])
              && (!candidate_pass[2] || at_least[1]);
          wins[1] = candidate_pass[1] && (!candidate_pass[0] || !at_least[0])
              && (!candidate_pass[2] || at_least[2]);
          wins[2] = candidate_pass[2] && (!candidate_pass[0] || !at_least[1])
              && (!candidate_pass[1] || !at_least[2]);
          if (wins[0]) next_d3[lane][current] <= 2'(current) + 2'd1;
          else if (wins[1]) next_d3[lane][current] <= 2'(current) + 2'd3;
          else if (wins[2]) next_d3[lane][current] <= 2'(current) + 2'd2;
          else next_d3[lane][current] <= 2'(current);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_q[4:2] <= '0;
      slot_q[4:2]   <= '0;
    end else if (clear) begin
      decide_q[4:2] <= '0;
      slot_q[4:2]   <= '0;
    end else if (step) begin
      decide_q[4:2] <= decide_q[3:1];
      slot_q[4:2]   <= slot_q[3:1];
    end
  end

  // Apply the decisions in slot order and count the slips
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q <= '0;
      offset_table <= '0;
      slip_add <= '0;
    end else if (clear) begin
      offset_q <= '0;
      offset_table <= '0;
      slip_add <= '0;
    end else if (step) begin
      logic [1:0] current;
      logic [1:0] next;
      logic [1:0] change;
      logic [2:0] total;
      current = start_q[4] ? initial_offset : offset_q;
      total   = '0;
      for (int lane = 0; lane < SlotLanes; lane++) begin
        if (decide_q[4][lane]) begin
          next   = next_d3[lane][current];
          change = next - current;
          total  = total + (change == 2'd2 ? 3'd2 : change == 2'd0 ? 3'd0 : 3'd1);
          offset_table[slot_q[4][lane]] <= next;
          current = next;
        end
      end
      offset_q <= current;
      slip_add <= total;
    end
  end

  assign offset = offset_q;

endmodule
