// Delay tree branch

module chd_cdc_branch #(
    parameter int Width = 12
) (
    input  logic             clk,
    input  logic [Width-1:0] root,
    output logic [Width-1:0] leaf
);

  always_ff @(posedge clk) begin
    leaf <= root;
  end

endmodule
