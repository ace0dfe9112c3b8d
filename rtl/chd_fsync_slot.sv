// Slot values and change flags

module chd_fsync_slot
  import chd_pkg::*;
  import chd_frame_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    parameter bit Pol = 1'b0,
    localparam int BeatWidth = $clog2(SuperframeSymbols / SymbolsPerBeat),
    localparam int SlotLanes = (SymbolsPerBeat > SlotSymbols) ? SymbolsPerBeat / SlotSymbols : 1,
    localparam int SoftWidth = EqWidth + 1
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        clear,
    input  logic                                        step,
    input  symbol_t [SymbolsPerBeat-1:0]                symbol_a0,
    input  logic    [SymbolsPerBeat-1:0]                late_a0,
    input  logic    [SymbolsPerBeat-1:0]                flag_a0,
    input  logic    [     BeatWidth-1:0]                beat_a0,
    input  logic                                        tracked_a0,
    output logic                                        valid_v1,
    output logic                                        first_v1,
    output logic    [     SlotLanes-1:0]                flagged_v1,
    output logic    [     SlotLanes-1:0][SoftWidth-1:0] u_v1,
    output logic    [     SlotLanes-1:0][SoftWidth-1:0] v_v1
);

  localparam int P = SymbolsPerBeat;
  localparam int Tail = 8;
  localparam int TrainingBeat = (WordSymbols - 1) / P;
  localparam int TrainingFirst = (WordSymbols - Tail) % P;
  localparam int SlotShift = $clog2(SlotSymbols);
  localparam int PilotReach = SubBlockSymbols - 1;
  localparam int PilotShift = 3;
  localparam int SumWidth = SoftWidth + $clog2(Tail);

  typedef logic signed [SoftWidth-1:0] soft_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  logic [PilotReach-1:0] flag_tail_q;
  logic late_last_q;
  logic boundary_q;
  logic started_q;
  logic step_slot;
  logic boundary;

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

  // Locate a lane's first symbol
  function automatic int lane_position(input logic [BeatWidth-1:0] beat, input int lane);
    return (int'(beat) << $clog2(P)) + (lane << SlotShift);
  endfunction

  // Find slot starts
  always_comb begin
    boundary = (lane_position(beat_a0, 0) & (SlotSymbols - 1)) == 0;
    if (P >= SlotSymbols) step_slot = tracked_a0;
    else step_slot = tracked_a0 && (int'(beat_a0) == TrainingBeat || (boundary && beat_a0 != '0));
  end

  // Form values and flags
  always_ff @(posedge clk) begin
    if (step) begin
      for (int lane = 0; lane < SlotLanes; lane++) begin
        int position;
        int first;
        logic training;
        logic lone;
        logic [PilotReach+P-1:0] history;
        soft_t [1:0] value;
        sum_t sum_u;
        sum_t sum_v;
        position = lane_position(beat_a0, lane);
        first = lane * SlotSymbols % P;
        training = (P >= SlotSymbols) ? position == 0 : int'(beat_a0) == TrainingBeat;
        history = {flag_a0, flag_tail_q};

        // Sum the training tail
        sum_u = '0;
        sum_v = '0;
        for (int symbol = 0; symbol < Tail; symbol++) begin
          value =
              soft_value(symbol_a0[TrainingFirst+symbol], known_word(WordSymbols - Tail + symbol));
          sum_u = sum_u + SumWidth'(value[0]);
          sum_v = sum_v + SumWidth'(value[1]);
        end

        // Weaken a pilot with a lone flag beside it, because that one flag makes the changes on
        // both sides of the pilot cheap, and the pilot alone would decide an excursion.
        lone = $onehot(history[first+:2*PilotReach+1]);
        value =
            soft_value(symbol_a0[first], known_pilot($clog2(SlotCount)'(position >> SlotShift)));
        if (training) begin
          u_v1[lane] <= SoftWidth'(sum_u >>> $clog2(Tail));
          v_v1[lane] <= SoftWidth'(sum_v >>> $clog2(Tail));
        end else if (lone) begin
          u_v1[lane] <= value[0] >>> PilotShift;
          v_v1[lane] <= value[1] >>> PilotShift;
        end else begin
          u_v1[lane] <= value[0];
          v_v1[lane] <= value[1];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_v1 <= 1'b0;
      first_v1 <= 1'b0;
      flagged_v1 <= '0;
      flag_tail_q <= '0;
      late_last_q <= 1'b0;
      boundary_q <= 1'b0;
      started_q <= 1'b0;
    end else if (clear) begin
      valid_v1 <= 1'b0;
      first_v1 <= 1'b0;
      flagged_v1 <= '0;
      flag_tail_q <= '0;
      late_last_q <= 1'b0;
      boundary_q <= 1'b0;
      started_q <= 1'b0;
    end else if (step) begin
      for (int lane = 0; lane < SlotLanes; lane++) begin
        logic last;
        logic fresh;
        last  = (lane == 0) ? late_last_q : late_a0[(lane*SlotSymbols+P-1)%P];
        fresh = last || (|flag_a0[lane*SlotSymbols%P+:PilotReach+1]);

        // The training slot steps after its boundary when P is below a slot
        if (lane == 0 && !boundary) flagged_v1[lane] <= boundary_q && started_q;
        else flagged_v1[lane] <= fresh && (started_q || lane != 0);
      end
      if (boundary) boundary_q <= late_last_q || (|flag_a0[PilotReach:0]);
      valid_v1 <= step_slot;
      first_v1 <= step_slot && !started_q;
      if (step_slot) started_q <= 1'b1;
      flag_tail_q <= flag_a0[P-1-:PilotReach];
      late_last_q <= late_a0[P-1];
    end
  end

endmodule
