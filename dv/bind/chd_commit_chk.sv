// Tagged commit checkers

module chd_cfg_commit_chk
  import chd_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         ctl_dp_reset,
    input logic         request,
    input logic         beat_valid,
    input beat_number_t beat_number,
    input logic         pending,
    input beat_number_t pending_beat
);

  beat_number_t lead;
  logic passed;
  logic reported_q;

  assign lead = pending_beat - beat_number;
  assign passed = pending && beat_valid && lead[BeatNumberWidth-1];

  // Report each passed tag once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reported_q <= 1'b0;
    end else if (!pending || request || ctl_dp_reset) begin
      reported_q <= 1'b0;
    end else if (passed) begin
      reported_q <= 1'b1;
    end
  end

  // A beat past the pending tag means the tag will not come round for 2^16 beats
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_reset) !reported_q |-> !passed)
  else
    $error(
        "%m: beat %0d is past the pending commit tag %0d", beat_number, pending_beat
    );

endmodule

bind chd_cfg_commit chd_cfg_commit_chk u_chd_cfg_commit_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .ctl_dp_reset(ctl_dp_reset),
    .request     (ctl_dp_commit.request),
    .beat_valid  (beat_valid),
    .beat_number (beat_number),
    .pending     (pending_q),
    .pending_beat(pending_beat_q)
);

module chd_commit_tag_chk
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    parameter int TagMargin = 8
) (
    input logic          clk,
    input logic          rst_n,
    input logic          ctl_dp_reset,
    input beat_number_t  fe_ctl_in_beat,
    input fsync_status_t fsync_ctl_status
);

  localparam int Beats = SuperframeSymbols / SymbolsPerBeat;
  localparam int Ahead = (SymbolsPerBeat >= 64) ? SymbolsPerBeat / 32 : 1;

  beat_number_t in_beat_q;
  beat_number_t tag_q;
  logic tag_valid_q;
  beat_number_t lead;
  logic update;
  int updates = 0;
  int smallest = Ahead * Beats;

  // Measure the lead as chd_ctl_commit does, against the count one cycle older
  assign lead = fsync_ctl_status.sf_in_beat - in_beat_q;
  assign update = fsync_ctl_status.sf_tag_valid
      && (!tag_valid_q || (fsync_ctl_status.sf_in_beat != tag_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_beat_q <= '0;
      tag_q <= '0;
      tag_valid_q <= 1'b0;
    end else begin
      in_beat_q <= fe_ctl_in_beat;
      tag_q <= fsync_ctl_status.sf_in_beat;
      tag_valid_q <= fsync_ctl_status.sf_tag_valid;
    end
  end

  // Record the smallest lead at a tag update
  always @(posedge clk) begin
    if (rst_n && !ctl_dp_reset && update) begin
      updates++;
      if ($signed(lead) < smallest) smallest = $signed(lead);
    end
  end

  // A new tag must leave time to issue a request before chd_fe reaches it
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_reset)
      update |-> !lead[BeatNumberWidth-1] && (lead > BeatNumberWidth'(TagMargin)))
  else $error("chd_commit_tag_chk: new tag %0d leads chd_fe's count by only %0d beats",
              fsync_ctl_status.sf_in_beat, $signed(lead));

  final begin
    $display("chd_commit_tag_chk: %0d tag updates, lead %0d of %0d beats, chd_fe %0d beats ahead of the alignment stage, issue window %0d beats",
             updates, smallest, Ahead * Beats, Ahead * Beats - smallest, smallest - TagMargin);
  end

endmodule

bind chd_top chd_commit_tag_chk #(
    .SymbolsPerBeat(SymbolsPerBeat)
) u_chd_commit_tag_chk (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .ctl_dp_reset    (ctl_dp_reset),
    .fe_ctl_in_beat  (fe_ctl_in_beat),
    .fsync_ctl_status(fsync_ctl_status)
);
