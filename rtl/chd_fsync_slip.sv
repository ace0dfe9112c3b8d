// Pilot offset decisions

module chd_fsync_slip
  import chd_pkg::*;
  import chd_frame_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    parameter bit Pol = 1'b0,
    localparam int BeatWidth = $clog2(SuperframeSymbols / SymbolsPerBeat),
    localparam int TableSlots = 8
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,
    input  logic                              step,
    input  symbol_t [SymbolsPerBeat-1:0]      symbol_a0,
    input  logic    [SymbolsPerBeat-1:0]      late_a0,
    input  logic    [SymbolsPerBeat-1:0]      flag_a0,
    input  logic    [     BeatWidth-1:0]      beat_a0,
    input  logic                              tracked_a0,
    input  logic    [               1:0]      initial_offset,
    output logic    [    TableSlots-1:0][1:0] offset_table,
    output logic    [               1:0]      offset,
    output logic    [               2:0]      slip_add
);

  localparam int SlotLanes = (SymbolsPerBeat > SlotSymbols) ? SymbolsPerBeat / SlotSymbols : 1;
  localparam int SoftWidth = EqWidth + 1;
  localparam int PathWidth = 16;

  logic valid_v1;
  logic first_v1;
  logic [SlotLanes-1:0] flagged_v1;
  logic [SlotLanes-1:0][SoftWidth-1:0] u_v1;
  logic [SlotLanes-1:0][SoftWidth-1:0] v_v1;

  logic valid_b;
  logic first_b;
  logic [3:0][3:0][PathWidth-1:0] branch_b;
  logic [3:0][3:0][1:0] middle_b;

  chd_fsync_slot #(
      .SymbolsPerBeat(SymbolsPerBeat),
      .Pol           (Pol)
  ) u_slot (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .step      (step),
      .symbol_a0 (symbol_a0),
      .late_a0   (late_a0),
      .flag_a0   (flag_a0),
      .beat_a0   (beat_a0),
      .tracked_a0(tracked_a0),
      .valid_v1  (valid_v1),
      .first_v1  (first_v1),
      .flagged_v1(flagged_v1),
      .u_v1      (u_v1),
      .v_v1      (v_v1)
  );

  chd_fsync_branch #(
      .SymbolsPerBeat(SymbolsPerBeat)
  ) u_branch (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .step      (step),
      .valid_v1  (valid_v1),
      .first_v1  (first_v1),
      .flagged_v1(flagged_v1),
      .u_v1      (u_v1),
      .v_v1      (v_v1),
      .valid_b   (valid_b),
      .first_b   (first_b),
      .branch_b  (branch_b),
      .middle_b  (middle_b)
  );

  chd_fsync_trellis #(
      .SymbolsPerBeat(SymbolsPerBeat)
  ) u_trellis (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .step          (step),
      .valid_b       (valid_b),
      .first_b       (first_b),
      .branch_b      (branch_b),
      .middle_b      (middle_b),
      .initial_offset(initial_offset),
      .offset_table  (offset_table),
      .offset        (offset),
      .slip_add      (slip_add)
  );

endmodule
