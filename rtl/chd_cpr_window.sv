// Phasor window sums

module chd_cpr_window #(
    parameter int SymbolsPerBeat = 16,
    parameter int QuarterWidth = 12,
    parameter int WindowWidth = 15
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          flush,
    input  logic                                          quarter_valid,
    input  logic [SymbolsPerBeat/4-1:0][QuarterWidth-1:0] quarter_x,
    input  logic [SymbolsPerBeat/4-1:0][QuarterWidth-1:0] quarter_y,
    output logic                                          release_beat,
    output logic                                          window_valid,
    output logic [SymbolsPerBeat/8-1:0][ WindowWidth-1:0] window_x,
    output logic [SymbolsPerBeat/8-1:0][ WindowWidth-1:0] window_y
);

  localparam int Quarters = SymbolsPerBeat / 4;
  localparam int Blocks = SymbolsPerBeat / 8;
  localparam int Context = 3;
  localparam int Extended = Quarters + 2 * Context;
  localparam int Pairs = Extended / 2;
  localparam int Quads = Pairs - 1;

  typedef logic signed [WindowWidth-1:0] sum_t;

  // Hold beat and previous tail
  logic held_q;
  sum_t [Quarters-1:0] hold_x_q;
  sum_t [Quarters-1:0] hold_y_q;
  sum_t [Context-1:0] tail_x_q;
  sum_t [Context-1:0] tail_y_q;

  assign release_beat = quarter_valid && held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q   <= 1'b0;
      tail_x_q <= '0;
      tail_y_q <= '0;
    end else if (flush) begin
      held_q   <= 1'b0;
      tail_x_q <= '0;
      tail_y_q <= '0;
    end else if (quarter_valid) begin
      held_q <= 1'b1;
      for (int i = 0; i < Context; i++) begin
        tail_x_q[i] <= held_q ? hold_x_q[Quarters-Context+i] : '0;
        tail_y_q[i] <= held_q ? hold_y_q[Quarters-Context+i] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (quarter_valid) begin
      for (int i = 0; i < Quarters; i++) begin
        hold_x_q[i] <= sum_t'($signed(quarter_x[i]));
        hold_y_q[i] <= sum_t'($signed(quarter_y[i]));
      end
    end
  end

  // Extend the held beat
  sum_t [Extended-1:0] extended_x;
  sum_t [Extended-1:0] extended_y;

  for (genvar i = 0; i < Context; i++) begin : g_context
    assign extended_x[i] = tail_x_q[i];
    assign extended_y[i] = tail_y_q[i];
    assign extended_x[Context+Quarters+i] = sum_t'($signed(quarter_x[i]));
    assign extended_y[Context+Quarters+i] = sum_t'($signed(quarter_y[i]));
  end

  for (genvar i = 0; i < Quarters; i++) begin : g_held
    assign extended_x[Context+i] = hold_x_q[i];
    assign extended_y[Context+i] = hold_y_q[i];
  end

  // Sum pairs, quads and windows
  sum_t [Pairs-1:0] pair_x_q;
  sum_t [Pairs-1:0] pair_y_q;
  sum_t [Quads-1:0] quad_x_q;
  sum_t [Quads-1:0] quad_y_q;
  logic [2:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (flush) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], release_beat};
    end
  end

  always_ff @(posedge clk) begin
    for (int m = 0; m < Pairs; m++) begin
      pair_x_q[m] <= extended_x[2*m] + extended_x[2*m+1];
      pair_y_q[m] <= extended_y[2*m] + extended_y[2*m+1];
    end
    for (int m = 0; m < Quads; m++) begin
      quad_x_q[m] <= pair_x_q[m] + pair_x_q[m+1];
      quad_y_q[m] <= pair_y_q[m] + pair_y_q[m+1];
    end
    for (int b = 0; b < Blocks; b++) begin
      window_x[b] <= quad_x_q[b] + quad_x_q[b+2];
      window_y[b] <= quad_y_q[b] + quad_y_q[b+2];
    end
  end

  assign window_valid = valid_q[2];

endmodule
