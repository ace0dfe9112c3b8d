// Monitor unit testbench

module tb
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
);

  localparam int P = SymbolsPerBeat;
  localparam int S = 2 * P;
  localparam int WatchdogCycles = 2_000_000;
  localparam int CprWords = 3 * P / 8;
  localparam int AdcWords = P / 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ctl_dp_reset = 1'b0;
  always #1 clk = ~clk;

  `include "../mon_common/mon_dut.svh"

  // AXI4 slave with backpressure
  logic [7:0] memory[int unsigned];
  int unsigned write_address;
  int write_beats_left;
  bit address_taken = 0;
  bit error_next_burst = 0;
  bit burst_error = 0;
  int bursts = 0;
  int ready_percent = 60;

  always @(posedge clk) begin
    m_axi_awready <= ($urandom_range(99) < ready_percent) && !address_taken;
    m_axi_wready <= ($urandom_range(99) < ready_percent) && address_taken;
    if (m_axi_awvalid && m_axi_awready) begin
      address_taken <= 1;
      write_address = m_axi_awaddr;
      write_beats_left = m_axi_awlen + 1;
      burst_error <= error_next_burst;
      error_next_burst = 0;
      bursts++;
    end
    if (m_axi_wvalid && m_axi_wready) begin
      for (int lane = 0; lane < 16; lane++) begin
        if (m_axi_wstrb[lane]) memory[write_address+lane] = m_axi_wdata[8*lane+:8];
      end
      write_address += 16;
      write_beats_left--;
      if (m_axi_wlast != (write_beats_left == 0)) $error("WLAST on the wrong beat");
      if (m_axi_wlast) begin
        address_taken <= 0;
        m_axi_bvalid <= 1;
        m_axi_bresp <= burst_error ? 2'b10 : 2'b00;
      end
    end
    if (m_axi_bvalid && m_axi_bready) m_axi_bvalid <= 0;
  end

  // Histogram access
  task automatic hist_access(input bit pol, input int bin, input bit clear, output int count);
    int waited = 0;
    @(negedge clk);
    request.valid = 1;
    request.clear = clear;
    request.pol = pol;
    request.bin = 10'(bin);
    @(negedge clk);
    request.valid = 0;
    while (!response.valid) begin
      waited++;
      check(waited <= 3, "histogram response within 3 cycles");
      if (waited > 3) break;
      @(negedge clk);
    end
    count = response.count;
  endtask

  function automatic int bin_of(symbol_t value);
    int re_bin = (int'(value.re) + 2048) >> 7;
    int im_bin = (int'(value.im) + 2048) >> 7;
    return re_bin * 32 + im_bin;
  endfunction

  symbol_t [Pols-1:0][P-1:0] beat_buffer;

  task automatic random_beat();
    for (int pol = 0; pol < Pols; pol++)
    for (int index = 0; index < P; index++) begin
      beat_buffer[pol][index].re = 12'($urandom_range(4095));
      beat_buffer[pol][index].im = 12'($urandom_range(4095));
    end
  endtask

  int expected[Pols][1024];
  int noise_points[] = '{1, 2, 3, 100, 655, 1000, 4096, 6553, 20000, 65535};
  int count;
  int beat_index;
  symbol_t [Pols-1:0][P-1:0] captured[$];

  initial begin
    cfg = '0;
    ctrl = '0;
    request = '0;
    adc_valid = 0;
    adc_sample = '0;
    cpr_valid = 0;
    cpr_symbol = '0;
    llr_status = '0;
    fsync_status = '0;
    m_axi_bvalid = 0;
    m_axi_bresp = 0;
    m_axi_bid = 0;
    repeat (5) @(negedge clk);
    rst_n = 1;
    repeat (3) @(negedge clk);

    $display("mon: clearing every histogram bin");
    for (int pol = 0; pol < Pols; pol++)
    for (int bin = 0; bin < 1024; bin++) hist_access(pol[0], bin, 1, count);

    $display("mon: sparse traffic, every sample counted");
    cfg.hist_enable = 1;
    beat_index = 0;
    for (int beat = 0; beat < 300; beat++) begin
      random_beat();
      // Hold values on a few bins, so the counts grow.
      for (int pol = 0; pol < Pols; pol++)
      for (int index = 0; index < P; index++) begin
        beat_buffer[pol][index].re = 12'(($urandom_range(3) - 2) * 128 + 5);
        beat_buffer[pol][index].im = 12'(($urandom_range(3) - 1) * 256 + 7);
      end
      @(negedge clk);
      cpr_valid = 1;
      cpr_symbol = beat_buffer;
      for (int pol = 0; pol < Pols; pol++) expected[pol][bin_of(beat_buffer[pol][beat_index%P])]++;
      beat_index++;
      @(negedge clk);
      cpr_valid = 0;
      repeat (2) @(negedge clk);
    end
    repeat (4) @(negedge clk);
    cfg.hist_freeze = 1;
    repeat (4) @(negedge clk);
    for (int pol = 0; pol < Pols; pol++)
    for (int bin = 0; bin < 1024; bin++) begin
      hist_access(pol[0], bin, 0, count);
      if (count != expected[pol][bin]) begin
        $error("pol %0d bin %0d: count %0d, expected %0d", pol, bin, count, expected[pol][bin]);
        errors++;
      end
      checks++;
    end

    $display("mon: reads and clears under full-rate traffic");
    cfg.hist_freeze = 0;
    fork
      begin
        for (int beat = 0; beat < 2000; beat++) begin
          random_beat();
          @(negedge clk);
          cpr_valid = 1;
          cpr_symbol = beat_buffer;
        end
        @(negedge clk);
        cpr_valid = 0;
      end
      begin
        int previous;
        for (int access = 0; access < 200; access++) begin
          automatic int bin = $urandom_range(1023);
          hist_access(0, bin, 0, previous);
          repeat ($urandom_range(6)) @(negedge clk);
          hist_access(0, bin, 0, count);
          check(count >= previous, "counts never fall without a clear");
        end
      end
    join
    cfg.hist_freeze = 1;
    repeat (4) @(negedge clk);
    hist_access(1, 77, 1, count);
    hist_access(1, 77, 0, count);
    check(count == 0, "a cleared bin reads zero while frozen");

    $display("mon: an accepted read completes across a soft reset");
    @(negedge clk);
    request.valid = 1;
    request.clear = 0;
    request.pol = 0;
    request.bin = 10'd5;
    ctl_dp_reset = 1;
    @(negedge clk);
    request.valid = 0;
    repeat (3) begin
      if (!response.valid) @(negedge clk);
    end
    check(response.valid, "response during soft reset");
    @(negedge clk);
    ctl_dp_reset = 0;

    $display("mon: saturation at 65535");
    for (int bin = 0; bin < 1024; bin++) hist_access(0, bin, 1, count);
    cfg.hist_freeze = 0;
    for (int pol = 0; pol < Pols; pol++)
    for (int index = 0; index < P; index++) begin
      beat_buffer[pol][index].re = 12'sd100;
      beat_buffer[pol][index].im = -12'sd300;
    end
    cpr_symbol = beat_buffer;
    for (int beat = 0; beat < 66000; beat++) begin
      @(negedge clk);
      cpr_valid = 1;
      @(negedge clk);
      cpr_valid = 0;
    end
    repeat (4) @(negedge clk);
    cfg.hist_freeze = 1;
    hist_access(0, bin_of(beat_buffer[0][0]), 0, count);
    check(count == 65535, $sformatf("count saturates at 65535 (read %0d)", count));

    $display("mon: SNR from the noise estimate");
    foreach (noise_points[point]) begin
      real expected_db;
      @(negedge clk);
      llr_status.noise_variance = 16'(noise_points[point]);
      llr_status.noise_valid = 1;
      @(negedge clk);
      llr_status.noise_valid = 0;
      repeat (6) @(negedge clk);
      expected_db = 10.0 * $log10(65536.0 / noise_points[point]);
      check((status.snr_db_q8 / 256.0 - expected_db) < 0.05
            && (expected_db - status.snr_db_q8 / 256.0) < 0.05,
            $sformatf("SNR %0.3f dB for noise %0d, expected %0.3f dB", status.snr_db_q8 / 256.0,
                      noise_points[point], expected_db));
    end

    $display("mon: capture of five beats across a 4 KB boundary");
    cfg.capture_tap = TapCpr;
    cfg.capture_beats = 7'd5;
    cfg.capture_address = 32'h0000_1FC0;
    @(negedge clk);
    ctrl.capture_start = 1;
    @(negedge clk);
    ctrl.capture_start = 0;
    captured.delete();
    for (int beat = 0; beat < 8; beat++) begin
      random_beat();
      @(negedge clk);
      cpr_valid = 1;
      cpr_symbol = beat_buffer;
      captured.push_back(beat_buffer);
      @(negedge clk);
      cpr_valid = 0;
    end
    while (!status.capture_done) @(negedge clk);
    check(!status.capture_error, "no capture error");
    repeat (10) @(negedge clk);
    check(status.capture_done && !status.capture_busy, "capture_done held after the drain");
    for (int beat = 0; beat < 5; beat++) begin
      logic [3*P*16-1:0] bits;
      bits = captured[beat];
      for (int byte_index = 0; byte_index < CprWords * 16; byte_index++) begin
        automatic int unsigned address = 32'h1FC0 + beat * CprWords * 16 + byte_index;
        check(memory.exists(address) && memory[address] == bits[8*byte_index+:8],
              $sformatf("captured byte at %h", address));
      end
    end

    $display("mon: capture of 64 ADC beats");
    memory.delete();
    cfg.capture_tap = TapAdc;
    cfg.capture_beats = 7'd0;
    cfg.capture_address = 32'h0001_0008;
    @(negedge clk);
    ctrl.capture_start = 1;
    @(negedge clk);
    ctrl.capture_start = 0;
    check(!status.capture_done, "capture_done cleared by the next start");
    for (int beat = 0; beat < 64; beat++) begin
      for (int lane = 0; lane < Lanes; lane++)
      for (int index = 0; index < S; index++) adc_sample[lane][index] = 8'(beat * 7 + lane * 3 + index);
      adc_valid = 1;
      @(negedge clk);
      adc_valid = $urandom_range(1);
      if (!adc_valid) @(negedge clk);
    end
    adc_valid = 0;
    while (!status.capture_done) @(negedge clk);
    for (int beat = 0; beat < 64; beat++) begin
      for (int lane = 0; lane < Lanes; lane++)
      for (int index = 0; index < S; index++) begin
        automatic int unsigned address = 32'h1_0000 + beat * AdcWords * 16 + (lane * S + index);
        check(memory.exists(address) && memory[address] == 8'(beat * 7 + lane * 3 + index),
              $sformatf("ADC byte at %h", address));
      end
    end

    $display("mon: write response error aborts the capture");
    cfg.capture_tap = TapCpr;
    cfg.capture_beats = 7'd20;
    error_next_burst = 1;
    @(negedge clk);
    ctrl.capture_start = 1;
    @(negedge clk);
    ctrl.capture_start = 0;
    fork
      begin
        for (int beat = 0; beat < 30; beat++) begin
          @(negedge clk);
          cpr_valid = 1;
        end
        @(negedge clk);
        cpr_valid = 0;
      end
      begin
        while (!status.capture_error) @(negedge clk);
      end
    join
    repeat (2) @(negedge clk);
    check(!status.capture_busy, "capture idle after an error");

    $display("mon: soft reset in the middle of a drain");
    cfg.capture_beats = 7'd40;
    ready_percent = 20;
    @(negedge clk);
    ctrl.capture_start = 1;
    @(negedge clk);
    ctrl.capture_start = 0;
    for (int beat = 0; beat < 40; beat++) begin
      @(negedge clk);
      cpr_valid = 1;
    end
    @(negedge clk);
    cpr_valid = 0;
    while (!(m_axi_wvalid && m_axi_wready)) @(negedge clk);
    ctl_dp_reset = 1;
    @(negedge clk);
    ctl_dp_reset = 0;
    repeat (400) @(negedge clk);
    check(!status.capture_busy, "capture abandoned after soft reset");
    check(!m_axi_awvalid && !m_axi_wvalid && !address_taken, "no burst left open");

    $display("mon: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
