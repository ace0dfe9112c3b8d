// Chain symbol count checker

module chd_chain_chk
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16,
    parameter int FlightBeats = 128,
    parameter int DrainCycles = 256,
    localparam int Samples = 2 * SymbolsPerBeat,
    localparam int WidthFill = $clog2(3 * Samples + 2)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  ctl_dp_reset,
    input logic                  adc_valid,
    input logic                  cdc_tr_valid,
    input slip_t                 cdc_tr_window,
    input logic                  tr_mimo_valid,
    input logic                  block_valid_s1,
    input logic  [          3:0] block_option_s1,
    input logic  [WidthFill-1:0] fill,
    input logic                  fire,
    input logic                  drop
);

  // Copy the reset to a net
  logic in_reset;

  assign in_reset = !rst_n;

  // Count beats, slips and symbols
  longint beats_taken;
  longint blocks;
  longint net_slips;
  longint beats_out;
  longint beats_dropped;
  logic fire_q;
  int quiet_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_taken <= 0;
      blocks <= 0;
      net_slips <= 0;
      beats_out <= 0;
      beats_dropped <= 0;
      fire_q <= 1'b0;
      quiet_cycles <= 0;
    end else if (ctl_dp_reset) begin
      beats_taken <= 0;
      blocks <= 0;
      net_slips <= 0;
      beats_out <= 0;
      beats_dropped <= 0;
      fire_q <= 1'b0;
      quiet_cycles <= 0;
    end else begin
      beats_taken <= beats_taken + longint'(adc_valid);
      blocks <= blocks + longint'(cdc_tr_valid);
      if (cdc_tr_valid && cdc_tr_window == SlipAdvance) net_slips <= net_slips + 1;
      if (cdc_tr_valid && cdc_tr_window == SlipRetard) net_slips <= net_slips - 1;
      beats_out <= beats_out + longint'(tr_mimo_valid);
      beats_dropped <= beats_dropped + longint'(drop);
      fire_q <= fire;
      quiet_cycles <= adc_valid ? 0 : (quiet_cycles < DrainCycles ? quiet_cycles + 1 : quiet_cycles);
    end
  end

  // Split samples in flight
  longint samples_in_flight;
  longint samples_held;
  int block_length_s1;

  always_comb begin
    case (block_option_s1)
      4'b0010: block_length_s1 = Samples - 1;
      4'b0100: block_length_s1 = Samples;
      4'b1000: block_length_s1 = Samples + 1;
      default: block_length_s1 = 0;
    endcase
    samples_in_flight = longint'(Samples) * (beats_taken - blocks);
    samples_held = longint'(fill) + (block_valid_s1 ? longint'(block_length_s1) : 0) +
        (fire_q ? longint'(Samples) : 0);
  end

  // Check one block per beat
  a_block_per_beat :
  assert property (@(posedge clk) disable iff (in_reset || ctl_dp_reset)
                   blocks <= beats_taken && beats_taken - blocks <= FlightBeats)
  else $error("chain: %0d ADC beats taken against %0d blocks", beats_taken, blocks);

  a_drained :
  assert property (@(posedge clk) disable iff (in_reset || ctl_dp_reset)
                   quiet_cycles == DrainCycles |-> blocks == beats_taken)
  else
    $error(
        "chain: %0d ADC beats taken but %0d blocks after the input stopped", beats_taken, blocks
    );

  // Check symbol conservation
  a_symbols_conserved :
  assert property (@(posedge clk) disable iff (in_reset || ctl_dp_reset)
                   longint'(Samples) * beats_taken + net_slips ==
                   2 * longint'(SymbolsPerBeat) * (beats_out + beats_dropped) + samples_held +
                   samples_in_flight)
  else
    $error(
        "chain: %0d samples taken with %0d net slips, %0d symbols out, %0d dropped, %0d held, %0d in flight",
        longint'(Samples) * beats_taken,
        net_slips,
        longint'(SymbolsPerBeat) * beats_out,
        longint'(SymbolsPerBeat) * beats_dropped,
        samples_held,
        samples_in_flight
    );

endmodule

bind chd_tr chd_chain_chk #(
    .SymbolsPerBeat(SymbolsPerBeat)
) u_chd_chain_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctl_dp_reset   (ctl_dp_reset),
    .adc_valid      (chd_top.adc_valid),
    .cdc_tr_valid   (cdc_tr_valid),
    .cdc_tr_window  (cdc_tr_window),
    .tr_mimo_valid  (tr_mimo_valid),
    .block_valid_s1 (u_gearbox.valid_s1),
    .block_option_s1(u_gearbox.option_s1),
    .fill           (u_gearbox.fill_q),
    .fire           (u_gearbox.fire),
    .drop           (u_gearbox.drop)
);
