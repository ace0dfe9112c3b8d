// Delay line in a two-port RAM

module chd_delay_line #(
    parameter int Delay = 12,
    parameter int Width = 64
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             step,
    input  logic [Width-1:0] in_data,
    output logic [Width-1:0] out_data
);

  localparam int AddressWidth = $clog2(Delay);

  logic [AddressWidth-1:0] write_address_q;
  logic [AddressWidth-1:0] read_address;
  logic [AddressWidth-1:0] fill_q;
  logic filled_q;
  logic [Width-1:0] read_data;

  // Read the entry written Delay - 1 steps ago, which is the next one to be
  // written, so a read never meets the write of its own step.
  assign read_address = (write_address_q == AddressWidth'(Delay - 1)) ? '0 : write_address_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_address_q <= '0;
      fill_q <= '0;
      filled_q <= 1'b0;
    end else if (clear) begin
      write_address_q <= '0;
      fill_q <= '0;
      filled_q <= 1'b0;
    end else if (step) begin
      write_address_q <= read_address;
      if (fill_q != AddressWidth'(Delay - 1)) fill_q <= fill_q + 1'b1;
      filled_q <= fill_q == AddressWidth'(Delay - 1);
    end
  end

  chd_ram_2p #(
      .Depth(Delay),
      .Width(Width)
  ) u_ram (
      .clk          (clk),
      .write_enable (step),
      .write_address(write_address_q),
      .write_data   (in_data),
      .read_enable  (step),
      .read_address (read_address),
      .read_data    (read_data)
  );

  // Hide unwritten entries
  assign out_data = filled_q ? read_data : '0;

endmodule
