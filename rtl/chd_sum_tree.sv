// Pipelined adder tree

module chd_sum_tree #(
    parameter int Count = 16,
    parameter int InWidth = 16,
    parameter bit SignedOperands = 1'b0,
    parameter bit RegisterOperands = 1'b0,
    localparam int Levels = $clog2(Count),
    localparam int OutWidth = InWidth + Levels
) (
    input  logic                             clk,
    input  logic [   Count-1:0][InWidth-1:0] operand,
    output logic [OutWidth-1:0]              sum
);

  localparam int Leaves = 1 << Levels;

  logic [Count-1:0][InWidth-1:0] term;
  logic [Leaves-1:0][OutWidth-1:0] leaf;
  logic [Levels-1:0][Leaves/2-1:0][OutWidth-1:0] node_q;

  // Register the operands on request
  if (RegisterOperands) begin : g_register
    logic [Count-1:0][InWidth-1:0] term_q;

    always_ff @(posedge clk) begin
      term_q <= operand;
    end

    assign term = term_q;
  end else begin : g_direct
    assign term = operand;
  end

  // Widen and pad the leaves
  always_comb begin
    for (int index = 0; index < Leaves; index++) begin
      if (index >= Count) begin
        leaf[index] = '0;
      end else if (SignedOperands) begin
        leaf[index] = OutWidth'(signed'(term[index]));
      end else begin
        leaf[index] = OutWidth'(term[index]);
      end
    end
  end

  // Add pairs per level
  always_ff @(posedge clk) begin
    for (int node = 0; node < Leaves / 2; node++) begin
      node_q[0][node] <= leaf[2*node] + leaf[2*node+1];
    end
    for (int level = 1; level < Levels; level++) begin
      for (int node = 0; node < (Leaves >> (level + 1)); node++) begin
        node_q[level][node] <= node_q[level-1][2*node] + node_q[level-1][2*node+1];
      end
    end
  end

  assign sum = node_q[Levels-1][0];

endmodule
