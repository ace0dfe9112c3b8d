// Trellis branch metrics

module chd_fsync_branch
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    localparam int SlotLanes = (SymbolsPerBeat > 64) ? SymbolsPerBeat / 64 : 1,
    localparam int SoftWidth = EqWidth + 1,
    localparam int PathWidth = 16
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               clear,
    input  logic                                               step,
    input  logic                                               valid_v1,
    input  logic                                               first_v1,
    input  logic [SlotLanes-1:0]                               flagged_v1,
    input  logic [SlotLanes-1:0][SoftWidth-1:0]                u_v1,
    input  logic [SlotLanes-1:0][SoftWidth-1:0]                v_v1,
    output logic                                               valid_b,
    output logic                                               first_b,
    output logic [          3:0][          3:0][PathWidth-1:0] branch_b,
    output logic [          3:0][          3:0][          1:0] middle_b
);

  // Change penalties in soft-value units, where a clean QPSK pilot scores 1,024.
  // A flag stands for one quarter turn, so the second quarter of a half turn
  // costs the slip penalty even where the slot is flagged.
  localparam int SlipPenalty = 1152;
  localparam int MarginalPenalty = 32;

  typedef logic signed [SoftWidth-1:0] soft_t;
  typedef logic signed [PathWidth-1:0] metric_t;

  function automatic metric_t score(input soft_t u, input soft_t v, input logic [1:0] state);
    metric_t value;
    value = state[0] ? metric_t'(v) : metric_t'(u);
    return state[1] ? -value : value;
  endfunction

  function automatic metric_t cost(input logic [1:0] source, input logic [1:0] target,
                                   input logic flag);
    logic [1:0] change;
    metric_t penalty;
    change  = target - source;
    penalty = flag ? metric_t'(MarginalPenalty) : metric_t'(SlipPenalty);
    case (change)
      2'd0: return '0;
      2'd2: return penalty + metric_t'(SlipPenalty);
      default: return penalty;
    endcase
  endfunction

  if (SlotLanes == 1) begin : g_single
    // Add the change costs
    always_ff @(posedge clk) begin
      if (step) begin
        for (int target = 0; target < 4; target++) begin
          for (int source = 0; source < 4; source++) begin
            metric_t to_score;
            to_score = score(u_v1[0], v_v1[0], 2'(target));
            branch_b[source][target] <= to_score - cost(2'(source), 2'(target), flagged_v1[0]);
            middle_b[source][target] <= 2'(target);
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_b <= 1'b0;
        first_b <= 1'b0;
      end else if (clear) begin
        valid_b <= 1'b0;
        first_b <= 1'b0;
      end else if (step) begin
        valid_b <= valid_v1;
        first_b <= first_v1;
      end
    end
  end else begin : g_pair
    metric_t [3:0][3:0][3:0] joint_b1;
    logic valid_q;
    logic first_q;

    // Sum both slots through each middle offset
    always_ff @(posedge clk) begin
      if (step) begin
        for (int source = 0; source < 4; source++) begin
          for (int middle = 0; middle < 4; middle++) begin
            for (int target = 0; target < 4; target++) begin
              joint_b1[source][middle][target] <= score(u_v1[0], v_v1[0], 2'(middle)) + score(
                  u_v1[1], v_v1[1], 2'(target)) - (cost(2'(source), 2'(middle), flagged_v1[0]) +
                                                   cost(2'(middle), 2'(target), flagged_v1[1]));
            end
          end
        end
      end
    end

    // Pick the middle offset, the first best in the order a, a + 1, a - 1, a + 2
    always_ff @(posedge clk) begin
      if (step) begin
        for (int source = 0; source < 4; source++) begin
          for (int target = 0; target < 4; target++) begin
            logic [3:0][1:0] candidate;
            logic [3:0] unbeaten;
            int chosen;
            candidate = {2'(source + 2), 2'(source + 3), 2'(source + 1), 2'(source)};
            for (int rank = 0; rank < 4; rank++) begin
              unbeaten[rank] = 1'b1;
              for (int other = 0; other < 4; other++) begin
                if (other != rank && $signed(
                        joint_b1[source][candidate[other]][target]
                    ) > $signed(
                        joint_b1[source][candidate[rank]][target]
                    )) begin
                  unbeaten[rank] = 1'b0;
                end
              end
            end
            chosen = 3;
            for (int rank = 3; rank >= 0; rank--) begin
              if (unbeaten[rank]) chosen = rank;
            end
            branch_b[source][target] <= joint_b1[source][candidate[chosen]][target];
            middle_b[source][target] <= candidate[chosen];
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
        first_q <= 1'b0;
        valid_b <= 1'b0;
        first_b <= 1'b0;
      end else if (clear) begin
        valid_q <= 1'b0;
        first_q <= 1'b0;
        valid_b <= 1'b0;
        first_b <= 1'b0;
      end else if (step) begin
        valid_q <= valid_v1;
        first_q <= first_v1;
        valid_b <= valid_q;
        first_b <= first_q;
      end
    end
  end

endmodule
