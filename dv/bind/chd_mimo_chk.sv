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
    input logic                                             track,
    input logic                                             recentre_enable,
    input logic                                             counter_clear,
    input logic                                             recentre_move,
    input shift_t    [     Pols-1:0]                        status_shift,
    input counter_t                                         recentre_count,
    input logic                                             rows_parallel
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
      {mimo_foe_valid, update_valid, reseed_busy, reseed_load, recentre_move, rows_parallel}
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

  // The row test refills its pipeline after a soft reset before it can pass
  localparam int RowDelay = 14;

  a_rows_refill :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ctl_dp_reset ##1 !ctl_dp_reset |-> !rows_parallel [* RowDelay])
  else $error("chd_mimo_chk: row test passed within %0d cycles of a soft reset", RowDelay);

  a_reseed_load_busy :
  assert property (@(posedge clk) disable iff (!rst_n) reseed_load |-> reseed_busy)
  else $error("chd_mimo_chk: re-seed load outside the sequence");

  // Follow each re-centre from its trigger, the cycle after a re-seed load if it was held
  localparam int ReadStart = 1;
  localparam int MoveAt = 35;
  localparam int AgeLimit = 127;
  localparam longint Centre = CentreTap;

  logic track_prior_q;
  logic trigger;
  logic running;
  logic reseed_running;
  logic start;
  logic held_q;
  logic load_prior_q;
  logic active_q;
  int age_q;
  int age;
  logic move_due;
  longint energy_q[Pols];
  longint weighted_q[Pols];
  shift_t [Pols-1:0] expected_shift;
  acc_t [Filters-1:0][Taps-1:0] moved;

  // Keep the track sample of the previous beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_prior_q <= 1'b0;
    end else if (ctl_dp_reset) begin
      track_prior_q <= 1'b0;
    end else if (beat_valid) begin
      track_prior_q <= track;
    end
  end

  // Trigger on a rising track sample of a 16QAM beat, and drop a trigger during a re-centre
  assign trigger = beat_valid && (beat_mode == Mode16qam) && track && !track_prior_q
      && recentre_enable && !tap_clear;
  assign running = active_q && (age_q <= MoveAt);
  assign reseed_running = reseed_busy && !running;
  assign start = (held_q && load_prior_q) || (trigger && !running && !reseed_running && !held_q);
  assign age = start ? 0 : age_q;
  assign move_due = running && (age_q == MoveAt);

  // Hold one trigger behind a re-seed and count the cycles from the start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      load_prior_q <= 1'b0;
      active_q <= 1'b0;
      age_q <= AgeLimit;
    end else if (ctl_dp_reset) begin
      held_q <= 1'b0;
      load_prior_q <= 1'b0;
      active_q <= 1'b0;
      age_q <= AgeLimit;
    end else begin
      load_prior_q <= reseed_load;
      if (start) begin
        held_q <= 1'b0;
      end else if (trigger && reseed_running) begin
        held_q <= 1'b1;
      end
      if (start) begin
        active_q <= 1'b1;
      end else if (move_due) begin
        active_q <= 1'b0;
      end
      age_q <= (age < AgeLimit) ? age + 1 : AgeLimit;
    end
  end

  // Sum each output's tap energies as the taps are read
  always_ff @(posedge clk) begin
    for (int pol = 0; pol < Pols; pol++) begin
      if (start) begin
        energy_q[pol] <= 0;
        weighted_q[pol] <= 0;
      end else if (running && (age_q >= ReadStart) && (age_q < ReadStart + Taps)) begin
        longint tap_energy;
        tap_energy = 0;
        for (int filter = 2 * pol; filter < 2 * pol + 2; filter++) begin
          longint part_re;
          longint part_im;
          part_re = longint'(tap[filter][age_q-ReadStart].re >>> 2);
          part_im = longint'(tap[filter][age_q-ReadStart].im >>> 2);
          tap_energy += part_re * part_re + part_im * part_im;
        end
        energy_q[pol] <= energy_q[pol] + tap_energy;
        weighted_q[pol] <= weighted_q[pol] + longint'(age_q - ReadStart) * tap_energy;
      end
    end
  end

  // Round the centroid's offset from the centre tap to whole symbols, half away from zero
  always_comb begin
    for (int pol = 0; pol < Pols; pol++) begin
      longint distance;
      longint symbols;
      distance = Centre * energy_q[pol] - weighted_q[pol];
      if (energy_q[pol] == 0) begin
        symbols = 0;
      end else begin
        symbols = ((distance < 0 ? -distance : distance) + energy_q[pol]) / (2 * energy_q[pol]);
      end
      if (symbols > ShiftLimit) begin
        symbols = ShiftLimit;
      end
      expected_shift[pol] = shift_t'(distance < 0 ? -symbols : symbols);
    end
  end

  // Shift each filter by its output's expected shift
  always_comb begin
    for (int filter = 0; filter < Filters; filter++) begin
      int pol;
      pol = (filter == FilterXx || filter == FilterXy) ? PolX : PolY;
      for (int index = 0; index < Taps; index++) begin
        int source;
        source = index - 2 * int'(expected_shift[pol]);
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
               expected_shift[PolX], expected_shift[PolY], tap_clear ? ", cleared" : "");
    end
  end

  a_recentre_move_due :
  assert property (@(posedge clk) disable iff (!rst_n) move_due |-> recentre_move)
  else $error("chd_mimo_chk: re-centre move missing %0d cycles after its start", MoveAt);

  a_recentre_move_scheduled :
  assert property (@(posedge clk) disable iff (!rst_n) recentre_move |-> move_due)
  else $error("chd_mimo_chk: re-centre move without a trigger %0d cycles before", MoveAt);

  a_recentre_moves_taps :
  assert property (@(posedge clk) disable iff (!rst_n) recentre_move && !tap_clear |=>
                   accumulator == $past(
      moved
  ))
  else $error("chd_mimo_chk: re-centre did not move the accumulators by the taps' centroid");

  a_recentre_status_shift :
  assert property (@(posedge clk) disable iff (!rst_n) recentre_move && !ctl_dp_reset |=>
                   status_shift == $past(
      expected_shift
  ))
  else $error("chd_mimo_chk: re-centre shifts in the status differ from the taps' centroid");

  // A re-seed load within 70 cycles of a re-centre's start means the two overlapped
  a_recentre_alone :
  assert property (@(posedge clk) disable iff (!rst_n) reseed_load |-> age > 2 * MoveAt)
  else $error("chd_mimo_chk: re-seed load %0d cycles after a re-centre started", $sampled(age));

  a_recentre_count_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
                   recentre_move && !counter_clear && !ctl_dp_reset |=> recentre_count == (
      ($past(recentre_count) == '1) ? $past(recentre_count) : $past(recentre_count) + 1'b1
  ))
  else $error("chd_mimo_chk: re-centre count did not step at a move");

  a_recentre_count_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !recentre_move && !counter_clear && !ctl_dp_reset |=> $stable(recentre_count))
  else $error("chd_mimo_chk: re-centre count changed without a move");

  a_recentre_count_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
                   counter_clear || ctl_dp_reset |=> recentre_count == 0)
  else $error("chd_mimo_chk: re-centre count not cleared");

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
    .track            (ctl_mimo_ctrl.track),
    .recentre_enable  (cfg_now.recentre_enable),
    .counter_clear    (ctl_mimo_ctrl.counter_clear),
    .recentre_move    (recentre_move),
    .status_shift     (mimo_ctl_status.recentre_shift),
    .recentre_count   (mimo_ctl_status.recentre_count),
    .rows_parallel    (rows_parallel)
);
