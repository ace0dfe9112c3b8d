// Demapper checker

module chd_llr_chk
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    parameter int Latency = 5
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic                                                    ctl_dp_reset,
    input llr_ctrl_t                                               ctl_llr_ctrl,
    input logic                                                    fsync_llr_valid,
    input symbol_t   [          Pols-1:0][SymbolsPerBeat-1:0]      fsync_llr_symbol,
    input logic                                                    llr_fec_valid,
    input llr_t      [SymbolsPerBeat-1:0][          Pols-1:0][3:0] llr_fec_llr,
    input logic      [SymbolsPerBeat-1:0]                          llr_fec_mask,
    input mode_t                                                   llr_fec_mode,
    input llr_ring_t                                               llr_mimo_ring
);

  localparam int P = SymbolsPerBeat;

  int failures = 0;
  localparam logic signed [EqWidth:0] TwoUnits = (EqWidth + 1)'(2 * QamUnit);

  symbol_t [Latency:1][Pols-1:0][P-1:0] symbol_q;

  // Delay the input symbols
  always_ff @(posedge clk) begin
    symbol_q <= {symbol_q[Latency-1:1], fsync_llr_symbol};
  end

  // Check valid gating
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_fec_valid |-> ctl_llr_ctrl.frame_locked && !ctl_dp_reset)
  else begin
    failures++;
    $error("llr: output valid without frame lock");
  end

  // Check the ring estimate's valid bit and range
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_dp_reset || !ctl_llr_ctrl.frame_locked || ctl_llr_ctrl.ring_clear
      |=> !llr_mimo_ring.valid)
  else begin
    failures++;
    $error("llr: ring estimate valid after a clear");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      llr_mimo_ring.valid |-> llr_mimo_ring.offset >= RingOffsetWidth'(18 * RingVarianceMin)
      && llr_mimo_ring.offset <= RingOffsetWidth'(18 * RingVarianceMax)
      && llr_mimo_ring.offset % 18 == 0)
  else begin
    failures++;
    $error("llr: ring offset %0d outside the clamped range", llr_mimo_ring.offset);
  end

  // Check LLR signs
  for (genvar index = 0; index < P; index++) begin : g_symbol
    for (genvar pol = 0; pol < Pols; pol++) begin : g_pol
      logic signed [EqWidth-1:0] in_phase;
      logic signed [EqWidth-1:0] quadrature;
      logic [3:0] bit_one;
      logic [3:0] exempt;

      assign in_phase = symbol_q[Latency][pol][index].re;
      assign quadrature = symbol_q[Latency][pol][index].im;
      assign bit_one[0] = in_phase < 0;
      assign bit_one[1] = quadrature < 0;
      assign bit_one[2] = ((EqWidth + 1)'(in_phase) < TwoUnits) && ((EqWidth + 1)'(in_phase) > -TwoUnits);
      assign bit_one[3] = ((EqWidth + 1)'(quadrature) < TwoUnits) && ((EqWidth + 1)'(quadrature) > -TwoUnits);
      assign exempt[1:0] = {2{!llr_fec_mask[index]}};
      assign exempt[3:2] = {2{!llr_fec_mask[index] || llr_fec_mode != Mode16qam}};

      for (genvar position = 0; position < 4; position++) begin : g_position
        assert property (@(posedge clk) disable iff (!rst_n)
            llr_fec_valid && !exempt[position]
            |-> llr_fec_llr[index][pol][position] != 0
            && (llr_fec_llr[index][pol][position] < 0) == bit_one[position])
        else begin
          failures++;
          $error("llr: sign of symbol %0d pol %0d position %0d differs from the hard decision",
                 index, pol, position);
        end

        assert property (@(posedge clk) disable iff (!rst_n)
            llr_fec_valid && exempt[position] |-> llr_fec_llr[index][pol][position] == 0)
        else begin
          failures++;
          $error("llr: exempt position %0d of symbol %0d not zero", position, index);
        end

        assert property (@(posedge clk) disable iff (!rst_n)
            llr_fec_valid |-> llr_fec_llr[index][pol][position] >= -31)
        else begin
          failures++;
          $error("llr: saturation is not symmetric");
        end
      end
    end
  end

endmodule

bind chd_llr chd_llr_chk #(
    .SymbolsPerBeat(SymbolsPerBeat),
    .Latency       (Latency)
) u_llr_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctl_dp_reset    (ctl_dp_reset),
    .ctl_llr_ctrl    (ctl_llr_ctrl),
    .fsync_llr_valid (fsync_llr_valid),
    .fsync_llr_symbol(fsync_llr_symbol),
    .llr_fec_valid   (llr_fec_valid),
    .llr_fec_llr     (llr_fec_llr),
    .llr_fec_mask    (llr_fec_mask),
    .llr_fec_mode    (llr_fec_mode),
    .llr_mimo_ring   (llr_mimo_ring)
);
