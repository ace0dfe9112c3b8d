// Frame synchronizer checker

module chd_fsync_chk
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 128
) (
    input logic                                                        clk,
    input logic                                                        rst_n,
    input logic                                                        ctl_dp_reset,
    input fsync_ctrl_t                                                 ctl_fsync_ctrl,
    input logic                                                        fsync_mimo_singularity,
    input logic                                                        fsync_llr_valid,
    input symbol_t       [          Pols-1:0][SymbolsPerBeat-1:0]      fsync_llr_symbol,
    input logic          [SymbolsPerBeat-1:0]                          fsync_llr_mask,
    input logic          [SymbolsPerBeat-1:0]                          fsync_llr_pilot,
    input logic          [          Pols-1:0][SymbolsPerBeat-1:0][1:0] fsync_llr_reference,
    input logic                                                        fsync_llr_sf_start,
    input fsync_status_t                                               fsync_ctl_status,
    input logic          [          Pols-1:0][               2:0]      slip_add
);

  localparam int P = SymbolsPerBeat;

  int failures = 0;

  // Check quiet in soft reset
  assert property (@(posedge clk) disable iff (!rst_n) ctl_dp_reset |-> !fsync_llr_valid)
  else begin
    failures++;
    $error("fsync: output valid during soft reset");
  end

  // Check the hold line output known
  assert property (@(posedge clk) disable iff (!rst_n) fsync_llr_valid |-> !$isunknown(
      {fsync_llr_symbol, fsync_llr_mask, fsync_llr_pilot, fsync_llr_sf_start}
  ))
  else begin
    failures++;
    $error("fsync: unknown bits in an output beat");
  end

  // Check data and pilot exclusive
  assert property (@(posedge clk) disable iff (!rst_n)
      fsync_llr_valid |-> (fsync_llr_mask & fsync_llr_pilot) == '0)
  else begin
    failures++;
    $error("fsync: symbol marked both data and known");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      fsync_llr_valid && (fsync_llr_mask | fsync_llr_pilot) != '0 |-> (fsync_llr_mask | fsync_llr_pilot) == '1)
  else begin
    failures++;
    $error("fsync: beat partly tracked");
  end

  // Check superframe start symbol
  assert property (@(posedge clk) disable iff (!rst_n)
      fsync_llr_valid && fsync_llr_sf_start |-> fsync_llr_pilot[0] && !fsync_llr_mask[0])
  else begin
    failures++;
    $error("fsync: superframe start without training symbol 0");
  end

  // Data symbols carry no reference
  for (genvar index = 0; index < P; index++) begin : g_reference
    assert property (@(posedge clk) disable iff (!rst_n)
        fsync_llr_valid && fsync_llr_mask[index] |-> fsync_llr_reference[PolX][index] == 2'd0
        && fsync_llr_reference[PolY][index] == 2'd0)
    else begin
      failures++;
      $error("fsync: reference on a data symbol");
    end
  end

  // Check lock excludes singularity
  assert property (@(posedge clk) disable iff (!rst_n)
      fsync_ctl_status.locked |-> !fsync_ctl_status.singularity && !fsync_mimo_singularity)
  else begin
    failures++;
    $error("fsync: singularity while locked");
  end

  // Check slip count rises
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_reset || ctl_fsync_ctrl.counter_clear)
      ##1 !$past(
      ctl_dp_reset || ctl_fsync_ctrl.counter_clear
  ) |-> fsync_ctl_status.slip_count >= $past(
      fsync_ctl_status.slip_count
  ))
  else begin
    failures++;
    $error("fsync: slip count fell");
  end

  // Check the quadrants move in lock only with a counted slip
  assert property (@(posedge clk) disable iff (!rst_n)
      fsync_ctl_status.locked && $past(fsync_ctl_status.locked)
      && fsync_ctl_status.quadrant_x != $past(fsync_ctl_status.quadrant_x) |-> slip_add[PolX] != '0)
  else begin
    failures++;
    $error("fsync: quadrant_x moved in lock without a slip");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      fsync_ctl_status.locked && $past(fsync_ctl_status.locked)
      && fsync_ctl_status.quadrant_y != $past(fsync_ctl_status.quadrant_y) |-> slip_add[PolY] != '0)
  else begin
    failures++;
    $error("fsync: quadrant_y moved in lock without a slip");
  end

endmodule

bind chd_fsync chd_fsync_chk #(
    .SymbolsPerBeat(SymbolsPerBeat)
) u_fsync_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctl_dp_reset          (ctl_dp_reset),
    .ctl_fsync_ctrl        (ctl_fsync_ctrl),
    .fsync_mimo_singularity(fsync_mimo_singularity),
    .fsync_llr_valid       (fsync_llr_valid),
    .fsync_llr_symbol      (fsync_llr_symbol),
    .fsync_llr_mask        (fsync_llr_mask),
    .fsync_llr_pilot       (fsync_llr_pilot),
    .fsync_llr_reference   (fsync_llr_reference),
    .fsync_llr_sf_start    (fsync_llr_sf_start),
    .fsync_ctl_status      (fsync_ctl_status),
    .slip_add              (slip_add)
);
