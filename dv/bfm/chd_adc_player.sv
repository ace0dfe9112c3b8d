// ADC lane player

module chd_adc_player
  import chd_pkg::*;
  import chd_tb_pkg::*;
#(
    parameter int Samples = 32
) (
    input  logic                     clk,
    output logic                     adc_valid,
    output adc_sample_t [Samples-1:0] adc_xi,
    output adc_sample_t [Samples-1:0] adc_xq,
    output adc_sample_t [Samples-1:0] adc_yi,
    output adc_sample_t [Samples-1:0] adc_yq
);

  pace_t pace = PaceEvery;
  int duty_percent = 87;
  int gap_percent = 10;
  int duty_credit = 0;

  int sample_file = 0;
  int log_file = 0;
  longint unsigned cycle = 0;
  int beats_played = 0;
  bit file_ended = 0;
  bit cut = 0;

  logic [8*Samples-1:0] lane_word[Lanes];

  initial begin
    adc_valid = 1'b0;
    adc_xi = '0;
    adc_xq = '0;
    adc_yi = '0;
    adc_yq = '0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic open_files(input string sample_path, input string log_path);
    sample_file = $fopen(sample_path, "r");
    if (sample_file == 0) $fatal(1, "adc player: cannot open %s", sample_path);
    if (log_path != "") begin
      log_file = $fopen(log_path, "w");
      if (log_file == 0) $fatal(1, "adc player: cannot open %s", log_path);
    end
    file_ended = 0;
    cut = 0;
    beats_played = 0;
  endtask

  task automatic close_files();
    if (sample_file != 0) $fclose(sample_file);
    if (log_file != 0) $fclose(log_file);
    sample_file = 0;
    log_file = 0;
  endtask

  task automatic set_pace(input pace_t new_pace, input int percent = 87);
    pace = new_pace;
    if (new_pace == PaceDuty) duty_percent = percent;
    if (new_pace == PaceGaps) gap_percent = percent;
    duty_credit = 0;
  endtask

  // Read beat, zero at end
  function automatic bit read_beat();
    int count;
    for (int lane = 0; lane < Lanes; lane++) begin
      count = $fscanf(sample_file, "%h\n", lane_word[lane]);
      if (count != 1) return 0;
    end
    return 1;
  endfunction

  function automatic bit beat_slot();
    case (pace)
      PaceDuty: begin
        duty_credit += duty_percent;
        if (duty_credit >= 100) begin
          duty_credit -= 100;
          return 1;
        end
        return 0;
      end
      PaceGaps: return $urandom_range(99) >= gap_percent;
      default: return 1;
    endcase
  endfunction

  // Drive noise on idle cycles so that nothing depends on held data
  task automatic drive_idle();
    adc_valid <= 1'b0;
    for (int index = 0; index < Samples; index++) begin
      adc_xi[index] <= adc_sample_t'($urandom);
      adc_xq[index] <= adc_sample_t'($urandom);
      adc_yi[index] <= adc_sample_t'($urandom);
      adc_yq[index] <= adc_sample_t'($urandom);
    end
  endtask

  task automatic drive_words();
    adc_valid <= 1'b1;
    adc_xi <= lane_word[LaneXi];
    adc_xq <= lane_word[LaneXq];
    adc_yi <= lane_word[LaneYi];
    adc_yq <= lane_word[LaneYq];
  endtask

  // Play beats at set pace
  task automatic play(input int beats);
    int played = 0;
    while (played < beats && !file_ended) begin
      @(posedge clk);
      if (!beat_slot()) begin
        drive_idle();
        continue;
      end
      if (cut || !read_beat()) begin
        file_ended = 1;
        drive_idle();
        break;
      end
      drive_words();
      if (log_file != 0) $fwrite(log_file, "%0d %0d\n", beats_played, cycle + 1);
      beats_played++;
      played++;
    end
  endtask

  // Play one beat
  task automatic play_one();
    @(posedge clk);
    if (!read_beat()) $fatal(1, "adc player: sample file ended");
    drive_words();
    if (log_file != 0) $fwrite(log_file, "%0d %0d\n", beats_played, cycle + 1);
    beats_played++;
  endtask

  // Drive a constant beat
  task automatic drive_value(input logic [7:0] value, input bit valid = 1);
    adc_valid <= valid;
    for (int index = 0; index < Samples; index++) begin
      adc_xi[index] <= index % 2 ? value : -value;
      adc_xq[index] <= index % 2 ? -value : value;
      adc_yi[index] <= index % 2 ? value : -value;
      adc_yq[index] <= index % 2 ? -value : value;
    end
  endtask

  // End the file at the next beat
  task automatic cut_file();
    cut = 1;
  endtask

  task automatic stop();
    @(posedge clk);
    drive_idle();
  endtask

endmodule
