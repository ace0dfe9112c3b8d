// Shadow set commit

module chd_ctl_commit
  import chd_pkg::*;
  import chd_ctl_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                ctl_dp_reset,
    input logic                command_commit,
    input cfg_set_t            shadow_set,
    input logic          [7:0] commit_hold,
    input logic                frame_locked,
    input beat_number_t        fe_ctl_in_beat,
    // Only the superframe tags are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input fsync_status_t       fsync_ctl_status,
    /* verilator lint_on UNUSEDSIGNAL */

    output cfg_set_t frozen_set,
    output commit_t  ctl_dp_commit,
    output logic     commit_busy,
    output logic     commit_waiting
);

  localparam int SuperframeBeats = SuperframeSymbols / SymbolsPerBeat;
  localparam int SuperframeShift = $clog2(SuperframeBeats);
  localparam int HoldLimit = 32767;
  localparam int ProductWidth = 24;
  localparam int TagMargin = 8;
  localparam int MarginShift = $clog2(TagMargin);

  typedef enum logic [1:0] {
    CommitIdle = 2'd0,
    CommitImmediate = 2'd1,
    CommitTagged = 2'd2
  } commit_state_t;

  commit_state_t state_q;
  logic waiting_q;
  cfg_set_t frozen_q;
  commit_t commit_q;
  beat_number_t tag_out_q;
  beat_number_t hold_beats_q;
  beat_number_t tag_distance_q;
  logic distance_ready_q;
  beat_number_t fe_in_beat_q;
  beat_tag_t next_tag_q;
  logic next_tag_ahead_q;

  logic [ProductWidth-1:0] hold_product;
  beat_number_t tag_lead;
  logic tag_passed;
  logic issue;
  logic issue_immediate;
  logic issue_tagged;

  // Cap hold below half range
  assign hold_product = ProductWidth'(commit_hold) << SuperframeShift;

  // Register the hold and the tag distance, so each has a cycle before the compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_beats_q <= '0;
      tag_distance_q <= '0;
      distance_ready_q <= 1'b0;
    end else begin
      hold_beats_q <= (hold_product > ProductWidth'(HoldLimit))
          ? beat_number_t'(HoldLimit) : beat_number_t'(hold_product);
      tag_distance_q <= fsync_ctl_status.sf_out_beat - tag_out_q;
      distance_ready_q <= (state_q == CommitTagged) && fsync_ctl_status.sf_tag_valid;
    end
  end

  // Check the tag against chd_fe's count. chd_fe can take four more beats
  // before the request reaches its commit register, and the margin of 8 leaves
  // four to spare. A power of two keeps the compare an OR of the upper bits.
  assign tag_lead = fsync_ctl_status.sf_in_beat - fe_in_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_in_beat_q <= '0;
      next_tag_q <= '0;
      next_tag_ahead_q <= 1'b0;
    end else begin
      fe_in_beat_q <= fe_ctl_in_beat;
      next_tag_q <= '{in_beat: fsync_ctl_status.sf_in_beat, out_beat: fsync_ctl_status.sf_out_beat};
      next_tag_ahead_q <= fsync_ctl_status.sf_tag_valid && !tag_lead[BeatNumberWidth-1]
          && (tag_lead[BeatNumberWidth-2:MarginShift] != '0);
    end
  end

  // The distance of the first tagged cycle still refers to the previous tag
  assign tag_passed = distance_ready_q && !tag_distance_q[BeatNumberWidth-1]
      && (tag_distance_q >= hold_beats_q);

  assign issue = waiting_q && (state_q == CommitIdle) && !ctl_dp_reset;
  assign issue_immediate = issue && !frame_locked;
  assign issue_tagged = issue && frame_locked && fsync_ctl_status.sf_tag_valid
      && next_tag_ahead_q;

  assign frozen_set = frozen_q;
  assign ctl_dp_commit = commit_q;
  assign commit_busy = (state_q != CommitIdle);
  assign commit_waiting = waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= CommitIdle;
      waiting_q <= 1'b0;
      frozen_q  <= cfg_reset_value();
      commit_q  <= '0;
      tag_out_q <= '0;
    end else begin
      commit_q.request <= 1'b0;

      // Requests merge while one waits
      if (issue_immediate || issue_tagged) begin
        waiting_q <= 1'b0;
      end else if (command_commit) begin
        waiting_q <= 1'b1;
      end

      if (ctl_dp_reset) begin
        state_q <= CommitIdle;
      end else begin
        unique case (state_q)
          CommitIdle: begin
            if (issue_immediate) begin
              frozen_q <= shadow_set;
              commit_q <= '{request: 1'b1, immediate: 1'b1, in_beat: '0, out_beat: '0};
              state_q  <= CommitImmediate;
            end else if (issue_tagged) begin
              frozen_q <= shadow_set;
              commit_q <= '{
                  request: 1'b1,
                  immediate: 1'b0,
                  in_beat: next_tag_q.in_beat,
                  out_beat: next_tag_q.out_beat
              };
              tag_out_q <= next_tag_q.out_beat;
              state_q <= CommitTagged;
            end
          end
          CommitImmediate: state_q <= CommitIdle;
          CommitTagged: begin
            // Finish at once on lock loss, so no unit waits for a tag that never comes
            if (!frame_locked) begin
              commit_q <= '{request: 1'b1, immediate: 1'b1, in_beat: '0, out_beat: '0};
              state_q  <= CommitImmediate;
            end else if (tag_passed) begin
              state_q <= CommitIdle;
            end
          end
          default: state_q <= CommitIdle;
        endcase
      end
    end
  end

endmodule
