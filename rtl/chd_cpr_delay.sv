// Fixed data delay line

module chd_cpr_delay #(
    parameter int Width = 1,
    parameter int Depth = 1
) (
    input  logic             clk,
    input  logic             enable,
    input  logic [Width-1:0] in_data,
    output logic [Width-1:0] out_data
);

  logic [Depth-1:0][Width-1:0] stage_q;

  always_ff @(posedge clk) begin
    if (enable) begin
      stage_q[0] <= in_data;
      for (int i = 1; i < Depth; i++) begin
        stage_q[i] <= stage_q[i-1];
      end
    end
  end

  assign out_data = stage_q[Depth-1];

endmodule
