// chd_cpr invariant checker

module chd_cpr_chk
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_dp_reset,
    input logic foe_cpr_valid,
    input logic cpr_foe_valid,
    input logic cpr_fsync_valid,
    input logic [Pols-1:0] unwrap_valid,
    input logic [Pols-1:0] restarted,
    input logic [Pols-1:0][SymbolsPerBeat/8-1:0][15:0] unwrapped,
    input logic [Pols-1:0][15:0] carry
);

  localparam int Blocks = SymbolsPerBeat / 8;
  localparam int Levels = $clog2(Blocks);
  localparam int SlopeLatency = 36 + Levels;
  localparam int OutputLatency = 54 + Levels;
  localparam int FoeLatency = 19;
  localparam int FoeUpdate = 3;
  localparam int FoeNcoOffset = 16;
  localparam int LoopBudget = 64;
  localparam int LoopBeats = FoeLatency + 1 + SlopeLatency + FoeUpdate - FoeNcoOffset;

  // Read the reset through a net of its own. Lint takes rst_n in a disable iff as a
  // synchronous use beside its asynchronous use in the unit (SYNCASYNCNET).
  logic in_reset;

  assign in_reset = !rst_n;

  // Check the loop budget
  initial begin
    a_loop_budget :
    assert (LoopBeats <= LoopBudget)
    else $error("chd_cpr: fine loop delay %0d beats over the budget of %0d", LoopBeats, LoopBudget);
  end

  // Expect strobes per released beat
  logic held_q;
  logic [SlopeLatency-1:0] expect_slope_q;
  logic [OutputLatency-1:0] expect_output_q;
  logic release_beat;

  assign release_beat = foe_cpr_valid && held_q && !ctl_dp_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      expect_slope_q <= '0;
      expect_output_q <= '0;
    end else if (ctl_dp_reset) begin
      held_q <= 1'b0;
      expect_slope_q <= '0;
      expect_output_q <= '0;
    end else begin
      held_q <= held_q || foe_cpr_valid;
      expect_slope_q <= {expect_slope_q[SlopeLatency-2:0], release_beat};
      expect_output_q <= {expect_output_q[OutputLatency-2:0], release_beat};
    end
  end

  // Check slope and output delays
  a_slope_delay :
  assert property (@(posedge clk) disable iff (in_reset)
                   cpr_foe_valid == (expect_slope_q[SlopeLatency-1] && !ctl_dp_reset));

  a_output_delay :
  assert property (@(posedge clk) disable iff (in_reset)
                   cpr_fsync_valid == (expect_output_q[OutputLatency-1] && !ctl_dp_reset));

  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (in_reset)
                   ctl_dp_reset |-> !cpr_foe_valid && !cpr_fsync_valid);

  function automatic logic within_quarter(logic [15:0] later, logic [15:0] earlier);
    logic signed [15:0] step;
    step = $signed(later - earlier);
    return (step >= -16'sd8192) && (step < 16'sd8192);
  endfunction

  function automatic logic blocks_continuous(logic [Blocks-1:0][15:0] phase);
    for (int b = 1; b < Blocks; b++) begin
      if (!within_quarter(phase[b], phase[b-1])) return 1'b0;
    end
    return 1'b1;
  endfunction

  for (genvar pol = 0; pol < Pols; pol++) begin : g_pol
    // Check phase continuity
    a_beat_continuity :
    assert property (@(posedge clk) disable iff (in_reset || ctl_dp_reset)
                     unwrap_valid[pol] && !restarted[pol]
                     |-> within_quarter(
        unwrapped[pol][0], $past(carry[pol])
    ));

    a_block_continuity :
    assert property (@(posedge clk) disable iff (in_reset || ctl_dp_reset)
                     unwrap_valid[pol] |-> blocks_continuous(
        unwrapped[pol]
    ));

    // Check the beat carry
    a_carry :
    assert property (@(posedge clk) disable iff (in_reset || ctl_dp_reset)
                     unwrap_valid[pol] |-> carry[pol] == unwrapped[pol][Blocks-1]);
  end

endmodule

bind chd_cpr chd_cpr_chk #(
    .SymbolsPerBeat(SymbolsPerBeat)
) u_chd_cpr_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctl_dp_reset   (ctl_dp_reset),
    .foe_cpr_valid  (foe_cpr_valid),
    .cpr_foe_valid  (cpr_foe_valid),
    .cpr_fsync_valid(cpr_fsync_valid),
    .unwrap_valid   ({g_pol[1].u_pol.u_unwrap.unwrap_valid, g_pol[0].u_pol.u_unwrap.unwrap_valid}),
    .restarted      ({g_pol[1].u_pol.u_unwrap.restarted, g_pol[0].u_pol.u_unwrap.restarted}),
    .unwrapped      ({g_pol[1].u_pol.u_unwrap.unwrapped, g_pol[0].u_pol.u_unwrap.unwrapped}),
    .carry          ({g_pol[1].u_pol.u_unwrap.carry_q, g_pol[0].u_pol.u_unwrap.carry_q})
);
