// Swap, deskew and barrel shift

module chd_fsync_align
  import chd_pkg::*;
  import chd_frame_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    localparam int DelayWidth = $clog2(SymbolsPerBeat + 17),
    localparam int Delays = SymbolsPerBeat + 17
) (
    input  logic                                           clk,
    input  logic                                           step,
    input  logic                                           clear,
    input  logic                                           slot_start,
    input  symbol_t   [      Pols-1:0][SymbolsPerBeat-1:0] symbol_s1,
    input  logic      [      Pols-1:0][SymbolsPerBeat-1:0] marginal_s1,
    input  beat_tag_t                                      tag_s1,
    input  logic                                           swapped,
    input  logic      [DelayWidth-1:0]                     delay_x,
    input  logic      [    Delays-1:0]                     select_x,
    input  logic      [    Delays-1:0]                     select_y,
    output beat_tag_t                                      tag_next,
    output symbol_t   [      Pols-1:0][SymbolsPerBeat-1:0] symbol_a0,
    output logic      [      Pols-1:0][SymbolsPerBeat-1:0] marginal_a0,
    output logic      [      Pols-1:0][SymbolsPerBeat-1:0] late_a0,
    output beat_tag_t                                      tag_a0
);

  localparam int P = SymbolsPerBeat;
  localparam int PilotReach = SubBlockSymbols - 1;

  symbol_t [Pols-1:0][P-1:0] previous_q;
  symbol_t [Pols-1:0][P-1:0] older_q;
  beat_tag_t previous_tag_q;
  beat_tag_t older_tag_q;
  symbol_t [Pols-1:0][3*P-1:0] history;
  logic [Pols-1:0][P-1:0] previous_marginal_q;
  logic [Pols-1:0][P-1:0] older_marginal_q;
  logic [Pols-1:0][3*P-1:0] marginal_history;
  symbol_t [Pols-1:0][P-1:0] symbol_pick;
  logic [Pols-1:0][P-1:0] marginal_pick;
  logic [Pols-1:0][P-1:0] late_next;

  // Keep the two previous beats
  always_ff @(posedge clk) begin
    if (step) begin
      previous_q <= symbol_s1;
      older_q <= previous_q;
      previous_marginal_q <= marginal_s1;
      older_marginal_q <= previous_marginal_q;
      previous_tag_q <= tag_s1;
      older_tag_q <= previous_tag_q;
    end
  end

  always_comb begin
    for (int pol = 0; pol < Pols; pol++) begin
      history[pol] = {symbol_s1[pol], previous_q[pol], older_q[pol]};
      marginal_history[pol] = {marginal_s1[pol], previous_marginal_q[pol], older_marginal_q[pol]};
    end
  end

  // Pick the first tag
  always_comb begin
    if (delay_x == '0) begin
      tag_next = tag_s1;
    end else if (delay_x <= DelayWidth'(P)) begin
      tag_next = previous_tag_q;
    end else begin
      tag_next = older_tag_q;
    end
  end

  // Select each output symbol from its delayed position. The delay arrives
  // decoded one-hot, so the wide multiplexer is one AND-OR level.
  always_comb begin
    for (int pol = 0; pol < Pols; pol++) begin
      for (int index = 0; index < P; index++) begin
        symbol_pick[pol][index]   = '0;
        marginal_pick[pol][index] = 1'b0;
        for (int delay = 0; delay < Delays; delay++) begin
          if (pol == PolX ? select_x[delay] : select_y[delay]) begin
            symbol_pick[pol][index] = symbol_pick[pol][index]
                | history[pol^int'(swapped)][2*P+index-delay];
            marginal_pick[pol][index] = marginal_pick[pol][index]
                | marginal_history[pol^int'(swapped)][2*P+index-delay];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      symbol_a0 <= symbol_pick;
      marginal_a0 <= marginal_pick;
      tag_a0 <= tag_next;
    end
  end

  // Mark symbols after a flag. A flag on a pilot or up to PilotReach symbols
  // before it marks from the symbol after the pilot, because the sub-block that
  // carries it can start before the pilot.
  always_comb begin
    for (int pol = 0; pol < Pols; pol++) begin
      logic [P-1:0] marginal;
      logic [PilotReach+P-1:0] history_flags;
      logic seen;
      logic pending;
      marginal = step ? marginal_pick[pol] : marginal_a0[pol];
      history_flags = {marginal, clear ? PilotReach'(0) : marginal_a0[pol][P-1-:PilotReach]};
      seen = !clear && late_a0[pol][P-1];
      pending = 1'b0;
      for (int index = 0; index < P; index++) begin
        if (index % SlotSymbols == 0 && slot_start) begin
          pending = |history_flags[index+:PilotReach+1];
          seen = 1'b0;
        end else begin
          seen = seen || marginal[index] || pending;
          pending = 1'b0;
        end
        late_next[pol][index] = seen;
      end
    end
  end

  // Mark in this stage, so that the marks leave as a register. A clear marks
  // the held beat again from a cleared state, as the next step reads its last
  // mark.
  always_ff @(posedge clk) begin
    if (step || clear) begin
      late_a0 <= late_next;
    end
  end

endmodule
