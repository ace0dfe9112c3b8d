// Timing loop testbench

module tb
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
);

  localparam int P = SymbolsPerBeat;
  localparam int S = 2 * P;
  localparam int N = 4 * P;
  localparam int B = 3 * P / 8;
  localparam int MaxBase = 1024;
  localparam int MaxBlocks = 16384;
  localparam int EdgeDelay = 10;
  localparam int SampleDelay = 14;
  localparam int WatchdogCycles = 40000;
  localparam real Pi = 3.14159265358979;
  // 0.0025 sample per block in integrator units, inside the proportional pull-in range
  localparam longint PreloadTolerance = 134218;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  `include "../tr_common/tr_dut.svh"

  // Base edges at zero delay
  int base[MaxBase][4*2*B];
  int base_count;
  int metric_shift;
  real lock_point;
  string data_dir;

  initial begin
    int handle;
    int lock_q20;
    if (!$value$plusargs("data_dir=%s", data_dir)) $fatal(1, "tr_loop: no +data_dir");
    handle = $fopen({data_dir, "/config.txt"}, "r");
    if (handle == 0) $fatal(1, "tr_loop: cannot open config.txt");
    if ($fscanf(handle, "%d %d %d", base_count, metric_shift, lock_q20) != 3) begin
      $fatal(1, "tr_loop: bad config.txt");
    end
    $fclose(handle);
    if (base_count > MaxBase) $fatal(1, "tr_loop: too many base band edges");
    lock_point = real'(lock_q20) / 1048576.0;
    handle = $fopen({data_dir, "/base.txt"}, "r");
    if (handle == 0) $fatal(1, "tr_loop: cannot open base.txt");
    for (int block = 0; block < base_count; block++) begin
      for (int index = 0; index < 4 * 2 * B; index++) begin
        if ($fscanf(handle, "%d", base[block][index]) != 1) $fatal(1, "tr_loop: short base.txt");
      end
    end
    $fclose(handle);
    $display("tr_loop: %0d base band edges, P = %0d, lock point %f", base_count, P, lock_point);
  end

  // Behavioural chd_cdc state
  real true_delay;
  real drift;
  int tau_cdc;
  slip_t slip_held;
  int blocks;
  int stream_next;
  int block_start[MaxBlocks];
  int block_length[MaxBlocks];
  int duty_percent;
  real tracking_error;

  logic edge_valid_pipe[EdgeDelay];
  spectrum_t [Pols-1:0][B-1:0] edge_low_pipe[EdgeDelay];
  spectrum_t [Pols-1:0][B-1:0] edge_high_pipe[EdgeDelay];
  logic block_valid_pipe[SampleDelay];
  int block_index_pipe[SampleDelay];

  function automatic logic signed [SpectrumWidth-1:0] quantize(real value);
    real rounded;
    rounded = (value >= 0.0) ? $floor(value + 0.5) : $ceil(value - 0.5);
    if (rounded > 8191.0) rounded = 8191.0;
    if (rounded < -8192.0) rounded = -8192.0;
    return SpectrumWidth'($rtoi(rounded));
  endfunction

  function automatic real wrap(real value);
    return value - $floor(value + 0.5);
  endfunction

  // Delay one block's band edge
  task automatic make_edges(input int block, input real delay,
                            output spectrum_t [Pols-1:0][B-1:0] low,
                            output spectrum_t [Pols-1:0][B-1:0] high);
    int entry;
    entry = block % base_count;
    for (int pol = 0; pol < Pols; pol++) begin
      for (int bin = 0; bin < B; bin++) begin
        automatic int  field = (pol * B + bin) * 4;
        automatic real bin_low = real'(N / 4 - B / 2 + bin);
        automatic real bin_high = bin_low - real'(N / 2);
        automatic real angle_low = -2.0 * Pi * bin_low * delay / real'(N);
        automatic real angle_high = -2.0 * Pi * bin_high * delay / real'(N);
        automatic real re_low = real'(base[entry][field]);
        automatic real im_low = real'(base[entry][field+1]);
        automatic real re_high = real'(base[entry][field+2]);
        automatic real im_high = real'(base[entry][field+3]);
        low[pol][bin].re  = quantize(re_low * $cos(angle_low) - im_low * $sin(angle_low));
        low[pol][bin].im  = quantize(re_low * $sin(angle_low) + im_low * $cos(angle_low));
        high[pol][bin].re = quantize(re_high * $cos(angle_high) - im_high * $sin(angle_high));
        high[pol][bin].im = quantize(re_high * $sin(angle_high) + im_high * $cos(angle_high));
      end
    end
  endtask

  // Log loop inputs and outputs
  int loop_log;

  initial begin
    wait (data_dir.len() > 0);
    loop_log = $fopen({data_dir, "/loop_log.txt"}, "w");
    if (loop_log == 0) $fatal(1, "tr_loop: cannot write loop_log.txt");
  end

  always @(posedge clk) begin
    if (rst_n && loop_log != 0) begin
      $fdisplay(loop_log, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                ctl_dp_reset, int'(ctl_tr_ctrl.loop_enable), int'(ctl_tr_ctrl.loop_reset),
                int'(ctl_tr_ctrl.rate_preload), int'($signed(dut.u_rotation.preload_rate)),
                dut.u_detect.error_valid, dut.u_detect.error_valid ? int'(dut.u_detect.error) : 0,
                dut.u_detect.error_valid ? int'(dut.u_detect.error_real) : 0,
                cdc_tr_valid && cdc_tr_window != SlipNone, tr_cdc_valid, int'($signed(tr_cdc_tau)),
                tr_cdc_slip, int'(tr_ctl_status.locked), int'(int'(tr_ctl_status.rate)),
                dut.u_detect.rotation_valid,
                dut.u_detect.rotation_valid ? int'(dut.u_detect.rotation_re) : 0,
                dut.u_detect.rotation_valid ? int'(dut.u_detect.rotation_im) : 0, cdc_tr_valid);
    end
  end

  // Checks and counts
  int checks;
  int locked_cycles = 0;
  int failures;
  int cycle;
  int advances;
  int retards;
  int expected_value;
  int expected_out_beat;
  int beats_out;
  int samples_out;
  bit restart_pending;
  bit lose_next_slip;
  int slips_lost;
  bit restart_armed;
  int restart_block;
  int driven_block;

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      failures++;
      $error("tr_loop: %s", message);
    end
  endtask

  // Step the behavioural compensator
  task automatic cycle_step();
    spectrum_t [Pols-1:0][B-1:0] low;
    spectrum_t [Pols-1:0][B-1:0] high;
    @(negedge clk);
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "tr_loop: watchdog at %0d cycles", cycle);
    if (tr_ctl_status.locked) locked_cycles++;

    // Note the restart block
    if (restart_pending && driven_block >= 0 && !ctl_dp_reset) begin
      restart_block = driven_block;
      restart_pending = 1'b0;
      lose_next_slip = 1'b0;
      slips_lost = 0;
      restart_armed = 1'b1;
    end
    driven_block = -1;

    // Take the strobe
    if (tr_cdc_valid) begin
      tau_cdc = int'(tr_cdc_tau);
      if (tr_cdc_slip != SlipNone && lose_next_slip) begin
        lose_next_slip = 1'b0;
        slips_lost++;
      end else if (tr_cdc_slip != SlipNone) begin
        slip_held = tr_cdc_slip;
      end
      if (tr_cdc_slip == SlipAdvance) advances++;
      if (tr_cdc_slip == SlipRetard) retards++;
    end

    // Check the output stream
    if (tr_mimo_valid) begin
      automatic int last_value;
      automatic int owner;
      if (restart_armed) begin
        samples_out = block_start[restart_block];
        expected_value = samples_out & 32'hFFFFF;
        expected_out_beat = 0;
        restart_armed = 1'b0;
        driven_block = -1;
      end
      for (int index = 0; index < S; index++) begin
        automatic int value = {tr_mimo_sample[PolX][index].im, tr_mimo_sample[PolX][index].re};
        automatic int value_y = {tr_mimo_sample[PolY][index].im, tr_mimo_sample[PolY][index].re};
        if (value != expected_value || value_y != ((~expected_value) & 32'hFFFFF)) begin
          check(0, $sformatf(
                "output beat %0d sample %0d is %0d, expected %0d",
                beats_out,
                index,
                value,
                expected_value
                ));
          expected_value = value;
        end
        expected_value = (expected_value + 1) & 32'hFFFFF;
      end
      checks++;
      samples_out = samples_out + S;
      last_value = samples_out - 1;
      owner = blocks - 1;
      while (owner > 0 && block_start[owner] > last_value) owner--;
      check(int'(tr_mimo_tag.in_beat) == (owner & 16'hFFFF), $sformatf(
            "in_beat %0d, expected %0d", int'(tr_mimo_tag.in_beat), owner));
      check(int'(tr_mimo_tag.out_beat) == expected_out_beat, $sformatf(
            "out_beat %0d, expected %0d", int'(tr_mimo_tag.out_beat), expected_out_beat));
      expected_out_beat = (expected_out_beat + 1) & 16'hFFFF;
      beats_out++;
    end

    // Shift the delay lines
    cdc_tr_edge_valid = edge_valid_pipe[EdgeDelay-1];
    cdc_tr_edge_low   = edge_low_pipe[EdgeDelay-1];
    cdc_tr_edge_high  = edge_high_pipe[EdgeDelay-1];
    for (int stage = EdgeDelay - 1; stage > 0; stage--) begin
      edge_valid_pipe[stage] = edge_valid_pipe[stage-1];
      edge_low_pipe[stage]   = edge_low_pipe[stage-1];
      edge_high_pipe[stage]  = edge_high_pipe[stage-1];
    end
    cdc_tr_valid  = block_valid_pipe[SampleDelay-1];
    cdc_tr_sample = '0;
    cdc_tr_window = SlipNone;
    if (cdc_tr_valid) begin
      automatic int block = block_index_pipe[SampleDelay-1];
      driven_block = block;
      cdc_tr_tag.in_beat = 16'(block);
      cdc_tr_tag.out_beat = '0;
      cdc_tr_window = (block_length[block] == S + 1) ? SlipAdvance :
          (block_length[block] == S - 1) ? SlipRetard : SlipNone;
      for (int index = 0; index < block_length[block]; index++) begin
        automatic int value = (block_start[block] + index) & 32'hFFFFF;
        cdc_tr_sample[PolX][index].re = SampleWidth'(value);
        cdc_tr_sample[PolX][index].im = SampleWidth'(value >> SampleWidth);
        cdc_tr_sample[PolY][index].re = SampleWidth'(~value);
        cdc_tr_sample[PolY][index].im = SampleWidth'((~value) >> SampleWidth);
      end
    end
    for (int stage = SampleDelay - 1; stage > 0; stage--) begin
      block_valid_pipe[stage] = block_valid_pipe[stage-1];
      block_index_pipe[stage] = block_index_pipe[stage-1];
    end

    // Start a new block
    edge_valid_pipe[0]  = 1'b0;
    block_valid_pipe[0] = 1'b0;
    if ($urandom_range(99) < duty_percent) begin
      automatic real delay = true_delay + real'(tau_cdc) / 1024.0;
      if (blocks >= MaxBlocks) $fatal(1, "tr_loop: too many blocks");
      block_length[blocks] = (slip_held == SlipAdvance) ? S + 1 :
          (slip_held == SlipRetard) ? S - 1 : S;
      slip_held = SlipNone;
      block_start[blocks] = stream_next;
      stream_next = stream_next + block_length[blocks];
      make_edges(blocks, delay, low, high);
      edge_valid_pipe[0] = 1'b1;
      edge_low_pipe[0] = low;
      edge_high_pipe[0] = high;
      block_valid_pipe[0] = 1'b1;
      block_index_pipe[0] = blocks;
      tracking_error = wrap(delay - lock_point);
      true_delay = true_delay + drift;
      blocks++;
    end
  endtask

  // Run blocks, measure tracking error
  real signed_mean;

  task automatic run_blocks(input int count, input int tail, output real worst, output real mean);
    int  start;
    int  measured;
    real total;
    real total_signed;
    start = blocks;
    worst = 0.0;
    total = 0.0;
    total_signed = 0.0;
    measured = 0;
    while (blocks < start + count) begin
      automatic int blocks_before = blocks;
      cycle_step();
      if (blocks != blocks_before && blocks > start + count - tail) begin
        automatic real magnitude = (tracking_error < 0.0) ? -tracking_error : tracking_error;
        if (magnitude > worst) worst = magnitude;
        total = total + magnitude;
        total_signed = total_signed + tracking_error;
        measured++;
      end
    end
    mean = (measured > 0) ? total / real'(measured) : 1.0;
    signed_mean = (measured > 0) ? total_signed / real'(measured) : 0.0;
  endtask

  // Leave out a strobe of this cycle, because the slip counter takes it at the next edge
  function automatic int settled_slips();
    return advances + retards - int'(tr_cdc_valid && tr_cdc_slip != SlipNone);
  endfunction

  task automatic pulse(input int which);
    if (which == 0) ctl_tr_ctrl.loop_reset = 1'b1;
    if (which == 1) ctl_tr_ctrl.rate_preload = 1'b1;
    cycle_step();
    ctl_tr_ctrl.loop_reset   = 1'b0;
    ctl_tr_ctrl.rate_preload = 1'b0;
  endtask

  initial begin
    real worst;
    real mean;
    int advances_before;
    int retards_before;
    longint expected_rate;
    idle_inputs();
    for (int stage = 0; stage < EdgeDelay; stage++) edge_valid_pipe[stage] = 1'b0;
    for (int stage = 0; stage < SampleDelay; stage++) block_valid_pipe[stage] = 1'b0;
    checks = 0;
    failures = 0;
    cycle = 0;
    advances = 0;
    retards = 0;
    blocks = 0;
    stream_next = 0;
    expected_value = 0;
    expected_out_beat = 0;
    beats_out = 0;
    samples_out = 0;
    restart_pending = 1'b0;
    restart_armed = 1'b0;
    tau_cdc = 0;
    slip_held = SlipNone;
    duty_percent = 85;
    true_delay = 0.4;
    drift = 0.0;
    #1;
    ctl_tr_cfg.kp_shift = 4'd6;
    ctl_tr_cfg.ki_shift = 4'd12;
    ctl_tr_cfg.metric_shift = 4'(metric_shift);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Lock to a fixed delay
    $display("tr_loop: lock to a fixed delay of %f sample", true_delay);
    ctl_tr_ctrl.loop_enable = 1'b1;
    run_blocks(800, 200, worst, mean);
    $display("tr_loop: tracking error worst %f mean %f (signed %f), tau %0d, locked %0d", worst,
             mean, signed_mean, int'(tr_ctl_status.tau), int'(tr_ctl_status.locked));
    check(signed_mean < 0.05 && signed_mean > -0.05 && worst < 0.25, "fixed delay not tracked");
    check(tr_ctl_status.locked, "not locked on a fixed delay");
    check(advances + retards == 0, "slip on a fixed delay");

    // Acquire clock offsets both ways
    for (int step = 0; step < 3; step++) begin
      automatic int slips_before = advances + retards;
      automatic longint preloaded;
      automatic int slips_seen;
      automatic real expected_slips;
      // The third step repeats +100 ppm and carries on into the lost slip below
      drift = (step == 1) ? -2.0 * P * 1.0e-4 : 2.0 * P * 1.0e-4;
      $display("tr_loop: drift %f sample per block, hold and preload", drift);
      ctl_tr_ctrl.loop_enable = 1'b0;
      pulse(0);
      run_blocks(1200, 1, worst, mean);
      pulse(1);
      cycle_step();
      preloaded = longint'(tr_ctl_status.rate);
      expected_rate = -longint'(drift * 268435456.0);
      $display("tr_loop: preloaded rate %0d, expected %0d", preloaded, expected_rate);
      check((preloaded < 0) == (expected_rate < 0), "preloaded rate has the wrong sign");
      check(
          preloaded - expected_rate < PreloadTolerance
            && preloaded - expected_rate > -PreloadTolerance,
          "preloaded rate off by more than 0.0005 sample per block");
      ctl_tr_ctrl.loop_enable = 1'b1;
      slips_before = advances + retards;
      advances_before = advances;
      retards_before = retards;
      run_blocks(1500, 1000, worst, mean);
      slips_seen = advances + retards - slips_before;
      expected_slips = ((drift < 0.0) ? -drift : drift) * 1500.0;
      $display(
          "tr_loop: tracking error worst %f mean %f (signed %f), advances %0d, retards %0d, locked %0d",
          worst, mean, signed_mean, advances - advances_before, retards - retards_before,
          int'(tr_ctl_status.locked));
      check(signed_mean < 0.05 && signed_mean > -0.05 && worst < 0.25, "clock offset not tracked");
      check(tr_ctl_status.locked, "not locked on a clock offset");
      check(real'(slips_seen) > expected_slips - 2.0 && real'(slips_seen) < expected_slips + 2.0,
            $sformatf("%0d slips, expected about %f", slips_seen, expected_slips));
      if (drift > 0.0) begin
        check(advances == advances_before, "advance slip with a positive drift");
      end else begin
        check(retards == retards_before, "retard slip with a negative drift");
      end
    end
    // Lose one slip
    $display("tr_loop: one slip lost by the behavioural chd_cdc");
    lose_next_slip = 1'b1;
    retards_before = retards;
    run_blocks(2400, 300, worst, mean);
    $display("tr_loop: tracking error worst %f mean %f (signed %f), retards %0d, lost %0d", worst,
             mean, signed_mean, retards - retards_before, slips_lost);
    check(slips_lost == 1, "no slip was lost");
    check(real'(retards - retards_before) > 2400.0 * drift - 4.0, "slips did not resume");
    check(signed_mean < 0.05 && signed_mean > -0.05 && worst < 0.25,
          "clock offset not tracked after a lost slip");
    check(int'(tr_ctl_status.slip_count) == settled_slips(), $sformatf(
          "slip count %0d differs from %0d strobes", int'(tr_ctl_status.slip_count),
          settled_slips()));

    // Soft reset in mid-traffic
    drift = 0.0;
    $display("tr_loop: soft reset in mid-traffic");
    ctl_dp_reset = 1'b1;
    tau_cdc = 0;
    slip_held = SlipNone;
    restart_pending = 1'b1;
    repeat (3) cycle_step();
    ctl_dp_reset = 1'b0;
    cycle_step();
    check(
        tr_ctl_status.rate == '0 && tr_ctl_status.tau == '0 && tr_ctl_status.slip_count == '0
          && !tr_ctl_status.metric_valid && !tr_ctl_status.locked,
        "status not cleared by soft reset");
    advances_before = advances + retards;
    run_blocks(800, 200, worst, mean);
    $display("tr_loop: after soft reset worst %f mean %f (signed %f), locked %0d", worst, mean,
             signed_mean, int'(tr_ctl_status.locked));
    check(signed_mean < 0.05 && signed_mean > -0.05 && worst < 0.25,
          "fixed delay not tracked after soft reset");
    check(tr_ctl_status.locked, "not locked after soft reset");
    check(int'(tr_ctl_status.slip_count) == settled_slips() - advances_before, $sformatf(
          "slip count %0d after soft reset differs from %0d strobes",
          int'(tr_ctl_status.slip_count), settled_slips() - advances_before));

    // Report drift without preload
    drift = 0.0256;
    ctl_tr_ctrl.loop_enable = 1'b0;
    pulse(0);
    ctl_tr_ctrl.loop_enable = 1'b1;
    locked_cycles = 0;
    run_blocks(1500, 300, worst, mean);
    $display("tr_loop: without preload worst %f mean %f, locked in %0d cycles", worst, mean,
             locked_cycles);
    check(worst < 0.4 || locked_cycles == 0, "locked while the loop slips cycles");

    // Drain and conclude
    duty_percent = 0;
    repeat (SampleDelay + 8) cycle_step();
    $display("tr_loop: %0d blocks, %0d output beats, %0d checks, %0d failures", blocks, beats_out,
             checks, failures);
    check(beats_out > 0, "no output beats");
    $fclose(loop_log);
    loop_log = 0;
    if (failures == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("tr_loop: TEST FAILED");
    end
    $finish;
  end

endmodule
