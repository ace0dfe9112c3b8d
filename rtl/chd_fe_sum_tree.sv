// Pipelined adder tree

module chd_fe_sum_tree #(
    parameter int Count = 32,
    parameter int Width = 16,
    parameter int SideWidth = 1,
    localparam int Levels = $clog2(Count)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   clear,
    input  logic                                   in_valid,
    input  logic signed [    Count-1:0][Width-1:0] in_value,
    input  logic        [SideWidth-1:0]            in_side,
    output logic                                   out_valid,
    output logic signed [    Width-1:0]            out_sum,
    output logic        [SideWidth-1:0]            out_side
);

  logic [Levels:0] valid;
  logic [SideWidth-1:0] side[Levels+1];

  assign valid[0] = in_valid;
  assign side[0]  = in_side;

  // Valid and side bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid[Levels:1] <= '0;
    end else if (clear) begin
      valid[Levels:1] <= '0;
    end else begin
      valid[Levels:1] <= valid[Levels-1:0];
    end
  end

  for (genvar level = 1; level <= Levels; level++) begin : g_side
    always_ff @(posedge clk) begin
      if (valid[level-1]) begin
        side[level] <= side[level-1];
      end
    end
  end

  // Node heap, root at 0
  logic [Width-1:0] node_q[Count-1];

  for (genvar node = 0; node < Count - 1; node++) begin : g_node
    localparam int Depth = $clog2(node + 2) - 1;
    localparam int Left = 2 * node + 1;
    localparam int Right = 2 * node + 2;
    logic [Width-1:0] left_value;
    logic [Width-1:0] right_value;

    if (Left >= Count - 1) begin : g_leaf
      assign left_value  = in_value[Left-(Count-1)];
      assign right_value = in_value[Right-(Count-1)];
    end else begin : g_inner
      assign left_value  = node_q[Left];
      assign right_value = node_q[Right];
    end

    always_ff @(posedge clk) begin
      if (valid[Levels-Depth-1]) begin
        node_q[node] <= left_value + right_value;
      end
    end
  end

  assign out_valid = valid[Levels];
  assign out_sum   = node_q[0];
  assign out_side  = side[Levels];

endmodule
