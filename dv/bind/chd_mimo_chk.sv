// chd_mimo invariant checker

module chd_mimo_chk
  import chd_pkg::*;
  import chd_mimo_pkg::*;
#(
    parameter int SymbolsPerBeat = 16,
    parameter int OutputLatency = 5,
    parameter int UpdateLatency = 12,
    localparam int TapCopies = (SymbolsPerBeat + TapCopySymbols - 1) / TapCopySymbols
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             ctl_dp_reset,
    input logic                                             tr_mimo_valid,
    input beat_tag_t                                        tr_mimo_tag,
    input logic                                             mimo_foe_valid,
    input beat_tag_t                                        mimo_foe_tag,
    input logic                                             update_valid,
    input beat_tag_t                                        update_tag,
    input logic                                             tap_clear,
    input tap_t      [  Filters-1:0][   Taps-1:0]           tap,
    input tap_t      [TapCopies-1:0][Filters-1:0][Taps-1:0] filter_tap,
    input logic                                             reseed_busy,
    input logic                                             reseed_load,
    input counter_t                                         singularity_count,
    input logic                                             beat_valid,
    input mode_t                                            beat_mode,
    input acc_t      [  Filters-1:0][   Taps-1:0]           accumulator,
    input logic                                             recentre_move,
    input shift_t    [     Pols-1:0]                        recentre_shift,
    input counter_t                                         recentre_count
);

  localparam int LoopBudget = 20;

  // Count the root and leaf registers that carry the taps to the filter slices. The filter
  // takes its taps behind the window copies, so those stages come off the loop.
  localparam int TapStages = 2;
  localparam int LoopDelay = UpdateLatency + TapStages - WindowStage;

  // Check the loop budget
  if (LoopDelay > LoopBudget) begin : g_budget
    $error("chd_mimo_chk: tap loop of %0d cycles exceeds %0d beats", LoopDelay, LoopBudget);
  end

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {mimo_foe_valid, update_valid, reseed_busy, reseed_load}
  ))
  else $error("chd_mimo_chk: control output unknown");

  a_output_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (tr_mimo_valid && !ctl_dp_reset) ##1 !ctl_dp_reset [* OutputLatency - 1] ##1 1'b1
                   |-> mimo_foe_valid)
  else $error("chd_mimo_chk: output beat missing %0d cycles after its input", OutputLatency);

  a_no_spurious_output :
  assert property (@(posedge clk) disable iff (!rst_n) mimo_foe_valid |-> $past(
      tr_mimo_valid, OutputLatency
  ))
  else $error("chd_mimo_chk: output beat without an input beat");

  a_tag_travels :
  assert property (@(posedge clk) disable iff (!rst_n) mimo_foe_valid |-> mimo_foe_tag == $past(
      tr_mimo_tag, OutputLatency
  ))
  else $error("chd_mimo_chk: output tag differs from its input beat");

  // Every gradient reaches the taps UpdateLatency cycles after its beat, and the beat on the
  // port LoopDelay cycles after it is the first one filtered with the new taps
  a_loop_delay :
  assert property (@(posedge clk) disable iff (!rst_n) update_valid |-> $past(
      tr_mimo_valid, UpdateLatency
  ) && update_tag == $past(
      tr_mimo_tag, UpdateLatency
  ))
  else $error("chd_mimo_chk: gradient applied to the taps out of step with its beat");

  a_loop_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (tr_mimo_valid && !ctl_dp_reset) ##1 !ctl_dp_reset [* UpdateLatency - 1] ##1 1'b1
                   |-> update_valid)
  else
    $error(
        "chd_mimo_chk: a beat's gradient did not reach the taps within %0d beats", UpdateLatency
    );

  // Every filter copy shows the accumulators TapStages cycles late. A clear reaches the root
  // at once, a cycle early.
  for (genvar copy = 0; copy < TapCopies; copy++) begin : g_copy
    a_tap_distribution :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        tap_clear, TapStages
    ) |-> filter_tap[copy] == $past(
        tap, TapStages
    ))
    else $error("chd_mimo_chk: filter copy %0d not %0d cycles behind the taps", copy, TapStages);
  end

  a_reseed_load_busy :
  assert property (@(posedge clk) disable iff (!rst_n) reseed_load |-> reseed_busy)
  else $error("chd_mimo_chk: re-seed load outside the sequence");

  // Bound the cycles from a 16QAM beat in stage 6 to its move, a re-seed's wait included
  localparam int RecentreCycles = 36;
  localparam int MoveWindow = 2 * RecentreCycles;

  int qam_age_q;
  acc_t [Filters-1:0][Taps-1:0] moved;

  // Count cycles since the last 16QAM beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qam_age_q <= MoveWindow;
    end else if (beat_valid && (beat_mode == Mode16qam)) begin
      qam_age_q <= 0;
    end else if (qam_age_q < MoveWindow) begin
      qam_age_q <= qam_age_q + 1;
    end
  end

  // Shift each filter by its output's shift
  always_comb begin
    for (int filter = 0; filter < Filters; filter++) begin
      int pol;
      pol = (filter == FilterXx || filter == FilterXy) ? PolX : PolY;
      for (int index = 0; index < Taps; index++) begin
        int source;
        source = index - 2 * int'(recentre_shift[pol]);
        moved[filter][index] = '0;
        for (int candidate = 0; candidate < Taps; candidate++) begin
          if (candidate == source) begin
            moved[filter][index] = accumulator[filter][candidate];
          end
        end
      end
    end
  end

  // Report each move
  always_ff @(posedge clk) begin
    if (rst_n && recentre_move) begin
      $display("chd_mimo_chk: re-centre at %0t, output X by %0d, output Y by %0d symbols%s", $time,
               recentre_shift[PolX], recentre_shift[PolY], tap_clear ? ", cleared" : "");
    end
  end

  a_recentre_moves_taps :
  assert property (@(posedge clk) disable iff (!rst_n) recentre_move && !tap_clear |=>
                   accumulator == $past(
      moved
  ))
  else $error("chd_mimo_chk: re-centre did not shift the accumulators by whole symbols");

  a_recentre_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n) recentre_move |->
                   recentre_shift[PolX] inside {[-ShiftLimit : ShiftLimit]}
                   && recentre_shift[PolY] inside {[-ShiftLimit : ShiftLimit]})
  else $error("chd_mimo_chk: re-centre shift outside three symbols");

  a_recentre_after_qam :
  assert property (@(posedge clk) disable iff (!rst_n) recentre_move |-> qam_age_q < MoveWindow)
  else $error("chd_mimo_chk: re-centre without a 16QAM beat before it");

  a_recentre_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(recentre_move && reseed_load))
  else $error("chd_mimo_chk: re-centre and re-seed in one cycle");

  a_recentre_count_steps :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_reset) recentre_count != $past(
      recentre_count
  ) |-> recentre_count == 0 || (recentre_count == $past(
      recentre_count
  ) + 1 && $past(
      recentre_move
  )))
  else $error("chd_mimo_chk: re-centre count jumped");

  a_count_steps :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_reset) singularity_count != $past(
      singularity_count
  ) |-> singularity_count == 0 || singularity_count == $past(
      singularity_count
  ) + 1)
  else $error("chd_mimo_chk: singularity count jumped");

endmodule

bind chd_mimo chd_mimo_chk #(
    .SymbolsPerBeat(SymbolsPerBeat),
    .OutputLatency (chd_mimo_pkg::FilterLatency),
    .UpdateLatency (UpdateStage)
) u_chd_mimo_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctl_dp_reset     (ctl_dp_reset),
    .tr_mimo_valid    (tr_mimo_valid),
    .tr_mimo_tag      (tr_mimo_tag),
    .mimo_foe_valid   (mimo_foe_valid),
    .mimo_foe_tag     (mimo_foe_tag),
    .update_valid     (valid_q[StepStage]),
    .update_tag       (tag_q[StepStage]),
    .tap_clear        (tap_clear),
    .tap              (tap),
    .filter_tap       (filter_tap),
    .reseed_busy      (u_centroid.busy),
    .reseed_load      (reseed_load),
    .singularity_count(mimo_ctl_status.singularity_count),
    .beat_valid       (valid_q[MagnitudeStage-1]),
    .beat_mode        (cfg_q[MagnitudeStage-1].mode),
    .accumulator      (accumulator),
    .recentre_move    (recentre_move),
    .recentre_shift   (u_centroid.shift),
    .recentre_count   (mimo_ctl_status.recentre_count)
);
