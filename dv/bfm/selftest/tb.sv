// Testbench self-test

module tb
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
);

  localparam int Samples = 2 * SymbolsPerBeat;
  localparam int BeatsPerSuperframe = SuperframeSymbols / SymbolsPerBeat;
  localparam int WatchdogCycles = 200000;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  string data_dir;
  int failures = 0;
  int checks = 0;

  // ADC lanes
  logic adc_valid;
  adc_sample_t [Samples-1:0] adc_xi, adc_xq, adc_yi, adc_yq;

  // LLR port
  logic fec_valid = 1'b0;
  llr_t [SymbolsPerBeat-1:0][Pols-1:0][3:0] fec_llr = '0;
  logic [SymbolsPerBeat-1:0] fec_data_mask = '0;
  logic fec_sf_start = 1'b0;
  mode_t fec_mode = ModeQpsk;

  // AXI4-Lite bus
  logic s_axil_awvalid, s_axil_awready, s_axil_wvalid, s_axil_wready;
  logic s_axil_bvalid, s_axil_bready, s_axil_arvalid, s_axil_arready;
  logic s_axil_rvalid, s_axil_rready;
  logic [15:0] s_axil_awaddr, s_axil_araddr;
  logic [2:0] s_axil_awprot, s_axil_arprot;
  logic [31:0] s_axil_wdata, s_axil_rdata;
  logic [3:0] s_axil_wstrb;
  logic [1:0] s_axil_bresp, s_axil_rresp;

  // AXI4 write bus
  logic m_axi_awvalid, m_axi_awready, m_axi_wvalid, m_axi_wready, m_axi_wlast;
  logic m_axi_bvalid, m_axi_bready;
  logic [3:0] m_axi_awid, m_axi_awcache, m_axi_bid;
  logic [31:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize, m_axi_awprot;
  logic [1:0] m_axi_awburst, m_axi_bresp;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;

  chd_adc_player #(.Samples(Samples)) u_adc (.*);

  chd_llr_sink #(.SymbolsPerBeat(SymbolsPerBeat)) u_llr (.*);

  chd_axil_master u_axil (
      .clk,
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr(s_axil_awaddr),
      .awprot(s_axil_awprot),
      .wvalid(s_axil_wvalid),
      .wready(s_axil_wready),
      .wdata(s_axil_wdata),
      .wstrb(s_axil_wstrb),
      .bvalid(s_axil_bvalid),
      .bready(s_axil_bready),
      .bresp(s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr(s_axil_araddr),
      .arprot(s_axil_arprot),
      .rvalid(s_axil_rvalid),
      .rready(s_axil_rready),
      .rdata(s_axil_rdata),
      .rresp(s_axil_rresp)
  );

  selftest_axil_slave u_slave (
      .clk,
      .rst_n,
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr(s_axil_awaddr),
      .wvalid(s_axil_wvalid),
      .wready(s_axil_wready),
      .wdata(s_axil_wdata),
      .wstrb(s_axil_wstrb),
      .bvalid(s_axil_bvalid),
      .bready(s_axil_bready),
      .bresp(s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr(s_axil_araddr),
      .rvalid(s_axil_rvalid),
      .rready(s_axil_rready),
      .rdata(s_axil_rdata),
      .rresp(s_axil_rresp)
  );

  selftest_axi_writer u_writer (
      .clk,
      .rst_n,
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot(m_axi_awprot),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .bresp(m_axi_bresp)
  );

  chd_axi_mem u_mem (
      .clk,
      .rst_n,
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp)
  );

  // Check loopback ports
  logic irq = 1'b0;
  chd_top_chk #(
      .SymbolsPerBeat(SymbolsPerBeat),
      .CheckResetRelease(0)
  ) u_chk (
      .*
  );

  // Record valid ADC beats
  int seen_file;
  always @(posedge clk) begin
    if (adc_valid && seen_file != 0) begin
      $fwrite(seen_file, "%h\n%h\n%h\n%h\n", adc_xi, adc_xq, adc_yi, adc_yq);
    end
  end

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      failures++;
      $error("selftest: %s", what);
    end
  endtask

  // Send framed LLR beats
  task automatic send_llr(input int beats, input int first_position);
    int position = first_position;
    for (int beat = 0; beat < beats; beat++) begin
      @(posedge clk);
      fec_valid <= 1'b1;
      fec_sf_start <= position == 0;
      fec_mode <= ModeQpsk;
      for (int symbol = 0; symbol < SymbolsPerBeat; symbol++) begin
        int index = position * SymbolsPerBeat + symbol;
        bit data = !(index < TrainingSymbols || index % PilotSpacing == 0);
        fec_data_mask[symbol] <= data;
        for (int pol = 0; pol < Pols; pol++) begin
          for (int bit_position = 0; bit_position < 4; bit_position++) begin
            int value = (beat * 7 + symbol * 5 + pol * 3 + bit_position) % 61 - 30;
            if (value == 0) value = 1;
            fec_llr[symbol][pol][bit_position] <= data && bit_position < 2 ? llr_t'(value) : '0;
          end
        end
      end
      position = (position + 1) % BeatsPerSuperframe;
      if (beat % 5 == 4) begin
        @(posedge clk);
        fec_valid <= 1'b0;
        fec_sf_start <= 1'b0;
      end
    end
    @(posedge clk);
    fec_valid <= 1'b0;
    fec_sf_start <= 1'b0;
  endtask

  // Cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "selftest: watchdog after %0d cycles", WatchdogCycles);
  end

  initial begin
    int duty_file;
    logic [31:0] data;
    logic [1:0] resp;

    rst_n <= 1'b0;
    if (!$value$plusargs("data_dir=%s", data_dir)) $fatal(1, "selftest: no +data_dir");
    seen_file = $fopen({data_dir, "/adc_seen.hex"}, "w");
    duty_file = $fopen({data_dir, "/adc_duty.txt"}, "w");
    u_adc.open_files({data_dir, "/adc.hex"}, {data_dir, "/adc_log.txt"});
    u_llr.open_file({data_dir, "/llr.txt"});
    u_llr.expect_mode(ModeQpsk);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Play at three paces
    $display("selftest: ADC player, every cycle");
    u_adc.set_pace(chd_tb_pkg::PaceEvery);
    u_adc.play(100);
    $fwrite(duty_file, "0 100 100 0\n");
    $display("selftest: ADC player, 87 %% duty");
    u_adc.set_pace(chd_tb_pkg::PaceDuty, 87);
    u_adc.play(100);
    $fwrite(duty_file, "100 200 87 2\n");
    $display("selftest: ADC player, random gaps");
    u_adc.set_pace(chd_tb_pkg::PaceGaps, 25);
    u_adc.play(100);
    $fwrite(duty_file, "200 300 75 12\n");
    u_adc.stop();
    @(posedge clk);
    check(u_adc.beats_played == 300, "player did not play 300 beats");
    u_adc.close_files();
    $fclose(duty_file);
    $fclose(seen_file);
    seen_file = 0;

    // Test register accesses
    $display("selftest: AXI4-Lite master");
    for (int index = 0; index < 7; index++) u_axil.write_ok(16'(4 * index), 32'h1234_0000 + index);
    u_axil.write(16'h0008, 32'hFFFF_FFFF, resp, 4'b0010);
    check(resp == 2'b00, "byte write refused");
    for (int index = 0; index < 8; index++) begin
      u_axil.read_ok(16'(4 * index), data);
      check(data == (index == 7 ? 32'hA000_0007 : index == 2 ? 32'h1234_FF02 : 32'h1234_0000 + index),
            $sformatf("register %0d reads %h", index, data));
    end
    u_axil.write(16'h001C, 32'h0, resp);
    check(resp == 2'b10, "write to the read-only word not refused");
    u_axil.read(16'h0040, data, resp);
    check(resp == 2'b10, "read past the registers not refused");

    // Test split transfers with held readies
    $display("selftest: AXI4-Lite master split transfers");
    u_axil.begin_split();
    u_axil.hold_rready = 1;
    fork
      for (int index = 0; index < 3; index++) u_axil.issue_read(16'(4 * index));
      repeat (20) @(posedge clk);
    join_any
    check(u_axil.reads_done == 0 && u_axil.reads.size() == 1 && s_axil_rvalid && !s_axil_rready,
          $sformatf("held R: %0d of %0d reads answered, rvalid %b, rready %b", u_axil.reads_done,
                    u_axil.reads.size(), s_axil_rvalid, s_axil_rready));
    u_axil.hold_rready = 0;
    wait fork;
    u_axil.wait_responses(3, 0);
    for (int index = 0; index < 3; index++) begin
      automatic chd_tb_pkg::transfer_t read = u_axil.reads[index];
      check(read.data == (index == 2 ? 32'h1234_FF02 : 32'h1234_0000 + index) && read.resp == 2'b00
            && read.handshake < read.valid && read.valid <= read.taken,
            $sformatf("split read %0d: data %h response %0d, cycles %0d %0d %0d", index, read.data,
                      read.resp, read.handshake, read.valid, read.taken));
    end
    check(u_axil.reads[0].taken - u_axil.reads[0].valid >= 15, $sformatf(
          "held R beat taken %0d cycles after it was valid", u_axil.reads[0].taken - u_axil.reads[0].valid));
    u_axil.hold_bready = 1;
    fork
      begin
        u_axil.issue_write(16'h000C, 32'h5555_0003);
        u_axil.issue_write(16'h001C, 32'h0);
      end
      repeat (20) @(posedge clk);
    join_any
    check(u_axil.writes_done == 0 && u_axil.writes.size() == 1 && s_axil_bvalid && !s_axil_bready,
          $sformatf("held B: %0d of %0d writes answered, bvalid %b, bready %b", u_axil.writes_done,
                    u_axil.writes.size(), s_axil_bvalid, s_axil_bready));
    u_axil.hold_bready = 0;
    wait fork;
    u_axil.end_split();
    check(u_axil.writes[0].resp == 2'b00 && u_axil.writes[1].resp == 2'b10, $sformatf(
          "split writes answered %0d and %0d", u_axil.writes[0].resp, u_axil.writes[1].resp));
    u_axil.read_ok(16'h000C, data);
    check(data == 32'h5555_0003, $sformatf("split write left %h", data));

    // Test memory slave bursts
    $display("selftest: AXI4 memory slave");
    u_mem.error_burst = 3;
    for (int index = 0; index < 8; index++) u_writer.burst(32'h1000 + 256 * index, 1 + 2 * index);
    repeat (100) @(posedge clk);
    check(u_writer.responses == 8, $sformatf("%0d responses for 8 bursts", u_writer.responses));
    check(u_writer.error_responses == 1, "error response not delivered once");
    for (int index = 0; index < 8; index++) begin
      for (int beat = 0; beat < 1 + 2 * index; beat++) begin
        automatic logic [31:0] address = 32'h1000 + 256 * index + 16 * beat;
        logic [31:0] word;
        for (int lane = 0; lane < 4; lane++) word[8*lane+:8] = u_mem.read_byte(address + lane);
        check(word == (address ^ 32'h5A5A_0000), $sformatf("memory at %h holds %h", address, word));
      end
    end
    check(!u_mem.byte_written(32'h1000 + 16), "memory written past a one-beat burst");
    check(u_mem.protocol_errors == 0, "memory slave saw protocol errors");

    // Test the LLR sink
    $display("selftest: LLR sink");
    send_llr(BeatsPerSuperframe + 20, 0);
    repeat (5) @(posedge clk);
    u_llr.close_file();
    check(u_llr.beats == BeatsPerSuperframe + 20, $sformatf("sink counted %0d beats", u_llr.beats));
    check(u_llr.superframes == 2, $sformatf("sink counted %0d superframes", u_llr.superframes));
    check(u_llr.mismatches == 0, "sink reported mismatches");
    check(u_llr.checks > 0, "sink checked no beat");

    $display("selftest: %0d checks, %0d failures", checks, failures);
    if (failures == 0 && checks > 0) $display("TEST PASSED");
    $finish;
  end

endmodule
