// Simulation model of the fakeregfile_128x64 macro

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in
);

  logic [63:0] storage[128];

  // Write on the write clock
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      storage[waddr_in] <= wdata_in;
    end
  end

  // Read with data on the next edge, held while idle
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= storage[raddr_in];
    end
  end

endmodule
