// Pipelined three-input adder tree

module chd_tr_tree #(
    parameter int Count = 6,
    parameter int WidthIn = 24,
    parameter int Sums = 1,
    localparam int Levels = (Count <= 1) ? 0 : (Count <= 3) ? 1 : (Count <= 9) ? 2 :
        (Count <= 27) ? 3 : (Count <= 81) ? 4 : 5,
    localparam int WidthOut = WidthIn + $clog2(Count)
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               clear,
    input  logic                                               valid_in,
    input  logic signed [Count-1:0][    Sums-1:0][WidthIn-1:0] operand,
    output logic                                               valid_out,
    output logic signed [ Sums-1:0][WidthOut-1:0]              sum
);

  function automatic int level_count(int level);
    int count;
    count = Count;
    for (int index = 0; index < level; index++) begin
      count = (count + 2) / 3;
    end
    return count;
  endfunction

  logic [Levels:0] valid_q;

  // Track valid per level
  assign valid_q[0] = valid_in;
  for (genvar level = 1; level <= Levels; level++) begin : g_valid
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[level] <= 1'b0;
      end else begin
        valid_q[level] <= valid_q[level-1] && !clear;
      end
    end
  end
  assign valid_out = valid_q[Levels];

  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int Nodes = level_count(level);
    logic signed [Nodes-1:0][Sums-1:0][WidthOut-1:0] node;

    if (level == 0) begin : g_leaf
      for (genvar index = 0; index < Nodes; index++) begin : g_node
        for (genvar lane = 0; lane < Sums; lane++) begin : g_lane
          assign node[index][lane] = WidthOut'($signed(operand[index][lane]));
        end
      end
    end else begin : g_sum
      localparam int Inputs = level_count(level - 1);
      for (genvar index = 0; index < Nodes; index++) begin : g_node
        logic signed [Sums-1:0][WidthOut-1:0] first;
        logic signed [Sums-1:0][WidthOut-1:0] second;
        logic signed [Sums-1:0][WidthOut-1:0] third;

        // Gather up to three operands
        assign first = g_level[level-1].node[3*index];
        if (3 * index + 1 < Inputs) begin : g_second
          assign second = g_level[level-1].node[3*index+1];
        end else begin : g_second_zero
          assign second = '0;
        end
        if (3 * index + 2 < Inputs) begin : g_third
          assign third = g_level[level-1].node[3*index+2];
        end else begin : g_third_zero
          assign third = '0;
        end

        // Compress and add
        always_ff @(posedge clk) begin
          if (valid_q[level-1]) begin
            for (int lane = 0; lane < Sums; lane++) begin
              node[index][lane] <= first[lane] + second[lane] + third[lane];
            end
          end
        end
      end
    end
  end

  assign sum = g_level[Levels].node[0];

endmodule
