// Top-level harness

module chd_top_harness
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16,
    parameter string FilePrefix = ""
);

  localparam int Samples = 2 * SymbolsPerBeat;

  // Register addresses
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegVersion = 16'h0004;
  localparam logic [15:0] RegControl = 16'h0008;
  localparam logic [15:0] RegMode = 16'h000C;
  localparam logic [15:0] RegCommand = 16'h0010;
  localparam logic [15:0] RegCdFixed = 16'h0014;
  localparam logic [15:0] RegSeqControl = 16'h0018;
  localparam logic [15:0] RegStatus = 16'h001C;
  localparam logic [15:0] RegIrqStatus = 16'h0020;
  localparam logic [15:0] RegCommitHold = 16'h0028;
  localparam logic [15:0] RegClockHold = 16'h0070;
  localparam logic [15:0] RegCdcControl = 16'h0200;
  localparam logic [15:0] RegCdcCentre = 16'h0210;
  localparam logic [15:0] RegCmaThreshold = 16'h005C;
  localparam logic [15:0] RegLosThreshold = 16'h0060;
  localparam logic [15:0] RegLosBeats = 16'h0064;
  localparam logic [15:0] RegStepBeats = 16'h0080;
  localparam logic [15:0] RegAcqBeats = 16'h0098;
  localparam logic [15:0] RegFeClipCountXi = 16'h01A0;
  localparam logic [15:0] RegFeGainXi = 16'h0104;
  localparam logic [15:0] RegFePower = 16'h01B0;
  localparam logic [15:0] RegFoeControl = 16'h0500;
  localparam logic [15:0] RegCdcStatus = 16'h020C;
  localparam logic [15:0] RegTrStatus = 16'h0308;
  localparam logic [15:0] RegTrOverflowCount = 16'h0314;
  localparam logic [15:0] RegTrSlipCount = 16'h0318;
  localparam logic [15:0] RegMimoControl = 16'h0400;
  localparam logic [15:0] RegMimoErrorPower = 16'h0410;
  localparam logic [15:0] RegMimoSingularityCount = 16'h0414;
  localparam logic [15:0] RegMimoRde = 16'h0418;
  localparam logic [15:0] RegMimoRecentre = 16'h041C;
  localparam logic [15:0] RegFoeNcoFreq = 16'h0504;
  localparam logic [15:0] RegFsyncStatus = 16'h0704;
  localparam logic [15:0] RegFsyncSlipCount = 16'h0708;
  localparam logic [15:0] RegFsyncPilotErrors = 16'h070C;
  localparam logic [15:0] RegFsyncPilots = 16'h0710;
  localparam logic [15:0] RegFsyncSfTag = 16'h0714;
  localparam logic [15:0] RegLlrNoise = 16'h0800;
  localparam logic [15:0] RegMonCapture = 16'h0900;
  localparam logic [15:0] RegMonCaptureAddress = 16'h0904;
  localparam logic [15:0] RegMonCommand = 16'h090C;
  localparam logic [15:0] RegMonStatus = 16'h0910;
  localparam logic [15:0] RegMonSnr = 16'h0914;
  localparam logic [15:0] RegMonInputSnr = 16'h091C;

  localparam int StepCdScan = 1;
  localparam int StepTrack = 6;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // Design under test
  logic adc_valid;
  adc_sample_t [Samples-1:0] adc_xi, adc_xq, adc_yi, adc_yq;
  logic fec_valid;
  llr_t [SymbolsPerBeat-1:0][Pols-1:0][3:0] fec_llr;
  logic [SymbolsPerBeat-1:0] fec_data_mask;
  logic fec_sf_start;
  mode_t fec_mode;
  logic s_axil_awvalid, s_axil_awready, s_axil_wvalid, s_axil_wready;
  logic s_axil_bvalid, s_axil_bready, s_axil_arvalid, s_axil_arready;
  logic s_axil_rvalid, s_axil_rready;
  logic [15:0] s_axil_awaddr, s_axil_araddr;
  logic [2:0] s_axil_awprot, s_axil_arprot;
  logic [31:0] s_axil_wdata, s_axil_rdata;
  logic [3:0] s_axil_wstrb;
  logic [1:0] s_axil_bresp, s_axil_rresp;
  logic m_axi_awvalid, m_axi_awready, m_axi_wvalid, m_axi_wready, m_axi_wlast;
  logic m_axi_bvalid, m_axi_bready;
  logic [3:0] m_axi_awid, m_axi_awcache, m_axi_bid;
  logic [31:0] m_axi_awaddr;
  logic [ 7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize, m_axi_awprot;
  logic [1:0] m_axi_awburst, m_axi_bresp;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic irq;

  chd_top #(.SymbolsPerBeat(SymbolsPerBeat)) dut (.*);

  chd_adc_player #(.Samples(Samples)) u_adc (.*);

  chd_llr_sink #(.SymbolsPerBeat(SymbolsPerBeat)) u_llr (.*);

  chd_axil_master u_axil (
      .clk,
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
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

  // Test results
  string data_dir;
  int checks = 0;
  int failures = 0;
  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = 200000;

  always @(posedge clk) cycle <= cycle + 1;

  // Print the equalizer's re-seeds and error powers as the steps are followed, when set
  bit watch_equalizer = 0;
  int watch_polls = 0;

  // Control port log
  int port_file = 0;
  logic [15:0] port_read_address = '0;
  logic [15:0] port_write_address = '0;
  logic [31:0] port_write_data = '0;
  logic [3:0] port_write_strobe = '0;
  logic port_irq = 1'b0;

  initial begin
    port_file = $fopen(own_path("axil.txt"), "w");
    if (port_file == 0)
      $display("harness: cannot open %s, no control port log", own_path("axil.txt"));
  end

  // Write every completed access and every interrupt change, sampled before the edge
  always @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) port_read_address <= s_axil_araddr;
    if (s_axil_awvalid && s_axil_awready) port_write_address <= s_axil_awaddr;
    if (s_axil_wvalid && s_axil_wready) begin
      port_write_data <= s_axil_wdata;
      port_write_strobe <= s_axil_wstrb;
    end
    if (port_file != 0 && s_axil_rvalid && s_axil_rready)
      $fwrite(port_file, "%0d R %h %h %0d\n", cycle, port_read_address, s_axil_rdata, s_axil_rresp);
    if (port_file != 0 && s_axil_bvalid && s_axil_bready)
      $fwrite(port_file, "%0d W %h %h %h %0d\n", cycle, port_write_address, port_write_data,
              port_write_strobe, s_axil_bresp);
    if (port_file != 0 && irq !== port_irq) begin
      $fwrite(port_file, "%0d I %b\n", cycle, irq);
      port_irq <= irq;
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle >= watchdog_limit) $fatal(1, "watchdog: no end after %0d cycles", watchdog_limit);
  end

  // Test plan cover points
  acq_step_t cover_step;
  logic [1:0] cover_llr_mode;
  logic cover_tracking;
  logic cover_soft_reset;
  logic cover_commit;
  logic cover_signal_lost;
  logic cover_clip;
  logic cover_carrier_slip;
  slip_t cover_timing_slip;
  logic cover_overflow;
  logic cover_aw_stall;
  logic cover_w_stall;
  logic cover_lost_q = 1'b0;
  logic [Lanes-1:0][CounterWidth-1:0] cover_clip_q = '0;
  counter_t cover_slips_q = '0;

  covergroup chain_cover;
    step: coverpoint cover_step {
      bins idle = {StepIdle};
      bins cd_scan = {StepCdScan};
      bins clock = {StepClock};
      bins cma = {StepCma};
      bins foe = {StepFoe};
      bins frame = {StepFrame};
      bins track = {StepTrack};
    }
    llr_mode: coverpoint cover_llr_mode {
      bins qpsk = {2'd0};
      bins qam = {2'd1};
      bins qpsk_differential = {2'd2};
    }
    soft_reset_in_lock: coverpoint cover_soft_reset {bins hit = {1'b1};}
    commit_in_lock: coverpoint cover_commit {bins hit = {1'b1};}
    signal_lost_in_lock: coverpoint cover_signal_lost {bins hit = {1'b1};}
    clip_in_lock: coverpoint cover_clip {bins hit = {1'b1};}
    carrier_slip_in_lock: coverpoint cover_carrier_slip {bins hit = {1'b1};}
    timing_slip_in_lock: coverpoint cover_timing_slip {
      bins advance = {SlipAdvance};
      bins retard = {SlipRetard};
    }
    gearbox_overflow: coverpoint cover_overflow {bins hit = {1'b1};}
    capture_address_stall: coverpoint cover_aw_stall {bins hit = {1'b1};}
    capture_data_stall: coverpoint cover_w_stall {bins hit = {1'b1};}
  endgroup

  chain_cover chain_cover_inst = new();

  // Skip sampling on unit netlists, where the sequencer's report inside
  // chd_ctl is gone
`ifndef CHD_GATE_NETLIST
  // Sample before the edge
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      cover_step = dut.u_ctl.seq_report.step;
      cover_tracking = cover_step == StepTrack;
      cover_llr_mode = fec_valid ? {dut.ctl_fsync_cfg.diff_decode, fec_mode} : 2'd3;
      cover_soft_reset = dut.ctl_dp_reset && dut.fsync_ctl_status.locked;
      cover_commit = dut.ctl_dp_commit.request && dut.fsync_ctl_status.locked;
      cover_signal_lost = dut.u_ctl.seq_report.signal_lost && !cover_lost_q
          && dut.fsync_ctl_status.locked;
      cover_clip = cover_tracking && (dut.fe_ctl_status.clip_count != cover_clip_q);
      cover_carrier_slip = cover_tracking && (dut.fsync_ctl_status.slip_count != cover_slips_q);
      cover_timing_slip = cover_tracking ? dut.tr_cdc_slip : SlipNone;
      cover_overflow = dut.tr_ctl_status.overflow;
      cover_aw_stall = m_axi_awvalid && !m_axi_awready;
      cover_w_stall = m_axi_wvalid && !m_axi_wready;
      chain_cover_inst.sample();
      cover_lost_q = dut.u_ctl.seq_report.signal_lost;
      cover_clip_q = dut.fe_ctl_status.clip_count;
      cover_slips_q = dut.fsync_ctl_status.slip_count;
    end
  end
`endif

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      failures++;
      $error("%s", what);
    end
  endtask

  function automatic string data_path(input string name);
    if (!$value$plusargs("data_dir=%s", data_dir)) data_dir = ".";
    return {data_dir, "/", name};
  endfunction

  // Name own output files
  function automatic string own_path(input string name);
    return data_path({FilePrefix, name});
  endfunction

  // Read a generator setting
  function automatic longint setting(input string key, input longint fallback);
    int file;
    string name;
    longint value;
    file = $fopen(data_path("settings.txt"), "r");
    if (file == 0) return fallback;
    while ($fscanf(
        file, "%s %d\n", name, value
    ) == 2) begin
      if (name == key) begin
        $fclose(file);
        return value;
      end
    end
    $fclose(file);
    return fallback;
  endfunction

  // Reset, return after edge 2
  task automatic hard_reset(input int cycles_low = 5);
    // Fall from 1 so that an asynchronous reset sees an edge in a two-state start
    if (rst_n !== 1'b0) rst_n = 1'b1;
    rst_n <= 1'b0;
    repeat (cycles_low) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic write(input logic [15:0] address, input logic [31:0] data);
    u_axil.write_ok(address, data);
  endtask

  task automatic read(input logic [15:0] address, output logic [31:0] data);
    u_axil.read_ok(address, data);
  endtask

  task automatic expect_read(input logic [15:0] address, input logic [31:0] mask,
                             input logic [31:0] expected, input string what);
    logic [31:0] data;
    read(address, data);
    check((data & mask) == (expected & mask), $sformatf(
          "%s: register %h reads %h, expected %h under mask %h", what, address, data, expected, mask
          ));
  endtask

  // Set up fixed dispersion
  task automatic setup_fixed_cd(input int cd_ps_nm, input mode_t mode, input bit diff_decode);
    int fe_gain = int'(setting("fe_gain", 256));
    logic [31:0] thresholds;
    logic [31:0] seq_control;
    logic [31:0] mimo_control;

    // Set the fine loop gains
    write(RegCdFixed, 32'(cd_ps_nm) & 32'hFFFF);
    write(RegMode, {30'b0, diff_decode, mode});
    for (int lane = 0; lane < Lanes; lane++) write(RegFeGainXi + 16'(4 * lane), 32'(fe_gain));
    write(RegFoeControl, 32'(setting("foe_control", 32'h0874)));
    if (setting("cdc_control", -1) >= 0) write(RegCdcControl, 32'(setting("cdc_control", 0)));
    if (setting("los_threshold", -1) >= 0) write(RegLosThreshold, 32'(setting("los_threshold", 0)));
    if (setting("los_beats", -1) >= 0) write(RegLosBeats, 32'(setting("los_beats", 0)));
    if (setting("clock_hold", -1) >= 0) write(RegClockHold, 32'(setting("clock_hold", 0)));
    // Override the CMA threshold
    if (setting("cma_threshold", -1) >= 0) begin
      read(RegCmaThreshold, thresholds);
      if (mode == Mode16qam) thresholds[31:16] = 16'(setting("cma_threshold", 0));
      else thresholds[15:0] = 16'(setting("cma_threshold", 0));
      write(RegCmaThreshold, thresholds);
    end
    // Set recentre_enable only when the test asks
    if (setting("recentre_enable", -1) >= 0) begin
      read(RegMimoControl, mimo_control);
      mimo_control[17] = setting("recentre_enable", 0) != 0;
      write(RegMimoControl, mimo_control);
    end
    write(RegCommand, 32'h1);

    // Keep rde_enable at its reset value unless the test sets it
    read(RegSeqControl, seq_control);
    seq_control[6:0] = 7'h33;
    if (setting("rde_enable", -1) >= 0) seq_control[8] = setting("rde_enable", 0) != 0;
    write(RegSeqControl, seq_control);
    write(RegCommand, 32'h2);
  endtask

  // Wait for frame lock
  task automatic wait_lock(input int max_beats, output bit locked);
    logic [31:0] status;
    int last_step = -1;
    locked = 0;
    while (u_adc.beats_played < max_beats && !u_adc.file_ended) begin
      repeat (64) @(posedge clk);
      read(RegStatus, status);
      if (int'(status[6:4]) != last_step) begin
        report_step_beats(last_step, "lasted");
        last_step = status[6:4];
        $display("[%0d] acquisition step %0d after %0d ADC beats", cycle, last_step,
                 u_adc.beats_played);
        report_equalizer(last_step, 1);
      end else begin
        report_equalizer(last_step, 0);
      end
      if (status[2]) begin
        locked = 1;
        break;
      end
      if ($test$plusargs("trace") && (cycle / 64) % 8 == 0) trace_loops();
    end
    if (!locked) report_step_beats(last_step, "held for");
  endtask

  // Print a step's beats
  task automatic report_step_beats(input int step, input string what);
    logic [31:0] value;
    if (step < StepCdScan || step > StepTrack) return;
    read(RegStepBeats + 16'(4 * (step - StepCdScan)), value);
    note($sformatf("step_%0d_beats", step), value);
    $display("[%0d] acquisition step %0d %s %0d beats", cycle, step, what, value);
  endtask

  // Print the re-seeds and error powers at a step change and every 16 polls
  task automatic report_equalizer(input int step, input bit changed);
    logic [31:0] count, error_power;
    if (!watch_equalizer) return;
    watch_polls = changed ? 0 : watch_polls + 1;
    if (!changed && watch_polls % 16 != 0) return;
    read(RegMimoSingularityCount, count);
    read(RegMimoErrorPower, error_power);
    $display("[%0d] step %0d at ADC beat %0d, MIMO_SINGULARITY_COUNT %0d, MIMO_ERROR_POWER %0d %0d",
             cycle, step, u_adc.beats_played, count[15:0], error_power[15:0], error_power[31:16]);
    if (changed && step == StepTrack) note("singularity_count_at_track", count[15:0]);
  endtask

  // Trace the loop states
  task automatic trace_loops();
    logic [31:0] tau, rate, slips, error_power, frequency, tr_status, controls, foe_status;
    read(16'h030C, tau);
    read(16'h0310, rate);
    read(RegTrSlipCount, slips);
    read(RegTrStatus, tr_status);
    read(RegMimoErrorPower, error_power);
    read(RegFoeNcoFreq, frequency);
    read(16'h0508, foe_status);
    read(16'h002C, controls);
    $display("[%0d] tau %0d rate %0d slips %0d tr_status %h error_power %0d %0d nco %0d", cycle,
             $signed(tau[11:0]), $signed(rate[23:0]), slips, tr_status, error_power[15:0],
             error_power[31:16], $signed(frequency[23:0]));
    $display("[%0d] seq_outputs %h foe_status %h", cycle, controls[11:0], foe_status[0]);
  endtask

  task automatic report_status();
    logic [31:0] value;
    read(RegStatus, value);
    $display("  STATUS %h (step %0d, frame_locked %0d)", value, value[6:4], value[2]);
    read(RegAcqBeats, value);
    $display("  ACQ_BEATS %0d", value);
    read(RegTrStatus, value);
    $display("  TR_STATUS %h", value);
    read(RegTrSlipCount, value);
    $display("  TR_SLIP_COUNT %0d", value);
    read(RegTrOverflowCount, value);
    $display("  TR_OVERFLOW_COUNT %0d", value);
    read(RegMimoErrorPower, value);
    $display("  MIMO_ERROR_POWER x %0d y %0d", value[15:0], value[31:16]);
    read(RegFoeNcoFreq, value);
    $display("  FOE_NCO_FREQ %0d", $signed(value[23:0]));
    read(RegFsyncStatus, value);
    $display("  FSYNC_STATUS %h", value);
    read(RegFsyncSlipCount, value);
    $display("  FSYNC_SLIP_COUNT %0d", value);
    read(RegFsyncPilotErrors, value);
    $display("  FSYNC_PILOT_ERROR_COUNT %0d", value);
    read(RegFsyncPilots, value);
    $display("  FSYNC_PILOT_COUNT %0d", value);
    read(RegLlrNoise, value);
    $display("  LLR_NOISE %h", value);
    read(RegMonSnr, value);
    $display("  MON_SNR %0.2f dB", real'(value[15:0]) / 256.0);
    read(RegMonInputSnr, value);
    $display("  MON_INPUT_SNR %0.2f dB", real'(value[15:0]) / 256.0);
    read(RegCdcStatus, value);
    $display("  CDC_STATUS %h", value);
  endtask

  // Reset, play the samples and start acquisition
  task automatic begin_chain(input chd_tb_pkg::pace_t pace);
    int cd_ps_nm = int'(setting("cd_ps_nm", 0));
    mode_t mode = mode_t'(setting("mode", 0));
    bit diff_decode = setting("diff_decode", 0) != 0;

    watchdog_limit = setting("watchdog_cycles", 400000);
    u_adc.open_files(data_path("adc.hex"), own_path("adc_log.txt"));
    u_llr.open_file(own_path("llr.txt"));
    u_llr.expect_mode(mode);
    u_adc.set_pace(pace, pace == chd_tb_pkg::PaceDuty ? 87 : 10);

    $display("[%0d] reset", cycle);
    hard_reset();
    $display("[%0d] dispersion fixed at %0d ps/nm, mode %0d, differential %0d", cycle, cd_ps_nm,
             mode, diff_decode);
    fork
      u_adc.play(1 << 30);
    join_none
    setup_fixed_cd(cd_ps_nm, mode, diff_decode);
  endtask

  // Start the chain
  task automatic start_chain(input chd_tb_pkg::pace_t pace, output bit locked);
    logic [31:0] status;
    int lock_beats = int'(setting("lock_beats", 4000));

    begin_chain(pace);
    wait_lock(lock_beats, locked);
    check(locked, $sformatf("no frame lock within %0d ADC beats", lock_beats));
    if (!locked) return;
    $display("[%0d] frame lock after %0d ADC beats", cycle, u_adc.beats_played);
    note("lock_beat", u_adc.beats_played);

    // Check the track step
    while (u_llr.beats == 0 && !u_adc.file_ended) @(posedge clk);
    read(RegStatus, status);
    check(status[2] && status[6:4] == StepTrack, $sformatf("LLR port valid with STATUS %h", status
          ));
  endtask

  // Follow the steps to the end of the file, from lock if locked
  task automatic follow_steps(input bit locked);
    logic [31:0] status, frequency, error_power;
    int step = locked ? StepTrack : -1;
    if (locked) begin
      read(RegFoeNcoFreq, frequency);
      note("track_nco_freq", $signed(frequency[23:0]));
      $display("[%0d] FOE_NCO_FREQ %0d in the first lock", cycle, $signed(frequency[23:0]));
    end
    while (!u_adc.file_ended) begin
      read(RegStatus, status);
      if (int'(status[6:4]) != step) begin
        read(RegFoeNcoFreq, frequency);
        read(RegMimoErrorPower, error_power);
        $display("[%0d] step %0d at ADC beat %0d, FOE_NCO_FREQ %0d, MIMO_ERROR_POWER %0d %0d",
                 cycle, status[6:4], u_adc.beats_played, $signed(frequency[23:0]),
                 error_power[15:0], error_power[31:16]);
        report_equalizer(status[6:4], 1);
        if (status[6:4] == StepTrack) begin
          note("track_beat", u_adc.beats_played);
          note("track_nco_freq", $signed(frequency[23:0]));
        end else if (step == StepTrack) begin
          note("track_end_beat", u_adc.beats_played);
        end
        step = status[6:4];
      end else begin
        report_equalizer(step, 0);
      end
      repeat (64) @(posedge clk);
    end
  endtask

  // Drain and check the chain
  task automatic end_chain();
    while (!u_adc.file_ended) @(posedge clk);
    u_adc.stop();
    repeat (4 * SymbolsPerBeat + 600) @(posedge clk);
    u_llr.close_file();
    u_adc.close_files();

    $display("[%0d] %0d ADC beats played, %0d LLR beats and %0d superframes received", cycle,
             u_adc.beats_played, u_llr.beats, u_llr.superframes);
    report_status();
    note("beats_played", u_adc.beats_played);
    check(u_llr.superframes >= 2, $sformatf(
          "%0d superframes received, at least 2 needed", u_llr.superframes));
    check(u_llr.mismatches == 0, $sformatf("%0d LLR framing mismatches", u_llr.mismatches));
    check(u_llr.checks > 0, "no LLR beat checked against the framing");
  endtask

  // Run the whole chain
  task automatic run_chain(input chd_tb_pkg::pace_t pace);
    bit locked;
    start_chain(pace, locked);
    end_chain();
  endtask

  // Wait for superframe starts
  task automatic wait_superframes(input int count);
    int target = u_llr.superframes + count;
    while (u_llr.superframes < target && !u_adc.file_ended) @(posedge clk);
  endtask

  // Poll FSYNC_SF_TAG until it names the superframe starting near an ADC beat
  task automatic wait_sf_tag(input int start_beat, output longint change_cycle,
                             output logic [31:0] tag, output bit found);
    int window = 8192 / SymbolsPerBeat / 4;
    logic [31:0] previous;
    longint read_cycle;
    found = 0;
    read(RegFsyncSfTag, previous);
    tag = previous;
    change_cycle = cycle;
    while (!u_adc.file_ended) begin
      read_cycle = cycle;
      read(RegFsyncSfTag, tag);
      if (tag == previous) continue;
      change_cycle = cycle;
      previous = tag;
      $display("[%0d] FSYNC_SF_TAG %h, input beat %0d, seen within %0d cycles", cycle, tag,
               tag[15:0], cycle - read_cycle);
      if (int'(tag[15:0]) > start_beat - window && int'(tag[15:0]) < start_beat + window) begin
        found = 1;
        break;
      end
    end
  endtask

  // Note a named value
  task automatic note(input string name, input longint value);
    int file = $fopen(own_path("notes.txt"), "a");
    $fwrite(file, "%s %0d\n", name, value);
    $fclose(file);
  endtask

  // Note a register value
  task automatic note_register(input string name, input logic [15:0] address);
    logic [31:0] value;
    read(address, value);
    note(name, value);
  endtask

  // Note the latest re-centre
  task automatic note_recentre(input string when);
    logic [31:0] value;
    read(RegMimoRecentre, value);
    note({"mimo_recentre_", when}, value);
    $display("[%0d] MIMO_RECENTRE at %s: shift_x %0d, shift_y %0d, recentre_count %0d", cycle, when,
             int'($signed(value[3:0])), int'($signed(value[7:4])), int'(value[23:8]));
  endtask

  // Pulse the soft reset
  task automatic soft_reset(input int cycles_held);
    write(RegControl, 32'h1);
    repeat (cycles_held) @(posedge clk);
    write(RegControl, 32'h0);
    u_llr.restart();
  endtask

  // Ring offset from a noise estimate
  function automatic int ring_offset(input logic [15:0] noise_variance);
    longint clamped = longint'(noise_variance);
    if (clamped < 36) clamped = 36;
    if (clamped > 3641) clamped = 3641;
    return int'((clamped * 1179640 + 32768) >> 16);
  endfunction

  // Read the rings and the estimate together
  task automatic read_rings(output logic [31:0] rings, output logic [31:0] noise);
    logic [31:0] first_noise;
    // Retry while a new estimate lands between the reads, which moves the offset a few
    // cycles after noise_variance
    for (int attempt = 0; attempt < 4; attempt++) begin
      read(RegLlrNoise, first_noise);
      read(RegMimoRde, rings);
      read(RegLlrNoise, noise);
      if (first_noise == noise && (!rings[2] || int'(rings[24:8]) == ring_offset(noise[15:0])))
        break;
    end
  endtask

  // RDE on a valid estimate
  function automatic bit rde_running(input logic [31:0] rings, input logic [31:0] noise);
    return rings[2:0] == 3'b111 && noise[17];
  endfunction

  // Wait for RDE on a valid estimate
  task automatic wait_rde(input int max_beats, input string since, output logic [31:0] rings,
                          output logic [31:0] noise);
    int start_beat = u_adc.beats_played;
    do begin
      repeat (16) @(posedge clk);
      read_rings(rings, noise);
    end while (!rde_running(
        rings, noise
    ) && u_adc.beats_played < start_beat + max_beats && !u_adc.file_ended);

    check(rde_running(rings, noise), $sformatf(
          "no RDE within %0d ADC beats of %s: MIMO_RDE %h, LLR_NOISE %h",
          max_beats,
          since,
          rings,
          noise
          ));
    if (rde_running(rings, noise))
      check(int'(rings[24:8]) == ring_offset(noise[15:0]), $sformatf(
            "ring offset %0d, %0d from noise_variance %0d",
            rings[24:8],
            ring_offset(
                noise[15:0]
            ),
            noise[15:0]
            ));
  endtask

  task automatic finish();
    $display("%0d checks, %0d failed", checks, failures);
    if (failures == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    if (port_file != 0) $fclose(port_file);
    port_file = 0;
    $finish;
  endtask

endmodule
