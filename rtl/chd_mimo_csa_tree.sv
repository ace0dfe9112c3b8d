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

  if (Width > WordWidth) begin : g_width
    $error("chd_mimo_csa_tree: %0d bits exceed the %0d-bit compressor words", Width, WordWidth);
  end

  // Register each stage's last level
  for (genvar stage = 0; stage < Stages; stage++) begin : g_stage
    localparam int FirstLevel = stage * LevelsPerStage;
    localparam int StageLevels =
        (Levels - FirstLevel < LevelsPerStage) ? Levels - FirstLevel : LevelsPerStage;
    localparam int InCount = csa_count(Operands, FirstLevel);
    localparam int OutCount = csa_count(Operands, FirstLevel + StageLevels);

    logic [ InCount-1:0][Width-1:0] stage_in;
    logic [OutCount-1:0][Width-1:0] stage_q;

    if (stage == 0) begin : g_first
      assign stage_in = operand;
    end else begin : g_next
      assign stage_in = g_stage[stage-1].stage_q;
    end

    always_ff @(posedge clk) begin
      if (level_enable[stage]) begin
        stage_q <= csa#(InCount, Width, StageLevels)::compress(stage_in);
      end
    end
  end

  assign sum_vector   = g_stage[Stages-1].stage_q[0];
  assign carry_vector = g_stage[Stages-1].stage_q[1];

endmodule
