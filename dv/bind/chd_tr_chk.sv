// chd_tr invariant checker

module chd_tr_chk
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16,
    localparam int Samples = 2 * SymbolsPerBeat,
    localparam int WidthFill = $clog2(3 * Samples + 2),
    localparam int Bins = 3 * SymbolsPerBeat / 8,
    localparam int TreeLevels = (Bins <= 3) ? 1 : (Bins <= 9) ? 2 : (Bins <= 27) ? 3 : 4,
    localparam int LoopLatency = 14 + TreeLevels
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ctl_dp_reset,
    input tr_ctrl_t                 ctl_tr_ctrl,
    input logic                     cdc_tr_valid,
    input logic                     cdc_tr_edge_valid,
    input slip_t                    cdc_tr_window,
    input logic                     tr_cdc_valid,
    input slip_t                    tr_cdc_slip,
    input logic                     tr_mimo_valid,
    input logic                     block_valid_s1,
    input logic     [          3:0] block_option_s1,
    input logic     [WidthFill-1:0] fill,
    input logic     [WidthFill-1:0] newest_count,
    input logic     [WidthFill-1:0] older_count,
    input logic                     fire,
    input logic                     drop
);

  // Count samples per polarization
  longint samples_in;
  longint samples_out;
  longint samples_dropped;
  longint samples_buffered;
  int window_length;
  int block_length_s1;

  always_comb begin
    case (cdc_tr_window)
      SlipAdvance: window_length = Samples + 1;
      SlipRetard: window_length = Samples - 1;
      default: window_length = Samples;
    endcase
    case (block_option_s1)
      4'b0010: block_length_s1 = Samples - 1;
      4'b0100: block_length_s1 = Samples;
      4'b1000: block_length_s1 = Samples + 1;
      default: block_length_s1 = 0;
    endcase
    samples_buffered = longint'(fill) + (block_valid_s1 ? longint'(block_length_s1) : 0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      samples_in <= 0;
      samples_out <= 0;
      samples_dropped <= 0;
    end else if (ctl_dp_reset) begin
      samples_in <= 0;
      samples_out <= 0;
      samples_dropped <= 0;
    end else begin
      if (cdc_tr_valid) samples_in <= samples_in + window_length;
      if (fire) samples_out <= samples_out + Samples;
      if (drop) samples_dropped <= samples_dropped + Samples;
    end
  end

  // Check sample conservation
  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_dp_reset)
                   samples_in == samples_out + samples_buffered + samples_dropped);

  a_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fill <= WidthFill'(2 * Samples));

  // Check gearbox option and split
  a_option_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(
      block_option_s1
  ) && (block_valid_s1 == !block_option_s1[0]));

  a_fill_split :
  assert property (@(posedge clk) disable iff (!rst_n)
                   newest_count <= fill && older_count == fill - newest_count);

  a_drop_only_on_output :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> fire);

  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ctl_dp_reset |=> !tr_mimo_valid && !tr_cdc_valid);

  // Track the outstanding slip
  logic slip_pending_q;
  logic [6:0] slip_blocks_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_pending_q <= 1'b0;
      slip_blocks_q  <= '0;
    end else if (ctl_dp_reset || ctl_tr_ctrl.loop_reset) begin
      slip_pending_q <= 1'b0;
      slip_blocks_q  <= '0;
    end else if (tr_cdc_valid && tr_cdc_slip != SlipNone) begin
      slip_pending_q <= 1'b1;
      slip_blocks_q  <= cdc_tr_valid ? 7'd1 : 7'd0;
    end else if (cdc_tr_valid && (cdc_tr_window != SlipNone || slip_blocks_q == 7'd63)) begin
      slip_pending_q <= 1'b0;
      slip_blocks_q  <= '0;
    end else if (slip_pending_q && cdc_tr_valid) begin
      slip_blocks_q <= slip_blocks_q + 7'd1;
    end
  end

  a_one_slip_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
                   slip_pending_q && tr_cdc_valid |-> tr_cdc_slip == SlipNone);

  // Check strobes follow band edges
  a_loop_latency :
  assert property (@(posedge clk) disable iff (!rst_n) tr_cdc_valid && !$past(
      ctl_tr_ctrl.loop_reset
  ) |-> $past(
      cdc_tr_edge_valid, LoopLatency
  ));

  a_strobe_slip_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tr_cdc_valid |-> tr_cdc_slip inside {SlipNone, SlipAdvance, SlipRetard});

endmodule

bind chd_tr chd_tr_chk #(
    .SymbolsPerBeat(SymbolsPerBeat)
) u_chd_tr_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctl_dp_reset     (ctl_dp_reset),
    .ctl_tr_ctrl      (ctl_tr_ctrl),
    .cdc_tr_valid     (cdc_tr_valid),
    .cdc_tr_edge_valid(cdc_tr_edge_valid),
    .cdc_tr_window    (cdc_tr_window),
    .tr_cdc_valid     (tr_cdc_valid),
    .tr_cdc_slip      (tr_cdc_slip),
    .tr_mimo_valid    (tr_mimo_valid),
    .block_valid_s1   (u_gearbox.valid_s1),
    .block_option_s1  (u_gearbox.option_s1),
    .fill             (u_gearbox.fill_q),
    .newest_count     (u_gearbox.newest_count_q),
    .older_count      (u_gearbox.older_count_q),
    .fire             (u_gearbox.fire),
    .drop             (u_gearbox.drop)
);
