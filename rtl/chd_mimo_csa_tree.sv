// Carry-save adder tree

module chd_mimo_csa_tree
  import chd_mimo_pkg::*;
#(
    parameter int Operands = 61,
    parameter int Width = 27,
    parameter int LevelsPerStage = 1,
    localparam int Levels = csa_levels(Operands),
    localparam int Stages = (Levels + LevelsPerStage - 1) / LevelsPerStage
) (
    input  logic                           clk,
    input  logic [  Stages-1:0]            level_enable,
    input  logic [Operands-1:0][Width-1:0] operand,
    output logic [   Width-1:0]            sum_vector,
    output logic [   Width-1:0]            carry_vector
);

  function automatic logic [1:0][Width-1:0] compress_3_2(
      logic [Width-1:0] first, logic [Width-1:0] second, logic [Width-1:0] third);
    logic [1:0][Width-1:0] result;
    result[0] = first ^ second ^ third;
    result[1] = ((first & second) | (first & third) | (second & third)) << 1;
    return result;
  endfunction

  function automatic logic [1:0][Width-1:0] compress_4_2(
      logic [Width-1:0] first, logic [Width-1:0] second, logic [Width-1:0] third,
      logic [Width-1:0] fourth);
    logic [1:0][Width-1:0] partial;
    partial = compress_3_2(first, second, third);
    return compress_3_2(partial[0], partial[1], fourth);
  endfunction

  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int InCount = csa_count(Operands, level);
    localparam int OutCount = csa_count(Operands, level + 1);
    localparam int Groups = InCount / 4;
    localparam int Rest = InCount % 4;

    logic [ InCount-1:0][Width-1:0] level_in;
    logic [OutCount-1:0][Width-1:0] level_d;
    logic [OutCount-1:0][Width-1:0] level_out;

    if (level == 0) begin : g_first
      assign level_in = operand;
    end else begin : g_next
      assign level_in = g_level[level-1].level_out;
    end

    // Compress groups of four
    for (genvar group = 0; group < Groups; group++) begin : g_group
      assign {level_d[2*group+1], level_d[2*group]} = compress_4_2(
          level_in[4*group], level_in[4*group+1], level_in[4*group+2], level_in[4*group+3]
      );
    end

    // Compress or pass the remainder
    if (Rest == 3) begin : g_rest_three
      assign {level_d[2*Groups+1], level_d[2*Groups]} = compress_3_2(
          level_in[4*Groups], level_in[4*Groups+1], level_in[4*Groups+2]
      );
    end else begin : g_rest_pass
      for (genvar index = 0; index < Rest; index++) begin : g_pass
        assign level_d[2*Groups+index] = level_in[4*Groups+index];
      end
    end

    // Register each stage's last level
    if ((level % LevelsPerStage == LevelsPerStage - 1) || (level == Levels - 1)) begin : g_register
      logic [OutCount-1:0][Width-1:0] level_q;

      always_ff @(posedge clk) begin
        if (level_enable[level/LevelsPerStage]) begin
          level_q <= level_d;
        end
      end

      assign level_out = level_q;
    end else begin : g_pass
      assign level_out = level_d;
    end
  end

  assign sum_vector   = g_level[Levels-1].level_out[0];
  assign carry_vector = g_level[Levels-1].level_out[1];

endmodule
