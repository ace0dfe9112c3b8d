// Symbol phases of one NCO group

module chd_foe_phase
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16,
    parameter int Group = 0,
    parameter int Count = 8
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,
    input  freq_t                             freq,
    input  freq_t                             applied,
    input  logic                              polar_valid,
    input  logic   [Count-1:0][FreqWidth-1:0] offset_low,
    output phase_t [Count-1:0]                rotation
);

  localparam int BeatShift = $clog2(SymbolsPerBeat);
  localparam int RoundBits = FreqWidth - PhaseWidth;

  typedef logic [FreqWidth-1:0] nco_phase_t;

  // Hold the group offset
  nco_phase_t offset_high_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_high_q <= '0;
    end else if (clear) begin
      offset_high_q <= '0;
    end else begin
      offset_high_q <= nco_phase_t'(freq * (Count * Group));
    end
  end

  // Advance the group's own copy of the beat phase
  nco_phase_t start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '0;
    end else if (clear) begin
      start_q <= '0;
    end else if (polar_valid) begin
      start_q <= start_q + (nco_phase_t'(applied) << BeatShift);
    end
  end

  // Form the symbol phases
  for (genvar n = 0; n < Count; n++) begin : g_symbol
    always_ff @(posedge clk) begin
      if (polar_valid) begin
        rotation[n] <= PhaseWidth'((start_q + offset_high_q + offset_low[n]) >> RoundBits);
      end
    end
  end

endmodule
