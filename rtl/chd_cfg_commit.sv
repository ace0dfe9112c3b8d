// Committed register copy

module chd_cfg_commit
  import chd_pkg::*;
#(
    parameter int Width = 1,
    parameter bit OutDomain = 1'b0
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  ctl_dp_reset,
    input  commit_t               ctl_dp_commit,
    input  logic      [Width-1:0] cfg_next,
    input  logic                  beat_valid,
    input  beat_tag_t             beat_tag,
    output logic      [Width-1:0] cfg_active
);

  logic loaded_q;
  logic pending_q;
  beat_number_t pending_beat_q;
  beat_number_t beat_number;
  logic tag_hit;
  logic load;

  assign beat_number = OutDomain ? beat_tag.out_beat : beat_tag.in_beat;
  assign tag_hit = beat_valid && pending_q && (beat_number == pending_beat_q);

  // Load on reset, commit, tag
  assign load = !loaded_q || ctl_dp_reset || tag_hit
      || (ctl_dp_commit.request && ctl_dp_commit.immediate);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
      pending_q <= 1'b0;
      pending_beat_q <= '0;
    end else begin
      loaded_q <= 1'b1;

      // A request in the cycle of a tag hit arms the next commit
      if (ctl_dp_reset) begin
        pending_q <= 1'b0;
      end else if (ctl_dp_commit.request) begin
        pending_q <= !ctl_dp_commit.immediate;
        pending_beat_q <= OutDomain ? ctl_dp_commit.out_beat : ctl_dp_commit.in_beat;
      end else if (tag_hit) begin
        pending_q <= 1'b0;
      end
    end
  end

  // Active copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_active <= '0;
    end else if (load) begin
      cfg_active <= cfg_next;
    end
  end

endmodule
