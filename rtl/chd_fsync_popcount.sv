// Pipelined popcount of 64 bits

module chd_fsync_popcount (
    input  logic        clk,
    input  logic        step,
    input  logic [63:0] bits,
    output logic [ 6:0] count
);

  logic [15:0][2:0] quad_q;
  logic [ 3:0][4:0] group_q;

  // Count groups of four bits
  always_ff @(posedge clk) begin
    if (step) begin
      for (int group = 0; group < 16; group++) begin
        quad_q[group] <= 3'(bits[4*group]) + 3'(bits[4*group+1])
            + 3'(bits[4*group+2]) + 3'(bits[4*group+3]);
      end
    end
  end

  // Add groups of four counts
  always_ff @(posedge clk) begin
    if (step) begin
      for (int group = 0; group < 4; group++) begin
        group_q[group] <= 5'(quad_q[4*group]) + 5'(quad_q[4*group+1])
            + 5'(quad_q[4*group+2]) + 5'(quad_q[4*group+3]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      count <= 7'(group_q[0]) + 7'(group_q[1]) + 7'(group_q[2]) + 7'(group_q[3]);
    end
  end

endmodule
