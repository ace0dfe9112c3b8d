// Pilot offset decisions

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
    input  logic    [SymbolsPerBeat-1:0]      late_a0,
    input  logic    [SymbolsPerBeat-1:0]      flag_a0,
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
  localparam int Steps = Window - 1;
  localparam int SoftWidth = EqWidth + 1;
  localparam int PathWidth = 18;
  localparam int TrainingBeat = (WordSymbols - 1) / P;
  localparam int TrainingFirst = (WordSymbols - Window) % P;
  localparam int TrainParts = 3;
  localparam int RingWidth = $clog2(RingSlots);
  localparam int SlotShift = $clog2(SlotSymbols);
  localparam int LaneLast = (P > SlotSymbols) ? SlotSymbols : P;
  localparam int PilotReach = 7;
  localparam int PilotShift = 3;
  localparam int ReadDepth = 2;
  localparam int DecideDepth = ReadDepth + 2 * Steps + 2;

  // Change penalties in soft-value units, where a clean QPSK pilot scores 1,024.
  // A flag stands for one quarter turn, so the second quarter of a half turn
  // costs the slip penalty even where the slot is flagged.
  localparam int SlipPenalty = 1152;
  localparam int MarginalPenalty = 32;

  typedef logic signed [SoftWidth-1:0] soft_t;
  typedef logic signed [SoftWidth+1:0] part_t;
  typedef logic signed [SoftWidth+2:0] total_t;
  typedef logic signed [PathWidth-1:0] path_t;
  typedef logic signed [SoftWidth:0] score_t;
  typedef logic [RingWidth-1:0] ring_index_t;

  soft_t [Window-1:0] train_u_p1;
  soft_t [Window-1:0] train_v_p1;
  part_t [TrainParts-1:0] train_u_p2;
  part_t [TrainParts-1:0] train_v_p2;
  total_t train_u_p3;
  total_t train_v_p3;
  soft_t [3:1][SlotLanes-1:0] pilot_u_q;
  soft_t [3:1][SlotLanes-1:0] pilot_v_q;
  logic [4:1][SlotLanes-1:0] lane_valid_q;
  logic [3:1][SlotLanes-1:0] lane_training_q;
  logic [4:1][SlotLanes-1:0] flag_valid_q;
  logic [4:1][SlotLanes-1:0] flag_q;
  logic [4:1][SlotLanes-1:0] early_q;
  logic [3:1][SlotLanes-1:0] lone_q;
  logic [PilotReach-1:0] flag_tail_q;
  ring_index_t [4:1][SlotLanes-1:0] lane_slot_q;
  logic [4:1] start_q;
  soft_t [SlotLanes-1:0] value_u_q;
  soft_t [SlotLanes-1:0] value_v_q;

  soft_t [RingSlots-1:0] ring_u_q;
  soft_t [RingSlots-1:0] ring_v_q;
  logic [RingSlots-1:0] ring_flag_q;
  logic [3:0] written_q;

  logic [DecideDepth:1][SlotLanes-1:0] decide_q;
  ring_index_t [DecideDepth:1][SlotLanes-1:0] window_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // Synthesis drops unread stages
  soft_t [DecideDepth-1:ReadDepth][SlotLanes-1:0][Window-1:0] window_u_q;
  soft_t [DecideDepth-1:ReadDepth][SlotLanes-1:0][Window-1:0] window_v_q;
  logic [DecideDepth:ReadDepth][SlotLanes-1:0][Window-1:0] window_flag_q;
  logic [Steps+1:1][SlotLanes-1:0][3:0] high_up_q;
  score_t [Steps+1:1][SlotLanes-1:0][3:0] slot_score_q;
  /* verilator lint_on UNUSEDSIGNAL */

  path_t [Steps:0][SlotLanes-1:0][3:0] metric_q;
  path_t [Steps+1:1][SlotLanes-1:0][3:0] high_q;
  path_t [Steps+1:1][SlotLanes-1:0][3:0] even_q;
  logic [Steps+1:1][SlotLanes-1:0][3:0] far_q;
  logic [SlotLanes-1:0][3:0][1:0] next_q;
  logic [1:0] offset_q;

  // Undo the known quadrant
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

  function automatic logic [1:0] known_pilot(input logic [$clog2(SlotCount)-1:0] slot);
    return Pol ? SlotPilotsY[slot] : SlotPilotsX[slot];
  endfunction

  function automatic logic [1:0] known_word(input int index);
    return Pol ? WordY[index] : WordX[index];
  endfunction

  // Score one offset of a slot
  function automatic score_t score(input soft_t u, input soft_t v, input logic [1:0] state);
    score_t value;
    value = state[0] ? score_t'(v) : score_t'(u);
    return state[1] ? -value : value;
  endfunction

  function automatic path_t penalty(input logic marginal);
    return marginal ? PathWidth'(MarginalPenalty) : PathWidth'(SlipPenalty);
  endfunction

  // Locate a lane's first symbol
  function automatic int lane_position(input logic [BeatWidth-1:0] beat, input int lane);
    return (int'(beat) << $clog2(P)) + (lane << SlotShift);
  endfunction

  // Take pilot and tail values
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
        logic  [1:0] known;
        soft_t [1:0] value;
        known = known_pilot($clog2(SlotCount)'(lane_position(beat_a0, lane) >> SlotShift));
        value = soft_value(symbol_a0[lane*SlotSymbols%P], known);
        pilot_u_q[1][lane] <= value[0];
        pilot_v_q[1][lane] <= value[1];
      end
    end
  end

  // Mark slots and flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= '0;
      lane_training_q <= '0;
      flag_valid_q <= '0;
      flag_q <= '0;
      early_q <= '0;
      lone_q <= '0;
      flag_tail_q <= '0;
      lane_slot_q <= '0;
      start_q <= '0;
    end else if (clear) begin
      lane_valid_q <= '0;
      lane_training_q <= '0;
      flag_valid_q <= '0;
      flag_q <= '0;
      early_q <= '0;
      lone_q <= '0;
      flag_tail_q <= '0;
      lane_slot_q <= '0;
      start_q <= '0;
    end else if (step) begin
      for (int lane = 0; lane < SlotLanes; lane++) begin
        int position;
        logic at_pilot;
        logic [PilotReach+P-1:0] history;
        position = lane_position(beat_a0, lane);
        at_pilot = (position & (SlotSymbols - 1)) == 0;
        history  = {flag_a0, flag_tail_q};
        if (P >= SlotSymbols) begin
          lane_valid_q[1][lane] <= tracked_a0;
          lane_training_q[1][lane] <= position == 0;
        end else begin
          lane_valid_q[1][lane] <= tracked_a0
              && (int'(beat_a0) == TrainingBeat || (at_pilot && position != 0));
          lane_training_q[1][lane] <= int'(beat_a0) == TrainingBeat;
        end
        flag_valid_q[1][lane] <= tracked_a0;
        flag_q[1][lane] <= late_a0[lane*SlotSymbols+LaneLast-1];
        early_q[1][lane] <= at_pilot && (|flag_a0[lane*SlotSymbols%P+:PilotReach+1]);

        // Find pilots beside one flag
        lone_q[1][lane] <= at_pilot && position != 0 && $onehot(
            history[lane*SlotSymbols%P+:2*PilotReach+1]
        );
        lane_slot_q[1][lane] <= RingWidth'(position >> SlotShift);
      end
      start_q[1] <= start_a0;
      lane_valid_q[4:2] <= lane_valid_q[3:1];
      lane_training_q[3:2] <= lane_training_q[2:1];
      flag_valid_q[4:2] <= flag_valid_q[3:1];
      flag_q[4:2] <= flag_q[3:1];
      early_q[4:2] <= early_q[3:1];
      lone_q[3:2] <= lone_q[2:1];
      flag_tail_q <= flag_a0[P-1-:PilotReach];
      lane_slot_q[4:2] <= lane_slot_q[3:1];
      start_q[4:2] <= start_q[3:1];
    end
  end

  // Sum the training tail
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
    end
  end

  // Pick each lane's value
  always_ff @(posedge clk) begin
    if (step) begin
      for (int lane = 0; lane < SlotLanes; lane++) begin
        if (lane_training_q[3][lane]) begin
          value_u_q[lane] <= SoftWidth'(train_u_p3 >>> 3);
          value_v_q[lane] <= SoftWidth'(train_v_p3 >>> 3);
        end else if (lone_q[3][lane]) begin
          // Weaken a pilot with a lone flag beside it, because that one flag makes the changes
          // on both sides of the pilot cheap, and the pilot alone would decide an excursion.
          value_u_q[lane] <= pilot_u_q[3][lane] >>> PilotShift;
          value_v_q[lane] <= pilot_v_q[3][lane] >>> PilotShift;
        end else begin
          value_u_q[lane] <= pilot_u_q[3][lane];
          value_v_q[lane] <= pilot_v_q[3][lane];
        end
      end
    end
  end

  // Write the slot ring
  always_ff @(posedge clk) begin
    if (step) begin
      for (int lane = 0; lane < SlotLanes; lane++) begin
        if (lane_valid_q[4][lane]) begin
          ring_u_q[lane_slot_q[4][lane]] <= value_u_q[lane];
          ring_v_q[lane_slot_q[4][lane]] <= value_v_q[lane];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_flag_q <= '0;
      written_q   <= '0;
      decide_q[1] <= '0;
      window_q[1] <= '0;
    end else if (clear) begin
      ring_flag_q <= '0;
      written_q   <= '0;
      decide_q[1] <= '0;
      window_q[1] <= '0;
    end else if (step) begin
      logic [3:0] count;
      count = start_q[4] ? 4'd0 : written_q;
      if (start_q[4]) ring_flag_q <= '0;
      for (int lane = 0; lane < SlotLanes; lane++) begin
        decide_q[1][lane] <= 1'b0;
        window_q[1][lane] <= lane_slot_q[4][lane] - RingWidth'(Steps);
        if (flag_valid_q[4][lane]) begin
          ring_flag_q[lane_slot_q[4][lane]] <= flag_q[4][lane];
        end
        if (lane_valid_q[4][lane]) begin
          decide_q[1][lane] <= count >= 4'(Steps);
          if (count < 4'(Window)) count = count + 4'd1;
        end
      end

      // Flag the preceding slot
      for (int lane = 0; lane < SlotLanes; lane++) begin
        if (flag_valid_q[4][lane] && early_q[4][lane] && !(start_q[4] && lane == 0)) begin
          ring_flag_q[lane_slot_q[4][lane]-1'b1] <= 1'b1;
        end
      end
      written_q <= count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_q[DecideDepth:2] <= '0;
      window_q[DecideDepth:2] <= '0;
    end else if (clear) begin
      decide_q[DecideDepth:2] <= '0;
      window_q[DecideDepth:2] <= '0;
    end else if (step) begin
      decide_q[DecideDepth:2] <= decide_q[DecideDepth-1:1];
      window_q[DecideDepth:2] <= window_q[DecideDepth-1:1];
    end
  end

  // Read the window and flags
  always_ff @(posedge clk) begin
    if (step) begin
      for (int lane = 0; lane < SlotLanes; lane++) begin
        ring_index_t first;
        first = window_q[1][lane];
        for (int slot = 0; slot < Window; slot++) begin
          window_u_q[ReadDepth][lane][slot] <= ring_u_q[first+RingWidth'(slot)];
          window_v_q[ReadDepth][lane][slot] <= ring_v_q[first+RingWidth'(slot)];
          window_flag_q[ReadDepth][lane][slot] <= ring_flag_q[first+RingWidth'(slot)-1'b1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      window_u_q[DecideDepth-1:ReadDepth+1]  <= window_u_q[DecideDepth-2:ReadDepth];
      window_v_q[DecideDepth-1:ReadDepth+1]  <= window_v_q[DecideDepth-2:ReadDepth];
      window_flag_q[DecideDepth:ReadDepth+1] <= window_flag_q[DecideDepth-1:ReadDepth];
    end
  end

  // Run the backward trellis
  always_ff @(posedge clk) begin
    if (step) begin
      for (int trellis_step = 1; trellis_step <= Steps + 1; trellis_step++) begin
        for (int lane = 0; lane < SlotLanes; lane++) begin
          path_t cost;
          cost = penalty(window_flag_q[ReadDepth+2*trellis_step-2][lane][Steps+1-trellis_step]);
          for (int state = 0; state < 4; state++) begin
            path_t up;
            path_t down;
            path_t here;
            path_t across;
            path_t stay_margin;
            up = metric_q[trellis_step-1][lane][(state+1)%4];
            down = metric_q[trellis_step-1][lane][(state+3)%4];
            here = metric_q[trellis_step-1][lane][state];
            across = metric_q[trellis_step-1][lane][(state+2)%4];
            stay_margin = here - across + cost + PathWidth'(SlipPenalty);
            high_q[trellis_step][lane][state] <= (up >= down) ? up : down;
            high_up_q[trellis_step][lane][state] <= up >= down;
            slot_score_q[trellis_step][lane][state] <= score(
                window_u_q[ReadDepth+2*trellis_step-2][lane][(Steps-trellis_step+Window)%Window],
                window_v_q[ReadDepth+2*trellis_step-2][lane][(Steps-trellis_step+Window)%Window],
                2'(state)
            );
            even_q[trellis_step][lane][state] <= (stay_margin < 0) ? across : here;
            far_q[trellis_step][lane][state] <= stay_margin < 0;
          end
        end
      end
    end
  end

  // Start from the last slot
  always_ff @(posedge clk) begin
    if (step) begin
      for (int lane = 0; lane < SlotLanes; lane++) begin
        ring_index_t last;
        last = window_q[1][lane] + RingWidth'(Steps);
        for (int state = 0; state < 4; state++) begin
          metric_q[0][lane][state] <= PathWidth'(score(ring_u_q[last], ring_v_q[last], 2'(state)));
        end
      end
      for (int trellis_step = 1; trellis_step <= Steps; trellis_step++) begin
        for (int lane = 0; lane < SlotLanes; lane++) begin
          path_t cost;
          cost = penalty(window_flag_q[ReadDepth+2*trellis_step-1][lane][Steps+1-trellis_step]);
          for (int state = 0; state < 4; state++) begin
            path_t here;
            path_t margin;
            path_t even_sum;
            path_t high_sum;
            here = PathWidth'(slot_score_q[trellis_step][lane][state]);
            margin = even_q[trellis_step][lane][state] - high_q[trellis_step][lane][state]
                + (far_q[trellis_step][lane][state] ? -PathWidth'(SlipPenalty) : cost);
            even_sum = here + even_q[trellis_step][lane][state]
                - (far_q[trellis_step][lane][state] ? cost + PathWidth'(SlipPenalty) : '0);
            high_sum = here + high_q[trellis_step][lane][state] - cost;
            metric_q[trellis_step][lane][state] <= (margin >= 0) ? even_sum : high_sum;
          end
        end
      end
    end
  end

  // Choose each next offset. On a tie the smaller change wins, and a quarter
  // turn up wins over one down.
  always_ff @(posedge clk) begin
    if (step) begin
      for (int lane = 0; lane < SlotLanes; lane++) begin
        path_t cost;
        cost = penalty(window_flag_q[DecideDepth-1][lane][0]);
        for (int current = 0; current < 4; current++) begin
          path_t margin;
          logic  far;
          logic  keep_even;
          far = far_q[Steps+1][lane][current];
          margin = even_q[Steps+1][lane][current] - high_q[Steps+1][lane][current]
              + (far ? -PathWidth'(SlipPenalty) : cost);
          keep_even = far ? margin > 0 : margin >= 0;
          if (keep_even) next_q[lane][current] <= 2'(current) + (far ? 2'd2 : 2'd0);
          else if (high_up_q[Steps+1][lane][current]) next_q[lane][current] <= 2'(current) + 2'd1;
          else next_q[lane][current] <= 2'(current) + 2'd3;
        end
      end
    end
  end

  // Apply decisions in slot order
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
        if (decide_q[DecideDepth][lane]) begin
          next   = next_q[lane][current];
          change = next - current;
          total  = total + (change == 2'd2 ? 3'd2 : change == 2'd0 ? 3'd0 : 3'd1);
          offset_table[window_q[DecideDepth][lane]] <= next;
          current = next;
        end
      end
      offset_q <= current;
      slip_add <= total;
    end
  end

  assign offset = offset_q;

endmodule
