// LLR sink

module chd_llr_sink
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
) (
    input logic                                      clk,
    input logic                                      fec_valid,
    input llr_t  [SymbolsPerBeat-1:0][Pols-1:0][3:0] fec_llr,
    input logic  [SymbolsPerBeat-1:0]                fec_data_mask,
    input logic                                      fec_sf_start,
    input mode_t                                     fec_mode
);

  localparam int BeatsPerSuperframe = SuperframeSymbols / SymbolsPerBeat;

  int record_file = 0;
  longint unsigned cycle = 0;

  // Counts and results
  int beats = 0;
  int superframes = 0;
  int mismatches = 0;
  int checks = 0;
  int lock_gaps = 0;
  longint unsigned first_valid_cycle = 0;
  longint unsigned last_valid_cycle = 0;

  // Framing position, -1 unknown
  int position = -1;
  bit check_mode = 0;
  mode_t expected_mode = ModeQpsk;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic open_file(input string path);
    record_file = $fopen(path, "w");
    if (record_file == 0) $fatal(1, "llr sink: cannot open %s", path);
  endtask

  task automatic close_file();
    if (record_file != 0) $fclose(record_file);
    record_file = 0;
  endtask

  task automatic expect_mode(input mode_t mode);
    expected_mode = mode;
    check_mode = 1;
  endtask

  // Forget the framing position
  task automatic restart();
    position = -1;
  endtask

  task automatic wait_beats(input int count);
    int target = beats + count;
    while (beats < target) @(posedge clk);
  endtask

  function automatic logic [SymbolsPerBeat-1:0] framing_mask(input int beat_in_superframe);
    logic [SymbolsPerBeat-1:0] mask;
    int symbol;
    for (int index = 0; index < SymbolsPerBeat; index++) begin
      symbol = beat_in_superframe * SymbolsPerBeat + index;
      mask[index] = !(symbol < TrainingSymbols || symbol % PilotSpacing == 0);
    end
    return mask;
  endfunction

  always @(posedge clk) begin
    if (fec_valid) begin
      // Take a gap of more than 64 idle cycles as a new lock, as the port checker does
      if (beats > 0 && cycle - last_valid_cycle > 64 && position >= 0) begin
        position = -1;
        lock_gaps++;
      end
      if (beats == 0) first_valid_cycle = cycle;
      last_valid_cycle = cycle;
      beats++;

      // Track the superframe position
      if (fec_sf_start) begin
        if (position > 0 && position != BeatsPerSuperframe) begin
          $error("llr sink: superframe start after %0d beats, framing has %0d", position,
                 BeatsPerSuperframe);
          mismatches++;
        end
        position = 0;
        superframes++;
      end else if (position >= 0 && position == BeatsPerSuperframe) begin
        $error("llr sink: no superframe start after %0d beats", BeatsPerSuperframe);
        mismatches++;
        position = 0;
      end

      // Check mask and mode
      if (position >= 0) begin
        checks++;
        if (fec_data_mask !== framing_mask(position)) begin
          $error("llr sink: beat %0d of superframe has mask %h, framing gives %h", position,
                 fec_data_mask, framing_mask(position));
          mismatches++;
        end
        position++;
      end
      if (check_mode && fec_mode !== expected_mode) begin
        $error("llr sink: mode %0d, expected %0d", fec_mode, expected_mode);
        mismatches++;
      end

      if (record_file != 0)
        $fwrite(record_file, "%0d %0d %0d %h %h\n", cycle, fec_sf_start, fec_mode, fec_data_mask,
                fec_llr);
    end
  end

endmodule
