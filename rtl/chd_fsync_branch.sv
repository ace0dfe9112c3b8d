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
    output logic [          3:0][          5:0][PathWidth-1:0] delta_b,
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

  function automatic metric_t cost(input logic [1:0] from, input logic [1:0] to, input logic flag);
    logic [1:0] change;
    metric_t penalty;
    change  = to - from;
    penalty = flag ? metric_t'(MarginalPenalty) : metric_t'(SlipPenalty);
    case (change)
      2'd0: return '0;
      2'd2: return penalty + metric_t'(SlipPenalty);
      default: return penalty;
    endcase
  endfunction

  // Pair index of predecessors low < high
  function automatic int pair(input int low, input int high);
    return (low == 0) ? high - 1 : low + high;
  endfunction

  if (SlotLanes == 1) begin : g_single
    // Add the change costs
    always_ff @(posedge clk) begin
      if (step) begin
        for (int to = 0; to < 4; to++) begin
          for (int from = 0; from < 4; from ++) begin
            branch_b[from][to] <= score(
                u_v1[0], v_v1[0], 2'(to)
            ) - cost(
                2'(from), 2'(to), flagged_v1[0]
            );
            middle_b[from][to] <= 2'(to);
          end
          for (int low = 0; low < 3; low++) begin
            for (int high = low + 1; high < 4; high++) begin
              delta_b[to][pair(low, high)] <= cost(2'(low), 2'(to), flagged_v1[0]) -
                  cost(2'(high), 2'(to), flagged_v1[0]);
            end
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
    metric_t [3:0][3:0][1:0] best_b2;
    logic [3:0][3:0][1:0][1:0] middle_b2;
    metric_t [3:0][3:0] branch_b3;
    logic [3:0][3:0][1:0] middle_b3;
    logic [3:1] valid_q;
    logic [3:1] first_q;

    // Sum both slots through each middle offset
    always_ff @(posedge clk) begin
      if (step) begin
        for (int from = 0; from < 4; from ++) begin
          for (int middle = 0; middle < 4; middle++) begin
            for (int to = 0; to < 4; to++) begin
              joint_b1[from][middle][to] <= score(u_v1[0], v_v1[0], 2'(middle)) +
                  score(u_v1[1], v_v1[1], 2'(to)) - (cost(2'(from), 2'(middle), flagged_v1[0]) +
                                                     cost(2'(middle), 2'(to), flagged_v1[1]));
            end
          end
        end
      end
    end

    // Pick the middle offset in two levels. The order a, a + 1, a - 1, a + 2
    // decides ties, so each pair keeps its first member on a tie.
    always_ff @(posedge clk) begin
      if (step) begin
        for (int from = 0; from < 4; from ++) begin
          for (int to = 0; to < 4; to++) begin
            for (int half = 0; half < 2; half++) begin
              logic [1:0] early;
              logic [1:0] late;
              early = (half == 0) ? 2'(from) : 2'(from + 3);
              late  = (half == 0) ? 2'(from + 1) : 2'(from + 2);
              if ($signed(joint_b1[from][late][to]) > $signed(joint_b1[from][early][to])) begin
                best_b2[from][to][half]   <= joint_b1[from][late][to];
                middle_b2[from][to][half] <= late;
              end else begin
                best_b2[from][to][half]   <= joint_b1[from][early][to];
                middle_b2[from][to][half] <= early;
              end
            end
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (step) begin
        for (int from = 0; from < 4; from ++) begin
          for (int to = 0; to < 4; to++) begin
            if ($signed(best_b2[from][to][1]) > $signed(best_b2[from][to][0])) begin
              branch_b3[from][to] <= best_b2[from][to][1];
              middle_b3[from][to] <= middle_b2[from][to][1];
            end else begin
              branch_b3[from][to] <= best_b2[from][to][0];
              middle_b3[from][to] <= middle_b2[from][to][0];
            end
          end
        end
      end
    end

    // Take differences for the loop compare
    always_ff @(posedge clk) begin
      if (step) begin
        branch_b <= branch_b3;
        middle_b <= middle_b3;
        for (int to = 0; to < 4; to++) begin
          for (int low = 0; low < 3; low++) begin
            for (int high = low + 1; high < 4; high++) begin
              delta_b[to][pair(low, high)] <= branch_b3[high][to] - branch_b3[low][to];
            end
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
        first_q <= '0;
        valid_b <= 1'b0;
        first_b <= 1'b0;
      end else if (clear) begin
        valid_q <= '0;
        first_q <= '0;
        valid_b <= 1'b0;
        first_b <= 1'b0;
      end else if (step) begin
        valid_q <= {valid_q[2:1], valid_v1};
        first_q <= {first_q[2:1], first_v1};
        valid_b <= valid_q[3];
        first_b <= first_q[3];
      end
    end
  end

endmodule
