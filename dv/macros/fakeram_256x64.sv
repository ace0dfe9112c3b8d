// Simulation model of the fakeram_256x64 macro

module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] storage[256];

  // Write, or read with data on the next edge
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      storage[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= storage[addr_in];
    end
  end

endmodule
