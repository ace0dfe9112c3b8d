// Registered compare-select tree

module chd_cpr_argmax #(
    parameter int Count = 16,
    parameter int ValueWidth = 15,
    localparam int IndexWidth = $clog2(Count)
) (
    input  logic                                  clk,
    input  logic [     Count-1:0][ValueWidth-1:0] value,
    output logic [IndexWidth-1:0]                 index
);

  localparam int Levels = IndexWidth;

  logic [Levels:0][Count-1:0][ValueWidth-1:0] best_q;
  logic [Levels:0][Count-1:0][IndexWidth-1:0] index_q;

  for (genvar n = 0; n < Count; n++) begin : g_leaf
    assign best_q[0][n]  = value[n];
    assign index_q[0][n] = IndexWidth'(n);
  end

  // Keep earlier entry on ties
  for (genvar level = 1; level <= Levels; level++) begin : g_level
    for (genvar n = 0; n < (Count >> level); n++) begin : g_node
      always_ff @(posedge clk) begin
        if (best_q[level-1][2*n+1] > best_q[level-1][2*n]) begin
          best_q[level][n]  <= best_q[level-1][2*n+1];
          index_q[level][n] <= index_q[level-1][2*n+1];
        end else begin
          best_q[level][n]  <= best_q[level-1][2*n];
          index_q[level][n] <= index_q[level-1][2*n];
        end
      end
    end
    for (genvar n = Count >> level; n < Count; n++) begin : g_unused
      assign best_q[level][n]  = '0;
      assign index_q[level][n] = '0;
    end
  end

  assign index = index_q[Levels][0];

  /* verilator lint_off UNUSEDSIGNAL */
  // Drop the winning value
  logic unused_best;
  assign unused_best = ^best_q[Levels];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
