// chd_fft invariant checker

module chd_fft_chk #(
    parameter int Points   = 64,
    parameter int TagWidth = 1,
    parameter int Latency  = 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic in_valid,
    input logic [TagWidth-1:0] in_tag,
    input logic out_valid,
    input logic [TagWidth-1:0] out_tag,
    input logic sat_clear,
    input logic [$clog2(Points)-1:0] sat_flag
);

  logic [Latency-1:0] expect_valid_q;
  logic [TagWidth-1:0] expect_tag_q[Latency];

  // Track beats for Latency cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_q <= '0;
    end else if (clear) begin
      expect_valid_q <= '0;
    end else begin
      expect_valid_q <= {expect_valid_q[Latency-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    expect_tag_q[0] <= in_tag;
    for (int slot = 1; slot < Latency; slot++) begin
      expect_tag_q[slot] <= expect_tag_q[slot-1];
    end
  end

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({out_valid, sat_flag}))
  else $error("chd_fft_chk: out_valid or sat_flag unknown");

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == expect_valid_q[Latency-1])
  else $error("chd_fft_chk: out_valid does not follow in_valid by %0d cycles", Latency);

  a_tag_travels :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid |-> out_tag == expect_tag_q[Latency-1])
  else $error("chd_fft_chk: out_tag differs from the tag of its input beat");

  a_clear_drops :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> !out_valid [* Latency])
  else $error("chd_fft_chk: a beat in flight survived clear");

  a_flags_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) !sat_clear |=> (sat_flag & $past(
      sat_flag
  )) == $past(
      sat_flag
  ))
  else $error("chd_fft_chk: a saturation flag fell without sat_clear");

endmodule

bind chd_fft chd_fft_chk #(
    .Points  (Points),
    .TagWidth(TagWidth),
    .Latency (Latency)
) u_chd_fft_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .in_valid(in_valid),
    .in_tag(in_tag),
    .out_valid(out_valid),
    .out_tag(out_tag),
    .sat_clear(sat_clear),
    .sat_flag(sat_flag)
);
