// Reset synchronizer

module chd_reset_sync
  import chd_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  logic [ResetSyncStages-1:0] sync_q;

  // Assert async, release synchronously
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[ResetSyncStages-2:0], 1'b1};
    end
  end

  assign rst_sync_n = sync_q[ResetSyncStages-1];

endmodule
