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

  // Filter arithmetic
  localparam int SampleSumWidth = 11;
  localparam int FilterProductWidth = 23;
  localparam int FilterSumWidth = 27;
  localparam int FilterOperands = 61;
  localparam int FilterRoundBit = 8;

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
  localparam int FilterLatency = 8;
  localparam int MagnitudeStage = 9;
  localparam int DistanceStage = 10;
  localparam int ErrorStage = 11;
  localparam int GradientStage = 12;
  localparam int GradientLevelsPerStage = 2;

  // Singularity detector
  localparam int WindowLog2Max = 24;
  localparam int CrossWidth = 41;
  localparam int NormWidth = 11;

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

endpackage
