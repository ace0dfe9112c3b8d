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

  // Halve the vectors per stage with a 4:2 compressor
  typedef logic [Width-1:0] word_t;
  typedef word_t [1:0] pair_t;

  function automatic pair_t compress(input word_t a, input word_t b, input word_t c);
    pair_t result;
    result[0] = a ^ b ^ c;
    result[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  for (genvar stage = 1; stage < Levels; stage++) begin : g_stage
    localparam int Vectors = Count >> stage;
    word_t [Vectors-1:0] vector_q;

    for (genvar group = 0; group < Vectors / 2; group++) begin : g_group
      word_t [3:0] operand;
      pair_t first;
      pair_t second;

      for (genvar index = 0; index < 4; index++) begin : g_operand
        if (stage == 1) begin : g_input
          assign operand[index] = in_value[4*group+index];
        end else begin : g_inner
          assign operand[index] = g_stage[stage-1].vector_q[4*group+index];
        end
      end

      assign first  = compress(operand[0], operand[1], operand[2]);
      assign second = compress(first[0], first[1], operand[3]);

      always_ff @(posedge clk) begin
        if (valid[stage-1]) begin
          vector_q[2*group]   <= second[0];
          vector_q[2*group+1] <= second[1];
        end
      end
    end
  end

  // Add the last pair in a stage of its own
  pair_t last;
  logic signed [Width-1:0] sum_q;

  if (Levels == 1) begin : g_pair_input
    assign last = in_value;
  end else begin : g_pair_tree
    assign last = g_stage[Levels-1].vector_q;
  end

  always_ff @(posedge clk) begin
    if (valid[Levels-1]) begin
      sum_q <= last[0] + last[1];
    end
  end

  assign out_valid = valid[Levels];
  assign out_sum   = sum_q;
  assign out_side  = side[Levels];

endmodule
