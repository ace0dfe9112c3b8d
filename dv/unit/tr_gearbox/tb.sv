// Gearbox testbench

module tb
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
);

  localparam int P = SymbolsPerBeat;
  localparam int S = 2 * P;
  localparam int B = 3 * P / 8;
  localparam int WatchdogCycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  `include "../tr_common/tr_dut.svh"

  // Model the gearbox queue
  int queue_value[$];
  int queue_tag[$];
  int expected_out_beat;
  int expected_overflow_count;
  bit expected_overflow;
  int stream_next;

  // Track blocks in flight
  int pipe_length[2];
  int pipe_start[2];
  int pipe_tag[2];
  bit pipe_valid[2];
  bit reset_pipe[2];

  int checks;
  int failures;
  int cycle;
  int block_count;
  int beats_out;
  int bubbles;
  int surplus;
  int drops;
  int seed;

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      failures++;
      $error("tr_gearbox: %s", message);
    end
  endtask

  // Step at the falling edge
  task automatic step(input int length, input bit reset);
    bit expect_beat;
    int beat_values[S];
    int beat_tag;
    bit processed;
    bit counter_clear;
    counter_clear = ctl_tr_ctrl.counter_clear;
    @(negedge clk);
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "tr_gearbox: watchdog at %0d cycles", cycle);

    // Model the previous block's combine
    expect_beat = 1'b0;
    processed   = 1'b0;
    if (reset_pipe[0]) begin
      queue_value.delete();
      queue_tag.delete();
      expected_out_beat = 0;
      expected_overflow_count = 0;
      expected_overflow = 1'b0;
    end else begin
      if (pipe_valid[1]) begin
        processed = 1'b1;
        for (int index = 0; index < pipe_length[1]; index++) begin
          queue_value.push_back((pipe_start[1] + index) & 32'hFFFFF);
          queue_tag.push_back(pipe_tag[1]);
        end
      end
      if (queue_value.size() >= S) begin
        expect_beat = 1'b1;
        for (int index = 0; index < S; index++) begin
          beat_values[index] = queue_value.pop_front();
          beat_tag = queue_tag.pop_front();
        end
        if (queue_value.size() > 2 * S) begin
          for (int index = 0; index < S; index++) begin
            void'(queue_value.pop_front());
            void'(queue_tag.pop_front());
          end
          expected_overflow = 1'b1;
          if (expected_overflow_count < 65535) expected_overflow_count++;
          drops++;
        end
      end
      if (counter_clear) expected_overflow_count = 0;
    end

    // Compare with the unit
    check(tr_mimo_valid == expect_beat, $sformatf(
          "cycle %0d output valid %0d, expected %0d", cycle, tr_mimo_valid, expect_beat));
    if (tr_mimo_valid && expect_beat) begin
      automatic bit samples_ok = 1'b1;
      for (int index = 0; index < S; index++) begin
        automatic int value_x = {tr_mimo_sample[PolX][index].im, tr_mimo_sample[PolX][index].re};
        automatic int value_y = {tr_mimo_sample[PolY][index].im, tr_mimo_sample[PolY][index].re};
        if (value_x != beat_values[index] || value_y != ((~beat_values[index]) & 32'hFFFFF)) begin
          samples_ok = 1'b0;
        end
      end
      check(samples_ok, $sformatf("beat %0d samples differ from the reference", beats_out));
      check(int'(tr_mimo_tag.in_beat) == beat_tag, $sformatf(
            "beat %0d in_beat %0d, expected %0d", beats_out, int'(tr_mimo_tag.in_beat), beat_tag));
      check(int'(tr_mimo_tag.out_beat) == expected_out_beat, $sformatf(
            "beat %0d out_beat %0d, expected %0d",
            beats_out,
            int'(tr_mimo_tag.out_beat),
            expected_out_beat
            ));
      expected_out_beat = (expected_out_beat + 1) & 16'hFFFF;
      beats_out++;
    end
    if (processed && !expect_beat) bubbles++;
    if (!processed && expect_beat && !reset_pipe[0]) surplus++;
    check(tr_ctl_status.overflow == expected_overflow, "overflow flag differs");
    check(int'(tr_ctl_status.overflow_count) == expected_overflow_count, $sformatf(
          "overflow count %0d, expected %0d",
          int'(tr_ctl_status.overflow_count),
          expected_overflow_count
          ));

    // Advance the block pipeline
    pipe_valid[1] = pipe_valid[0] && !reset_pipe[0];
    pipe_length[1] = pipe_length[0];
    pipe_start[1] = pipe_start[0];
    pipe_tag[1] = pipe_tag[0];

    // Drive block and reset
    ctl_dp_reset = reset;
    reset_pipe[0] = reset;
    cdc_tr_valid = length > 0;
    cdc_tr_sample = '0;
    cdc_tr_window = SlipNone;
    pipe_valid[0] = length > 0 && !reset;
    if (length > 0) begin
      cdc_tr_window = (length == S + 1) ? SlipAdvance : (length == S - 1) ? SlipRetard : SlipNone;
      cdc_tr_tag.in_beat = 16'(block_count);
      cdc_tr_tag.out_beat = 16'(block_count * 3);
      for (int index = 0; index < length; index++) begin
        automatic int value = (stream_next + index) & 32'hFFFFF;
        cdc_tr_sample[PolX][index].re = SampleWidth'(value);
        cdc_tr_sample[PolX][index].im = SampleWidth'(value >> SampleWidth);
        cdc_tr_sample[PolY][index].re = SampleWidth'(~value);
        cdc_tr_sample[PolY][index].im = SampleWidth'((~value) >> SampleWidth);
      end
      // Fill unused entries with junk
      for (int index = length; index <= S; index++) begin
        cdc_tr_sample[PolX][index] = sample_t'($urandom());
        cdc_tr_sample[PolY][index] = sample_t'($urandom());
      end
      pipe_length[0] = length;
      pipe_start[0] = stream_next;
      pipe_tag[0] = block_count & 16'hFFFF;
      if (!reset) stream_next = stream_next + length;
      block_count++;
    end
  endtask

  function automatic int random_length(int advance_percent, int retard_percent);
    automatic int draw = $urandom_range(99);
    if (draw < advance_percent) return S + 1;
    if (draw < advance_percent + retard_percent) return S - 1;
    return S;
  endfunction

  initial begin
    int start_beats;
    int start_drops;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    idle_inputs();
    pipe_valid = '{0, 0};
    reset_pipe = '{0, 0};
    checks = 0;
    failures = 0;
    cycle = 0;
    block_count = 0;
    beats_out = 0;
    bubbles = 0;
    surplus = 0;
    drops = 0;
    stream_next = 0;
    expected_out_beat = 0;
    expected_overflow_count = 0;
    expected_overflow = 1'b0;
    ctl_tr_cfg.kp_shift = 4'd6;
    ctl_tr_cfg.ki_shift = 4'd12;
    ctl_tr_cfg.metric_shift = 4'd4;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Run random traffic with slips
    $display("tr_gearbox: random traffic with slips, P = %0d", P);
    for (int index = 0; index < 3000; index++) begin
      step(($urandom_range(99) < 85) ? random_length(10, 10) : 0, 1'b0);
    end
    $display("tr_gearbox: %0d beats, %0d bubbles, %0d surplus beats", beats_out, bubbles, surplus);
    check(bubbles > 0 && surplus > 0, "no bubble or no surplus beat seen");

    // Run slip sequences
    $display("tr_gearbox: slip sequences");
    for (int run = 0; run < 6; run++) begin
      for (int index = 0; index < 8; index++) step((run % 2 == 0) ? S + 1 : S - 1, 1'b0);
      for (int index = 0; index < 8; index++) step(S, 1'b0);
    end
    repeat (4) step(0, 1'b0);
    check(drops == 0, "drop without overflow traffic");

    // Overflow at full duty
    $display("tr_gearbox: overflow at full duty");
    start_drops = drops;
    for (int index = 0; index < 40 * S; index++) step(random_length(50, 0), 1'b0);
    $display("tr_gearbox: %0d beats dropped", drops - start_drops);
    check(drops - start_drops >= 2, "no overflow drop seen");
    check(tr_ctl_status.overflow, "overflow flag not raised");

    // Check clear keeps sticky flag
    ctl_tr_ctrl.counter_clear = 1'b1;
    expected_overflow_count   = 0;
    step(0, 1'b0);
    ctl_tr_ctrl.counter_clear = 1'b0;
    step(0, 1'b0);
    check(tr_ctl_status.overflow_count == '0 && tr_ctl_status.overflow, "counter clear");

    // Soft reset in mid-traffic
    $display("tr_gearbox: soft reset in mid-traffic");
    for (int index = 0; index < 50; index++) step(random_length(20, 10), 1'b0);
    for (int index = 0; index < 3; index++) step(random_length(20, 10), 1'b1);
    check(
        tr_ctl_status.overflow == 1'b0 && tr_ctl_status.overflow_count == '0
          && tr_ctl_status.slip_count == '0,
        "status not cleared by soft reset");
    start_beats = beats_out;
    for (int index = 0; index < 500; index++) begin
      step(($urandom_range(99) < 85) ? random_length(10, 10) : 0, 1'b0);
    end
    check(beats_out - start_beats > 400, "traffic did not resume after soft reset");
    repeat (6) step(0, 1'b0);

    $display("tr_gearbox: %0d blocks, %0d beats, %0d drops, %0d checks, %0d failures", block_count,
             beats_out, drops, checks, failures);
    if (failures == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("tr_gearbox: TEST FAILED");
    end
    $finish;
  end

endmodule
