// Equalizer constants

package chd_mimo_pkg;

  // Window and taps
  localparam int Taps = 15;
  localparam int HistorySamples = 13;
  localparam int CentreTap = 7;
  localparam int Filters = 4;
  localparam int FilterXx = 0;
  localparam int FilterXy = 1;
  localparam int FilterYx = 2;
  localparam int FilterYy = 3;
  localparam int SpikeTap = 1024;

  // Tap accumulators
  localparam int AccWidth = 28;
  localparam int AccFracBits = 16;
  localparam int TapSumWidth = 13;
  localparam int TapCopySymbols = 4;
  localparam int TapFanout = 8;

  typedef struct packed {
    logic signed [AccWidth-1:0] re;
    logic signed [AccWidth-1:0] im;
  } acc_t;

  // Re-centre shifts in symbols
  localparam int ShiftLimit = 3;
  localparam int ShiftChoices = 2 * ShiftLimit + 1;

  typedef logic signed [3:0] shift_t;

  // Filter arithmetic
  localparam int SampleSumWidth = 11;
  localparam int FilterSumWidth = 27;
  localparam int FilterRoundBit = 8;
  localparam int FilterFirstLevels = 4;
  localparam int WindowCopySymbols = 4;
  localparam int WindowCopySamples = 2 * WindowCopySymbols + Taps - 2;

  // Filter groups
  localparam int FilterGroupSymbols = 8;
  localparam int GroupWindowCopies = FilterGroupSymbols / WindowCopySymbols;
  localparam int GroupTapCopies = FilterGroupSymbols / TapCopySymbols;

  // Error arithmetic
  localparam int SquareWidth = 24;
  localparam int DistanceWidth = 25;
  localparam int DgWidth = 6;
  localparam int DgLimit = 31;
  localparam int DgShift = 14;
  localparam int ZgWidth = 8;
  localparam int ZgShift = 5;
  localparam int XgWidth = 9;
  localparam int XgShift = 2;
  localparam int ErrorWidth = 13;
  localparam int ErrorSumWidth = 14;
  localparam int PowerShift = 8;
  localparam int PowerWidth = 16;

  // Gradient arithmetic
  localparam int GradientTermWidth = 22;
  localparam int GradientSliceWidth = 24;
  localparam int StepWidth = 33;

  // Radii with the rounding offset of dg folded in
  localparam int DgRound = 1 << (DgShift - 1);
  localparam int RadiusQpsk = 524288 + DgRound;
  localparam int RadiusQam = 865075 + DgRound;
  localparam int RingInner = 131072 + DgRound;
  localparam int RingMiddle = 655360 + DgRound;
  localparam int RingOuter = 1179648 + DgRound;
  localparam int RingLowLimit = 393216;
  localparam int RingHighLimit = 917504;

  // Pipeline stages
  localparam int WindowStage = 1;
  localparam int FilterLatency = 5;
  localparam int MagnitudeStage = 6;
  localparam int DistanceStage = 7;
  localparam int ErrorStage = 8;
  localparam int GradientStage = 9;
  localparam int GradientLevelsPerStage = 2;
  localparam int SumLevelsPerStage = 4;

  // Singularity detector
  localparam int WindowLog2Max = 24;
  localparam int CrossWidth = 41;
  localparam int NormWidth = 11;

  // Booth digits of a signed multiplier
  function automatic int booth_digits(int multiplier_width);
    return (multiplier_width + 1) / 2;
  endfunction

  // Sum of the row offsets of one Booth product
  function automatic longint booth_offset(int multiplier_width, int multiplicand_width);
    longint rows;
    rows = 0;
    for (int digit = 0; digit < booth_digits(multiplier_width); digit++) begin
      rows = rows + (longint'(1) << (2 * digit));
    end
    return rows << multiplicand_width;
  endfunction

  // Carry-save words
  localparam int WordWidth = 32;
  localparam int BoothMaxDigits = 8;

  typedef logic [WordWidth-1:0] word_t;

  function automatic logic [1:0][WordWidth-1:0] compress_word_3_2(word_t first, word_t second,
                                                                  word_t third);
    logic [1:0][WordWidth-1:0] result;
    result[0] = first ^ second ^ third;
    result[1] = ((first & second) | (first & third) | (second & third)) << 1;
    return result;
  endfunction

  function automatic logic [1:0][WordWidth-1:0] compress_word_4_2(word_t first, word_t second,
                                                                  word_t third, word_t fourth);
    logic [1:0][WordWidth-1:0] partial;
    partial = compress_word_3_2(first, second, third);
    return compress_word_3_2(partial[0], partial[1], fourth);
  endfunction

  // Radix-4 Booth rows of one product, placed at their weights. Each row's sign bit is
  // inverted so that no row is negative, and booth_offset gives the sum of these offsets. The
  // +1 of a negated row sits in the gap below the next row, and that of the last row in the
  // extra word at index BoothMaxDigits. Both operands arrive sign-extended to a word.
  function automatic logic [BoothMaxDigits:0][WordWidth-1:0] booth_rows(
      word_t multiplier, int multiplier_width, word_t multiplicand, int multiplicand_width,
      bit negate);
    logic [BoothMaxDigits:0][WordWidth-1:0] rows;
    logic [WordWidth:0] window;
    logic prior;
    rows   = '0;
    window = {multiplier, 1'b0};
    prior  = 1'b0;
    for (int digit = 0; digit < booth_digits(multiplier_width); digit++) begin
      logic [2:0] bits;
      logic one;
      logic two;
      logic flip;
      word_t magnitude;
      word_t row;
      bits = window[2*digit+:3];
      one  = bits[1] ^ bits[0];
      two  = (bits[2] & ~bits[1] & ~bits[0]) | (~bits[2] & bits[1] & bits[0]);
      flip = bits[2] ^ negate;
      if (one) begin
        magnitude = multiplicand;
      end else if (two) begin
        magnitude = multiplicand << 1;
      end else begin
        magnitude = '0;
      end
      row = (magnitude ^ {WordWidth{flip}}) ^ (word_t'(1) << multiplicand_width);
      row = row & ((word_t'(1) << (multiplicand_width + 1)) - 1);
      rows[digit] = row << (2 * digit);
      if (digit > 0) begin
        rows[digit] = rows[digit] | (word_t'(prior) << (2 * digit - 2));
      end
      prior = flip;
    end
    rows[BoothMaxDigits] = word_t'(prior) << (2 * booth_digits(multiplier_width) - 2);
    return rows;
  endfunction

  // Count operands after a level
  function automatic int csa_next(int count);
    int rest;
    rest = count % 4;
    return (count / 4) * 2 + ((rest == 3) ? 2 : rest);
  endfunction

  // Operand count entering a level
  function automatic int csa_count(int operands, int level);
    int count;
    count = operands;
    for (int step = 0; step < level; step++) begin
      count = csa_next(count);
    end
    return count;
  endfunction

  // Count levels to two vectors
  function automatic int csa_levels(int operands);
    int count;
    int levels;
    count  = operands;
    levels = 0;
    while (count > 2) begin
      count  = csa_next(count);
      levels = levels + 1;
    end
    return levels;
  endfunction

  // Registered stages of a tree
  function automatic int csa_stages(int operands, int levels_per_stage);
    return (csa_levels(operands) + levels_per_stage - 1) / levels_per_stage;
  endfunction

  // Compress Operands words by Levels levels of 4:2 compressors, with a 3:2 compressor or a pass
  // for the words left over in a level. The class carries the sizes, because a package function
  // cannot take its array sizes from the caller. Cutting every level back to Width bits is
  // exact, because no bit of a carry-save pair depends on a higher bit.
  virtual class csa #(
      int Operands = 4,
      int Width = WordWidth,
      int Levels = 1
  );
    typedef logic [Operands-1:0][Width-1:0] operand_t;
    typedef logic [csa_count(Operands, Levels)-1:0][Width-1:0] result_t;

    static function automatic result_t compress(operand_t operand);
      operand_t words;
      operand_t next;
      logic [1:0][WordWidth-1:0] pair;
      int count;
      words = operand;
      count = Operands;
      for (int level = 0; level < Levels; level++) begin
        next = words;

        // Compress groups of four
        for (int group = 0; group < Operands / 4; group++) begin
          if (group < count / 4) begin
            pair = compress_word_4_2(
                word_t'(words[4*group]),
                word_t'(words[4*group+1]),
                word_t'(words[4*group+2]),
                word_t'(words[4*group+3])
            );
            next[2*group] = Width'(pair[0]);
            next[2*group+1] = Width'(pair[1]);
          end
        end

        // Compress or pass the rest
        if (count % 4 == 3) begin
          pair = compress_word_3_2(word_t'(words[count-3]), word_t'(words[count-2]),
                                   word_t'(words[count-1]));
          next[2*(count/4)] = Width'(pair[0]);
          next[2*(count/4)+1] = Width'(pair[1]);
        end else begin
          for (int rest = 0; rest < 2; rest++) begin
            if (rest < count % 4) begin
              next[2*(count/4)+rest] = words[4*(count/4)+rest];
            end
          end
        end

        words = next;
        count = csa_next(count);
      end
      return words[csa_count(Operands, Levels)-1:0];
    endfunction
  endclass

endpackage
