// Pipelined popcount of 64 bits

module chd_fsync_popcount (
    input  logic        clk,
    input  logic        step,
    input  logic [63:0] bits,
    output logic [ 6:0] count
);

  localparam int Groups = 9;
  localparam int Triples = 3;

  logic [Groups-1:0][2:0] group_q;
  logic spare_q;
  logic [Triples-1:0][4:0] triple_q;

  // Add three in carry-save
  function automatic logic [6:0] add_three(input logic [6:0] first, input logic [6:0] second,
                                           input logic [6:0] third, input logic carry_in);
    logic [6:0] sum;
    logic [6:0] carry;
    sum   = first ^ second ^ third;
    carry = ((first & second) | (first & third) | (second & third)) << 1;
    return sum + carry + 7'(carry_in);
  endfunction

  // Count seven-bit groups
  always_ff @(posedge clk) begin
    if (step) begin
      for (int group = 0; group < Groups; group++) begin
        logic [2:0] first;
        logic [2:0] second;
        first = 3'(add_three(7'(bits[7*group]), 7'(bits[7*group+1]), 7'(bits[7*group+2]), 1'b0));
        second = 3'(add_three(7'(bits[7*group+3]), 7'(bits[7*group+4]), 7'(bits[7*group+5]), 1'b0));
        group_q[group] <= first + second + 3'(bits[7*group+6]);
      end
      spare_q <= bits[63];
    end
  end

  // Add group counts in threes
  always_ff @(posedge clk) begin
    if (step) begin
      for (int triple = 0; triple < Triples; triple++) begin
        triple_q[triple] <= 5'(add_three(
            7'(group_q[3*triple]),
            7'(group_q[3*triple+1]),
            7'(group_q[3*triple+2]),
            triple == 0 && spare_q
        ));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      count <= add_three(7'(triple_q[0]), 7'(triple_q[1]), 7'(triple_q[2]), 1'b0);
    end
  end

endmodule
