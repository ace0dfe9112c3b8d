// Parallel NCO and polar derotation

module chd_foe_nco
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  flush,
    input  logic                                  clear,
    input  freq_t                                 freq,
    input  logic                                  polar_valid,
    input  polar_t [Pols-1:0][SymbolsPerBeat-1:0] polar,
    output logic                                  out_valid,
    output polar_t [Pols-1:0][SymbolsPerBeat-1:0] out_polar
);

  localparam int P = SymbolsPerBeat;
  localparam int RoundBits = FreqWidth - PhaseWidth;

  typedef logic [FreqWidth-1:0] nco_phase_t;

  // Register n * freq in two parts, n = 8 * high + low, so that each product and the
  // phase sum below add at most three terms
  localparam int LowCount = 8;
  localparam int HighCount = P / LowCount;

  nco_phase_t [LowCount-1:0] offset_low_q;
  freq_t applied_q;

  // The low part carries the rounding half of the phase LSB
  for (genvar low = 0; low < LowCount; low++) begin : g_offset_low
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        offset_low_q[low] <= nco_phase_t'(1 << (RoundBits - 1));
      end else if (clear) begin
        offset_low_q[low] <= nco_phase_t'(1 << (RoundBits - 1));
      end else begin
        offset_low_q[low] <= nco_phase_t'(freq * low) + nco_phase_t'(1 << (RoundBits - 1));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_q <= '0;
    end else if (clear) begin
      applied_q <= '0;
    end else begin
      applied_q <= freq;
    end
  end

  // Form the symbol phases in groups, each with its own beat phase and high offset
  phase_t [P-1:0] rotation_q;
  polar_t [Pols-1:0][P-1:0] polar_q;
  logic polar_valid_q;

  for (genvar high = 0; high < HighCount; high++) begin : g_group
    chd_foe_phase #(
        .SymbolsPerBeat(P),
        .Group         (high),
        .Count         (LowCount)
    ) u_phase (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear      (clear),
        .freq       (freq),
        .applied    (applied_q),
        .polar_valid(polar_valid),
        .offset_low (offset_low_q),
        .rotation   (rotation_q[LowCount*high+:LowCount])
    );
  end

  always_ff @(posedge clk) begin
    if (polar_valid) begin
      polar_q <= polar;
    end
  end

  // Derotate the symbols
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      polar_valid_q <= 1'b0;
      out_valid <= 1'b0;
    end else if (flush) begin
      polar_valid_q <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      polar_valid_q <= polar_valid;
      out_valid <= polar_valid_q;
    end
  end

  for (genvar pol = 0; pol < Pols; pol++) begin : g_pol
    for (genvar n = 0; n < P; n++) begin : g_symbol
      always_ff @(posedge clk) begin
        if (polar_valid_q) begin
          out_polar[pol][n].mag   <= polar_q[pol][n].mag;
          out_polar[pol][n].phase <= polar_q[pol][n].phase - rotation_q[n];
        end
      end
    end
  end

endmodule
