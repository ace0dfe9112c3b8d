// Offset correction and decoding

module chd_fsync_output
  import chd_pkg::*;
  import chd_frame_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    localparam int BeatWidth = $clog2(SuperframeSymbols / SymbolsPerBeat),
    localparam int RingSlots = 8,
    localparam int PilotsPerBeat = (SymbolsPerBeat > SlotSymbols) ? SymbolsPerBeat / SlotSymbols : 1,
    localparam int PilotCountWidth = $clog2(2 * PilotsPerBeat + 1)
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     clear,
    input  logic                                                     step,
    input  symbol_t   [           Pols-1:0][SymbolsPerBeat-1:0]      symbol_dl,
    input  logic      [           Pols-1:0][SymbolsPerBeat-1:0]      late_dl,
    input  logic      [      BeatWidth-1:0]                          beat_dl,
    input  logic                                                     tracked_dl,
    input  beat_tag_t                                                tag_dl,
    input  mode_t                                                    mode_dl,
    input  logic                                                     diff_decode_dl,
    input  logic      [           Pols-1:0][     RingSlots-1:0][1:0] offset_table,
    output symbol_t   [           Pols-1:0][SymbolsPerBeat-1:0]      symbol_o2,
    output logic      [ SymbolsPerBeat-1:0]                          mask_o2,
    output logic      [ SymbolsPerBeat-1:0]                          known_o2,
    output logic      [           Pols-1:0][SymbolsPerBeat-1:0][1:0] reference_o2,
    output logic                                                     sf_start_o2,
    output beat_tag_t                                                tag_o2,
    output logic      [PilotCountWidth-1:0]                          pilots_o2,
    output logic      [PilotCountWidth-1:0]                          errors_o2
);

  localparam int P = SymbolsPerBeat;
  localparam int IndexWidth = $clog2(P);
  localparam int SymbolWidth = $clog2(SlotSymbols);
  localparam int SlotWidth = $clog2(SlotCount);
  localparam int RingWidth = $clog2(RingSlots);

  symbol_t [Pols-1:0][P-1:0] symbol_o1;
  logic [P-1:0] mask_o1;
  logic [P-1:0] known_o1;
  logic [P-1:0] pilot_o1;
  logic [Pols-1:0][P-1:0][1:0] reference_o1;
  logic sf_start_o1;
  beat_tag_t tag_o1;
  logic decode_o1;
  logic [Pols-1:0][1:0][1:0] carry_quadrant_q;
  logic [1:0] carry_mask_q;
  logic [1:0] carry_pilot_q;

  function automatic logic signed [EqWidth-1:0] negate(input logic signed [EqWidth-1:0] value);
    logic signed [EqWidth-1:0] most_negative;
    most_negative = {1'b1, {(EqWidth - 1) {1'b0}}};
    return (value == most_negative) ? ~value : -value;
  endfunction

  // Turn back by quarter turns
  function automatic symbol_t turn_back(input symbol_t symbol, input logic [1:0] quarters);
    symbol_t result;
    case (quarters)
      2'd0: result = symbol;
      2'd1: begin
        result.re = symbol.im;
        result.im = negate(symbol.re);
      end
      2'd2: begin
        result.re = negate(symbol.re);
        result.im = negate(symbol.im);
      end
      default: begin
        result.re = negate(symbol.im);
        result.im = symbol.re;
      end
    endcase
    return result;
  endfunction

  function automatic logic [1:0] quadrant(input symbol_t symbol);
    return {symbol.im[EqWidth-1], symbol.re[EqWidth-1] ^ symbol.im[EqWidth-1]};
  endfunction

  // Correct offsets, mark known symbols
  always_ff @(posedge clk) begin
    if (step) begin
      for (int index = 0; index < P; index++) begin
        logic [SlotWidth-1:0] slot;
        logic [RingWidth-1:0] ring_slot;
        logic [SymbolWidth-1:0] symbol;
        logic training;
        logic pilot;
        {slot, symbol} = {beat_dl, IndexWidth'(index)};
        ring_slot = slot[RingWidth-1:0];
        training = slot == '0;
        pilot = (symbol == '0) && !training;
        for (int pol = 0; pol < Pols; pol++) begin
          logic [1:0] quarters;
          quarters = (tracked_dl && late_dl[pol][index]) ? offset_table[pol][ring_slot+1'b1]
              : offset_table[pol][ring_slot];
          symbol_o1[pol][index] <= turn_back(symbol_dl[pol][index], quarters);
          reference_o1[pol][index] <= '0;
          if (tracked_dl && training) begin
            reference_o1[pol][index] <= pol == PolX ? WordX[symbol] : WordY[symbol];
          end else if (tracked_dl && pilot) begin
            reference_o1[pol][index] <= pol == PolX ? SlotPilotsX[slot] : SlotPilotsY[slot];
          end
        end
        mask_o1[index]  <= tracked_dl && !training && !pilot;
        known_o1[index] <= tracked_dl && (training || pilot);
        pilot_o1[index] <= tracked_dl && pilot;
      end
      sf_start_o1 <= tracked_dl && beat_dl == '0;
      tag_o1 <= tag_dl;
      decode_o1 <= diff_decode_dl && mode_dl == ModeQpsk;
    end
  end

  // Decode and check pilots
  always_ff @(posedge clk) begin
    if (step) begin
      logic [PilotCountWidth-1:0] pilots;
      logic [PilotCountWidth-1:0] errors;
      pilots = '0;
      errors = '0;
      for (int pol = 0; pol < Pols; pol++) begin
        logic [P+1:0][1:0] quadrants;
        logic [P+1:0] data;
        logic [P+1:0] pilot;
        quadrants[1:0] = carry_quadrant_q[pol];
        data[1:0] = carry_mask_q;
        pilot[1:0] = carry_pilot_q;
        for (int index = 0; index < P; index++) begin
          quadrants[index+2] = quadrant(symbol_o1[pol][index]);
          data[index+2] = mask_o1[index];
          pilot[index+2] = pilot_o1[index];
        end
        for (int index = 0; index < P; index++) begin
          logic [1:0] previous;
          previous = 2'd0;
          if (data[index+1]) begin
            previous = quadrants[index+1];
          end else if (pilot[index+1] && data[index]) begin
            previous = quadrants[index];
          end
          symbol_o2[pol][index] <= (decode_o1 && mask_o1[index]) ? turn_back(
              symbol_o1[pol][index], previous
          ) : symbol_o1[pol][index];
          if (pilot_o1[index]) begin
            pilots = pilots + 1'b1;
            if (quadrants[index+2] != reference_o1[pol][index]) errors = errors + 1'b1;
          end
        end
      end
      pilots_o2 <= pilots;
      errors_o2 <= errors;
      mask_o2 <= mask_o1;
      known_o2 <= known_o1;
      reference_o2 <= reference_o1;
      sf_start_o2 <= sf_start_o1;
      tag_o2 <= tag_o1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_quadrant_q <= '0;
      carry_mask_q <= '0;
      carry_pilot_q <= '0;
    end else if (clear) begin
      carry_quadrant_q <= '0;
      carry_mask_q <= '0;
      carry_pilot_q <= '0;
    end else if (step) begin
      for (int pol = 0; pol < Pols; pol++) begin
        carry_quadrant_q[pol] <= {quadrant(symbol_o1[pol][P-1]), quadrant(symbol_o1[pol][P-2])};
      end
      carry_mask_q  <= mask_o1[P-1:P-2];
      carry_pilot_q <= pilot_o1[P-1:P-2];
    end
  end

endmodule
