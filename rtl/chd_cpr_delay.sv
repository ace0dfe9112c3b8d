// Fixed data delay line

module chd_cpr_delay #(
    parameter int Width = 1,
    parameter int Depth = 1
) (
    input  logic             clk,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only a line in RAM has a fill count to reset
    input  logic             rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             enable,
    input  logic [Width-1:0] in_data,
    output logic [Width-1:0] out_data
);

  localparam int FlopLimitBits = 4096;

  if (Width * Depth > FlopLimitBits) begin : g_ram
    chd_delay_line #(
        .Delay(Depth),
        .Width(Width)
    ) u_line (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (1'b0),
        .step    (enable),
        .in_data (in_data),
        .out_data(out_data)
    );
  end else begin : g_flops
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
  end

endmodule
