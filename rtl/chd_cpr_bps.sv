// Two-stage blind phase search

module chd_cpr_bps
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16,
    localparam int Blocks = SymbolsPerBeat / 8
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              flush,
    input  polar_t [SymbolsPerBeat-1:0]       in_polar,
    input  logic                              quarter_valid,
    input  polar_t [SymbolsPerBeat-1:0]       held_polar,
    input  polar_t [              11:0]       new_head,
    output logic   [        Blocks-1:0][13:0] estimate
);

  localparam int P = SymbolsPerBeat;
  localparam int WindowSymbols = 32;
  localparam int Context = 12;
  localparam int Extended = P + 2 * Context;
  localparam int InputDelay = 7;
  localparam int ExtendedDelay = 6;
  localparam int PolarBits = $bits(polar_t);

  // Align symbols with phasors
  polar_t [P-1:0] scored_polar;

  chd_cpr_delay #(
      .Width(P * PolarBits),
      .Depth(InputDelay)
  ) u_input_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .in_data (in_polar),
      .out_data(scored_polar)
  );

  // Search the coarse test phases
  logic [Blocks-1:0][3:0] coarse_index;

  chd_cpr_bps_coarse #(
      .SymbolsPerBeat(P)
  ) u_coarse (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .scored_polar (scored_polar),
      .quarter_valid(quarter_valid),
      .coarse_index (coarse_index)
  );

  // Keep symbols around held beat
  polar_t [Context-1:0] tail_q;
  polar_t [Extended-1:0] extended_q;
  polar_t [Extended-1:0] fine_polar;
  logic held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      tail_q <= '0;
    end else if (flush) begin
      held_q <= 1'b0;
      tail_q <= '0;
    end else if (quarter_valid) begin
      held_q <= 1'b1;
      tail_q <= held_q ? held_polar[P-1-:Context] : '0;
    end
  end

  always_ff @(posedge clk) begin
    extended_q <= {new_head, held_polar, tail_q};
  end

  chd_cpr_delay #(
      .Width(Extended * PolarBits),
      .Depth(ExtendedDelay)
  ) u_extended_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .in_data (extended_q),
      .out_data(fine_polar)
  );

  // Search the fine test phases per sub-block
  for (genvar b = 0; b < Blocks; b++) begin : g_fine
    chd_cpr_bps_fine u_fine (
        .clk         (clk),
        .rst_n       (rst_n),
        .window_polar(fine_polar[8*b+:WindowSymbols]),
        .coarse_index(coarse_index[b]),
        .estimate    (estimate[b])
    );
  end

endmodule
