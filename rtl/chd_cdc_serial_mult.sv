// Serial shift-add multiplier

module chd_cdc_serial_mult #(
    parameter  int McandWidth   = 32,
    parameter  int MplierWidth  = 40,
    localparam int ProductWidth = McandWidth + MplierWidth,
    localparam int CountWidth   = $clog2(MplierWidth + 1)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic                    start,
    input  logic [  McandWidth-1:0] mcand,
    input  logic [ MplierWidth-1:0] mplier,
    output logic                    done,
    output logic [ProductWidth-1:0] product
);

  logic busy_q;
  logic [CountWidth-1:0] count_q;
  logic [McandWidth-1:0] mcand_q;
  logic [McandWidth-1:0] high_q;
  logic [MplierWidth-1:0] low_q;
  logic [McandWidth:0] partial;

  // Add one bit per cycle
  assign partial = {1'b0, high_q} + (low_q[0] ? {1'b0, mcand_q} : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      count_q <= '0;
      done    <= 1'b0;
    end else if (clear) begin
      busy_q  <= 1'b0;
      count_q <= '0;
      done    <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy_q  <= 1'b1;
        count_q <= '0;
      end else if (busy_q) begin
        count_q <= count_q + 1'b1;
        if (count_q == CountWidth'(MplierWidth - 1)) begin
          busy_q <= 1'b0;
          done   <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      mcand_q <= mcand;
      high_q  <= '0;
      low_q   <= mplier;
    end else if (busy_q) begin
      high_q <= partial[McandWidth:1];
      low_q  <= {partial[0], low_q[MplierWidth-1:1]};
    end
  end

  assign product = {high_q, low_q};

endmodule
