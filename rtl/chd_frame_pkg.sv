// Framing sequences

package chd_frame_pkg;

  localparam int SequenceWords = 2;
  localparam int WordSymbols = 64;
  localparam int PilotSymbols = 127;
  localparam int SlotSymbols = 64;

  localparam logic [14:0] SeedWordX = 15'h4C1F;
  localparam logic [14:0] SeedWordY = 15'h1D2B;
  localparam logic [14:0] SeedPilotX = 15'h5A5A;
  localparam logic [14:0] SeedPilotY = 15'h2B2B;

  typedef logic [1:0] quadrant_t;
  typedef quadrant_t [WordSymbols-1:0] word_t;
  typedef quadrant_t [PilotSymbols-1:0] pilots_t;

  // Map bits to quadrant
  function automatic quadrant_t bits_to_quadrant(input logic b0, input logic b1);
    case ({
      b0, b1
    })
      2'b00:   return 2'd0;
      2'b10:   return 2'd1;
      2'b11:   return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  // Run the generator
  function automatic pilots_t lfsr_quadrants(input logic [14:0] seed, input int count);
    logic [14:0] state;
    logic [1:0] pair;
    pilots_t quadrants;
    state = seed;
    quadrants = '0;
    for (int symbol = 0; symbol < count; symbol++) begin
      for (int bit_index = 0; bit_index < 2; bit_index++) begin
        pair[bit_index] = state[14] ^ state[13];
        state = {state[13:0], pair[bit_index]};
      end
      quadrants[symbol] = bits_to_quadrant(pair[0], pair[1]);
    end
    return quadrants;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Take first 64 generator symbols
  function automatic word_t training_word(input logic pol);
    pilots_t full;
    full = lfsr_quadrants(pol ? SeedWordY : SeedWordX, WordSymbols);
    return full[WordSymbols-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic pilots_t pilot_sequence(input logic pol);
    return lfsr_quadrants(pol ? SeedPilotY : SeedPilotX, PilotSymbols);
  endfunction

  localparam int SlotCount = PilotSymbols + 1;

  typedef quadrant_t [SlotCount-1:0] slot_pilots_t;

  // Index pilots by slot
  function automatic slot_pilots_t slot_pilots(input logic pol);
    pilots_t pilots;
    slot_pilots_t by_slot;
    pilots  = pilot_sequence(pol);
    by_slot = '0;
    for (int slot = 1; slot < SlotCount; slot++) begin
      by_slot[slot] = pilots[slot-1];
    end
    return by_slot;
  endfunction

  localparam word_t WordX = training_word(1'b0);
  localparam word_t WordY = training_word(1'b1);
  localparam slot_pilots_t SlotPilotsX = slot_pilots(1'b0);
  localparam slot_pilots_t SlotPilotsY = slot_pilots(1'b1);

endpackage
