// Gearbox properties for simulation

module tr_gearbox_props
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16,
    localparam int Samples = 2 * SymbolsPerBeat,
    localparam int Residue = 2 * Samples,
    localparam int WidthFill = $clog2(3 * Samples + 2)
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 clear,
    input logic                                 block_valid,
    input sample_t      [Pols-1:0][  Samples:0] block_sample,
    input slip_t                                block_window,
    input logic                                 valid_s1,
    input logic         [          3:0]         option_s1,
    input logic         [WidthFill-1:0]         fill_q,
    input logic                                 fire,
    input logic                                 drop,
    input logic                                 beat_valid,
    input sample_t      [Pols-1:0][Samples-1:0] beat_sample
);

  // Count stream positions
  int length_in;
  longint taken;
  longint sent;
  longint dropped;
  longint pending;

  // Decode the block length
  int length_s1;

  assign length_s1 = option_s1[3] ? Samples + 1 : option_s1[1] ? Samples - 1 : Samples;

  always_comb begin
    case (block_window)
      SlipAdvance: length_in = Samples + 1;
      SlipRetard: length_in = Samples - 1;
      default: length_in = Samples;
    endcase
    pending = longint'(fill_q) + (valid_s1 ? longint'(length_s1) : 0);
  end

  // Queue polarization 0 samples
  sample_t stream[$];
  sample_t [Samples-1:0] expected_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || clear) begin
      taken <= 0;
      sent <= 0;
      dropped <= 0;
      stream.delete();
    end else begin
      if (fire) begin
        for (int index = 0; index < Samples; index++) begin
          expected_beat[index] <= stream.size() > 0 ? stream.pop_front() : 'x;
        end
        sent <= sent + Samples;
      end
      if (drop) begin
        for (int index = 0; index < Samples; index++) begin
          if (stream.size() > 0) void'(stream.pop_front());
        end
        dropped <= dropped + Samples;
      end
      if (block_valid) begin
        for (int index = 0; index < length_in; index++) stream.push_back(block_sample[PolX][index]);
        taken <= taken + length_in;
      end
    end
  end

  // Check the properties
  conservation :
  assert property (@(posedge clk) disable iff (!rst_n || clear) taken == sent + dropped + pending);

  fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fill_q <= WidthFill'(Residue));

  drop_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   drop |-> pending > Residue + Samples);

  beat_when_available :
  assert property (@(posedge clk) disable iff (!rst_n || clear) fire == (pending >= Samples));

  order_kept :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   beat_valid |-> beat_sample[PolX] == expected_beat);

endmodule

bind chd_tr_gearbox tr_gearbox_props #(
    .SymbolsPerBeat(SymbolsPerBeat)
) u_tr_gearbox_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .block_valid (block_valid),
    .block_sample(block_sample),
    .block_window(block_window),
    .valid_s1    (valid_s1),
    .option_s1   (option_s1),
    .fill_q      (fill_q),
    .fire        (fire),
    .drop        (drop),
    .beat_valid  (beat_valid),
    .beat_sample (beat_sample)
);
