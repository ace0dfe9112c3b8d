// RDE ring loop checker

module chd_ring_chk
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16,
    parameter int BudgetSuperframes = 2,
    localparam int SuperframeBeats = SuperframeSymbols / SymbolsPerBeat
) (
    input logic      clk,
    input logic      rst_n,
    input logic      ctl_dp_reset,
    input logic      mimo_foe_valid,
    input beat_tag_t mimo_foe_tag,
    input logic      fsync_llr_valid,
    input logic      fsync_llr_sf_start,
    input beat_tag_t fsync_llr_tag,
    input llr_ring_t llr_mimo_ring
);

  localparam longint Budget = longint'(BudgetSuperframes) * longint'(SuperframeBeats);

  // Copy the reset to a net
  logic in_reset;

  assign in_reset = !rst_n || ctl_dp_reset;

  logic ring_beat;
  logic output_valid_q;
  logic ring_valid_q;
  logic [RingOffsetWidth-1:0] ring_offset_q;
  logic new_rings;

  // Find new estimates on the port, and beats entering the ring stage one cycle after they
  // leave the equalizer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_valid_q <= 1'b0;
      ring_valid_q <= 1'b0;
      ring_offset_q <= '0;
    end else begin
      output_valid_q <= mimo_foe_valid && !ctl_dp_reset;
      ring_valid_q <= llr_mimo_ring.valid;
      ring_offset_q <= llr_mimo_ring.offset;
    end
  end

  assign ring_beat = output_valid_q;
  assign new_rings = llr_mimo_ring.valid && (!ring_valid_q || llr_mimo_ring.offset != ring_offset_q);

  // Count beats at chd_llr's input and at chd_mimo's output, and note where each superframe
  // reached chd_llr and where it left chd_mimo
  longint llr_beats;
  longint out_beats;
  longint beat_of_tag[beat_number_t];
  longint start_current;
  longint start_previous;
  longint out_start_current;
  longint out_start_previous;
  logic start_current_known;
  logic start_previous_known;
  logic pending;
  longint pending_start;
  longint pending_out_start;
  longint worst = 0;
  longint worst_from_output = 0;
  int measured = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_beats <= 0;
      out_beats <= 0;
      start_current <= 0;
      start_previous <= 0;
      out_start_current <= 0;
      out_start_previous <= 0;
      start_current_known <= 1'b0;
      start_previous_known <= 1'b0;
      pending <= 1'b0;
      pending_start <= 0;
      pending_out_start <= 0;
    end else if (ctl_dp_reset) begin
      start_current_known <= 1'b0;
      start_previous_known <= 1'b0;
      pending <= 1'b0;
    end else begin
      if (mimo_foe_valid) begin
        beat_of_tag[mimo_foe_tag.out_beat] = out_beats;
        out_beats <= out_beats + 1;
      end
      if (fsync_llr_valid) llr_beats <= llr_beats + 1;

      if (fsync_llr_valid && fsync_llr_sf_start) begin
        start_previous <= start_current;
        start_previous_known <= start_current_known;
        out_start_previous <= out_start_current;
        start_current <= llr_beats;
        start_current_known <= 1'b1;
        out_start_current <= beat_of_tag.exists(fsync_llr_tag.out_beat)
            ? beat_of_tag[fsync_llr_tag.out_beat] : -1;
      end

      // Start a measurement when a new estimate reaches the port
      if (new_rings && start_previous_known) begin
        pending <= 1'b1;
        pending_start <= start_previous;
        pending_out_start <= out_start_previous;
      end else if (pending && ring_beat) begin
        pending <= 1'b0;
      end
    end
  end

  // Measure the first beat that takes the new rings, from the first beat of the estimated
  // superframe at chd_llr. The time from where that beat left chd_mimo is shown as well.
  always @(posedge clk) begin
    if (!in_reset && pending && ring_beat) begin
      if (llr_beats - pending_start > worst) worst <= llr_beats - pending_start;
      if (pending_out_start >= 0 && out_beats - 1 - pending_out_start > worst_from_output) begin
        worst_from_output <= out_beats - 1 - pending_out_start;
      end
      measured <= measured + 1;
      if (measured < 4) begin
        $display(
            "chd_ring_chk: rings of the superframe from chd_llr beat %0d used %0d beats later (%0d beats after it left chd_mimo)",
            pending_start, llr_beats - pending_start, out_beats - 1 - pending_out_start);
      end
    end
  end

  // Check the ring loop budget at the first beat that leaves chd_mimo after the load. Beats
  // that reach chd_llr while chd_mimo sends none (the drain at the end of a file) process no
  // rings, so they do not count against the loop.
  a_ring_budget :
  assert property (@(posedge clk) disable iff (in_reset)
                   pending && ring_beat |-> llr_beats - pending_start <= Budget)
  else
    $error(
        "chd_ring_chk: rings of the superframe from chd_llr beat %0d first used %0d beats later, budget %0d",
        pending_start,
        llr_beats - pending_start,
        Budget
    );

  a_ring_superframe :
  assert property (@(posedge clk) disable iff (in_reset) new_rings |-> start_previous_known)
  else $error("chd_ring_chk: a ring estimate was taken without a whole superframe behind it");

  final begin
    $display(
        "chd_ring_chk: %0d ring loads measured, longest %0d beats from chd_llr (%0d from chd_mimo's output), budget %0d",
        measured, worst, worst_from_output, Budget);
  end

endmodule

bind chd_top chd_ring_chk #(
    .SymbolsPerBeat(SymbolsPerBeat)
) u_chd_ring_chk (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .ctl_dp_reset      (ctl_dp_reset),
    .mimo_foe_valid    (mimo_foe_valid),
    .mimo_foe_tag      (mimo_foe_tag),
    .fsync_llr_valid   (fsync_llr_valid),
    .fsync_llr_sf_start(fsync_llr_sf_start),
    .fsync_llr_tag     (fsync_llr_tag),
    .llr_mimo_ring     (llr_mimo_ring)
);
