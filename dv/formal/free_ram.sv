// Single-port RAM with free read data

// This module replaces chd_ram_sp in proofs that depend on the access timing only.
module chd_ram_sp #(
    parameter int Depth = 64,
    parameter int Width = 32,
    localparam int AddressWidth = $clog2(Depth)
) (
    input  logic                    clk,
    input  logic                    enable,
    input  logic                    write,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AddressWidth-1:0] address,
    input  logic [       Width-1:0] write_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [       Width-1:0] read_data
);

  // Leave the data undriven, so the prover picks any value.
  logic [Width-1:0] free_data;

  always_ff @(posedge clk) begin
    if (enable && !write) read_data <= free_data;
  end

endmodule
