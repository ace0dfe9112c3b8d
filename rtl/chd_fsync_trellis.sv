// Sliding quadrant trellis

module chd_fsync_trellis
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    localparam int SlotLanes = (SymbolsPerBeat > 64) ? SymbolsPerBeat / 64 : 1,
    localparam int PathWidth = 16,
    localparam int TableSlots = 8
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      clear,
    input  logic                                      step,
    input  logic                                      valid_b,
    input  logic                                      first_b,
    input  logic [           3:0][3:0][PathWidth-1:0] branch_b,
    input  logic [           3:0][3:0][          1:0] middle_b,
    input  logic [           1:0]                     initial_offset,
    output logic [TableSlots-1:0][1:0]                offset_table,
    output logic [           1:0]                     offset,
    output logic [           2:0]                     slip_add
);

  localparam int Depth = 7;
  localparam int Entries = Depth + SlotLanes;
  localparam int TableWidth = $clog2(TableSlots);
  localparam int FullCount = (Entries + SlotLanes - 1) / SlotLanes + 1;
  localparam int CountWidth = $clog2(FullCount + 1);

  // The other states start this far below the peak rotation
  localparam int InitialGap = 4096;

  typedef logic signed [PathWidth-1:0] metric_t;

  metric_t [3:0] metric_q;
  logic [3:0][Entries-1:0][1:0] survivor_q;
  logic [TableWidth-1:0] slot_q;
  logic [CountWidth-1:0] steps_q;
  logic stepped_q;
  logic [1:0] current_q;

  // A metric wins when the wrapped difference is positive
  function automatic logic beats(input metric_t difference);
    return !difference[PathWidth-1] && difference != '0;
  endfunction

  function automatic logic [2:0] distance(input logic [1:0] source, input logic [1:0] target);
    logic [1:0] change;
    change = target - source;
    return (change == 2'd2) ? 3'd2 : (change == 2'd0) ? 3'd0 : 3'd1;
  endfunction

  // Add, compare and select
  always_ff @(posedge clk) begin
    if (step && valid_b) begin
      metric_t [3:0] previous;
      for (int state = 0; state < 4; state++) begin
        previous[state] = (state == int'(initial_offset)) ? '0 : metric_t'(-InitialGap);
      end
      if (!first_b) previous = metric_q;

      for (int target = 0; target < 4; target++) begin
        logic [3:0][1:0] candidate;
        logic [3:0][3:0] beaten;
        int chosen;
        candidate = {2'(target + 2), 2'(target + 1), 2'(target + 3), 2'(target)};
        for (int first = 0; first < 4; first++) begin
          for (int second = 0; second < 4; second++) begin
            metric_t gap;
            gap = previous[candidate[second]] + branch_b[candidate[second]][target]
                - previous[candidate[first]] - branch_b[candidate[first]][target];
            beaten[first][second] = (first != second) && beats(gap);
          end
        end
        chosen = 3;
        for (int first = 3; first >= 0; first--) begin
          if (beaten[first] == '0) chosen = first;
        end
        metric_q[target] <= previous[candidate[chosen]] + branch_b[candidate[chosen]][target];
        if (SlotLanes == 1) begin
          survivor_q[target] <= {survivor_q[candidate[chosen]][Entries-2:0], 2'(target)};
        end else begin
          survivor_q[target] <= {
            survivor_q[candidate[chosen]][Entries-3:0],
            middle_b[candidate[chosen]][target],
            2'(target)
          };
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
      steps_q <= '0;
      stepped_q <= 1'b0;
    end else if (clear) begin
      slot_q <= '0;
      steps_q <= '0;
      stepped_q <= 1'b0;
    end else if (step) begin
      stepped_q <= valid_b;
      if (valid_b) begin
        slot_q <= (first_b ? '0 : slot_q) + TableWidth'(SlotLanes);
        if (first_b) steps_q <= CountWidth'(1);
        else if (steps_q != CountWidth'(FullCount)) steps_q <= steps_q + 1'b1;
      end
    end
  end

  // Decide from the best state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q <= '0;
      offset_table <= '0;
      slip_add <= '0;
    end else if (clear) begin
      current_q <= '0;
      offset_table <= '0;
      slip_add <= '0;
    end else if (step) begin
      slip_add <= '0;
      if (valid_b && first_b) current_q <= initial_offset;
      if (stepped_q) begin
        logic [3:0] unbeaten;
        logic [3:0][1:0] order;
        logic [1:0] best;
        logic [1:0] decided;
        logic [1:0] last;
        logic [2:0] total;

        // Find the states no other state beats
        for (int state = 0; state < 4; state++) begin
          unbeaten[state] = 1'b1;
          for (int other = 0; other < 4; other++) begin
            if (other != state && beats(metric_q[other] - metric_q[state])) unbeaten[state] = 1'b0;
          end
        end
        order = {current_q + 2'd2, current_q + 2'd3, current_q + 2'd1, current_q};
        best  = order[3];
        for (int rank = 3; rank >= 0; rank--) begin
          if (unbeaten[order[rank]]) best = order[rank];
        end

        // Decide the oldest entries first, once their slots exist
        last  = current_q;
        total = '0;
        for (int entry = Entries - 1; entry >= Depth; entry--) begin
          if (int'(steps_q) * SlotLanes > entry) begin
            decided = survivor_q[best][entry];
            total   = total + distance(last, decided);
            offset_table[slot_q-TableWidth'(entry+1)] <= decided;
            last = decided;
          end
        end
        current_q <= last;
        slip_add  <= total;
      end
    end
  end

  // Show the peak rotation until the first step loads it
  assign offset = (steps_q == '0) ? initial_offset : current_q;

endmodule
