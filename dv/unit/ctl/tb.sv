// Control unit testbench

module tb
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
);

  localparam int P = SymbolsPerBeat;
  localparam int SuperframeBeats = SuperframeSymbols / P;
  localparam int PilotBeats = (PilotSpacing >= P) ? PilotSpacing / P : 1;
  localparam int PilotsPerBeat = (PilotSpacing >= P) ? Pols : Pols * P / PilotSpacing;
  localparam int SaturationCycles = 65536 / PilotsPerBeat * PilotBeats + 1000;
  localparam longint WatchdogCycles = 600000;
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] Slverr = 2'b10;
  localparam int Words = 16384;

  // Register addresses
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegControl = 16'h0008;
  localparam logic [15:0] RegMode = 16'h000C;
  localparam logic [15:0] RegCommand = 16'h0010;
  localparam logic [15:0] RegCdFixed = 16'h0014;
  localparam logic [15:0] RegSeqControl = 16'h0018;
  localparam logic [15:0] RegStatus = 16'h001C;
  localparam logic [15:0] RegIrqStatus = 16'h0020;
  localparam logic [15:0] RegIrqEnable = 16'h0024;
  localparam logic [15:0] RegCommitHold = 16'h0028;
  localparam logic [15:0] RegSeqOutputs = 16'h002C;
  localparam logic [15:0] RegSeqCd = 16'h0030;
  localparam logic [15:0] RegTimeoutCdScan = 16'h0040;
  localparam logic [15:0] RegTimeoutClock = 16'h0044;
  localparam logic [15:0] RegTimeoutCma = 16'h0048;
  localparam logic [15:0] RegSettleBeats = 16'h0054;
  localparam logic [15:0] RegIntegrateBeats = 16'h0058;
  localparam logic [15:0] RegCmaThreshold = 16'h005C;
  localparam logic [15:0] RegLosBeats = 16'h0064;
  localparam logic [15:0] RegLolWindow = 16'h0068;
  localparam logic [15:0] RegLolErrors = 16'h006C;
  localparam logic [15:0] RegClockHold = 16'h0070;
  localparam logic [15:0] RegStepBeatsClock = 16'h0084;
  localparam logic [15:0] RegStepBeatsCma = 16'h0088;
  localparam logic [15:0] RegFoeNcoFreq = 16'h0504;
  localparam logic [15:0] RegTimeoutCentre = 16'h0074;
  localparam logic [15:0] RegStepBeatsCentre = 16'h009C;
  localparam logic [15:0] RegCdcControl = 16'h0200;
  localparam logic [15:0] RegCdcCentre = 16'h0210;
  localparam logic [15:0] RegTrLoop = 16'h0300;
  localparam logic [15:0] RegFsyncControl = 16'h0700;
  localparam logic [15:0] RegFsyncPilotErrorCount = 16'h070C;
  localparam logic [15:0] RegFsyncPilotCount = 16'h0710;
  localparam logic [15:0] RegMonCapture = 16'h0900;
  localparam logic [15:0] RegMonHistControl = 16'h0908;
  localparam logic [15:0] RegHistX = 16'h1000;
  localparam logic [15:0] RegHistY = 16'h2000;

  // Steps and live-control patterns
  localparam int StepIdleValue = 0;
  localparam int StepCdScanValue = 1;
  localparam int StepClockValue = 2;
  localparam int StepCmaValue = 3;
  localparam int StepFoeValue = 4;
  localparam int StepFrameValue = 5;
  localparam int StepTrackValue = 6;
  localparam int StepCentreValue = 7;
  localparam logic [13:0] OutIdle = 14'h070A;
  localparam logic [13:0] OutRde = 14'h0020;
  localparam logic [13:0] OutSearch = 14'h1000;
  localparam logic [13:0] OutTrack = 14'h2000;

  // Timing hold limits
  localparam int MinClockHold = 1024;
  localparam int SlowestLockEdges = 3006;
  localparam int CoarseWindowBeats = 10;
  localparam int CmaRunBeats = 256;
  localparam int PullIn = 131072;
  localparam int ScanCoarse = 200;
  localparam int ScanFine = 20;
  localparam int ScanSpan = 100;
  // The hold ends at a tag update, up to one superframe early, so one more
  // superframe keeps a commit in flight for at least 512 beats
  localparam int TestCommitHold = (SuperframeBeats >= 512) ? 2 : 512 / SuperframeBeats + 1;

  logic clk = 1'b0;
  logic rst_n_raw = 1'b0;
  logic rst_n;
  longint unsigned cycle = 0;
  int errors = 0;
  int checks = 0;
  string data_dir;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test still running after %0d cycles", WatchdogCycles);
  end

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // DUT ports
  logic awvalid = 1'b0;
  logic awready;
  logic [15:0] awaddr = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic bvalid;
  logic bready = 1'b0;
  logic [1:0] bresp;
  logic arvalid = 1'b0;
  logic arready;
  logic [15:0] araddr = '0;
  logic rvalid;
  logic rready = 1'b0;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic irq;

  logic ctl_dp_reset;
  commit_t dp_commit;
  fe_cfg_t fe_cfg;
  cdc_cfg_t cdc_cfg;
  tr_cfg_t tr_cfg;
  mimo_cfg_t mimo_cfg;
  foe_cfg_t foe_cfg;
  cpr_cfg_t cpr_cfg;
  fsync_cfg_t fsync_cfg;
  llr_cfg_t llr_cfg;
  mon_cfg_t mon_cfg;
  fe_ctrl_t fe_ctrl;
  cdc_ctrl_t cdc_ctrl;
  tr_ctrl_t tr_ctrl;
  mimo_ctrl_t mimo_ctrl;
  foe_ctrl_t foe_ctrl;
  cpr_ctrl_t cpr_ctrl;
  fsync_ctrl_t fsync_ctrl;
  llr_ctrl_t llr_ctrl;
  logic ring_clear_seen = 1'b0;

  // Note every cycle of ring clear
  always @(posedge clk) begin
    if (llr_ctrl.ring_clear) ring_clear_seen <= 1'b1;
  end
  mon_ctrl_t mon_ctrl;
  hist_request_t hist_request;
  hist_response_t hist_response = '0;

  fe_status_t fe_status = '0;
  beat_number_t fe_in_beat = '0;
  cdc_status_t cdc_status = '0;
  tr_status_t tr_status = '0;
  mimo_status_t mimo_status = '0;
  foe_status_t foe_status = '0;
  cpr_status_t cpr_status = '0;
  fsync_status_t fsync_status = '0;
  llr_status_t llr_status = '0;
  llr_ring_t llr_ring = '0;
  mon_status_t mon_status = '0;

  chd_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n_raw),
      .rst_sync_n(rst_n)
  );

  chd_ctl #(
      .SymbolsPerBeat(P)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axil_awvalid       (awvalid),
      .s_axil_awready       (awready),
      .s_axil_awaddr        (awaddr),
      .s_axil_awprot        (3'd0),
      .s_axil_wvalid        (wvalid),
      .s_axil_wready        (wready),
      .s_axil_wdata         (wdata),
      .s_axil_wstrb         (wstrb),
      .s_axil_bvalid        (bvalid),
      .s_axil_bready        (bready),
      .s_axil_bresp         (bresp),
      .s_axil_arvalid       (arvalid),
      .s_axil_arready       (arready),
      .s_axil_araddr        (araddr),
      .s_axil_arprot        (3'd0),
      .s_axil_rvalid        (rvalid),
      .s_axil_rready        (rready),
      .s_axil_rdata         (rdata),
      .s_axil_rresp         (rresp),
      .irq                  (irq),
      .ctl_dp_reset         (ctl_dp_reset),
      .ctl_dp_commit        (dp_commit),
      .ctl_fe_cfg           (fe_cfg),
      .ctl_cdc_cfg          (cdc_cfg),
      .ctl_tr_cfg           (tr_cfg),
      .ctl_mimo_cfg         (mimo_cfg),
      .ctl_foe_cfg          (foe_cfg),
      .ctl_cpr_cfg          (cpr_cfg),
      .ctl_fsync_cfg        (fsync_cfg),
      .ctl_llr_cfg          (llr_cfg),
      .ctl_mon_cfg          (mon_cfg),
      .ctl_fe_ctrl          (fe_ctrl),
      .ctl_cdc_ctrl         (cdc_ctrl),
      .ctl_tr_ctrl          (tr_ctrl),
      .ctl_mimo_ctrl        (mimo_ctrl),
      .ctl_foe_ctrl         (foe_ctrl),
      .ctl_cpr_ctrl         (cpr_ctrl),
      .ctl_fsync_ctrl       (fsync_ctrl),
      .ctl_llr_ctrl         (llr_ctrl),
      .ctl_mon_ctrl         (mon_ctrl),
      .ctl_mon_hist_request (hist_request),
      .mon_ctl_hist_response(hist_response),
      .fe_ctl_status        (fe_status),
      .fe_ctl_in_beat       (fe_in_beat),
      .cdc_ctl_status       (cdc_status),
      .tr_ctl_status        (tr_status),
      .mimo_ctl_status      (mimo_status),
      .foe_ctl_status       (foe_status),
      .cpr_ctl_status       (cpr_status),
      .fsync_ctl_status     (fsync_status),
      .llr_ctl_status       (llr_status),
      .llr_ctl_ring         (llr_ring),
      .mon_ctl_status       (mon_status)
  );

  // Pack live controls
  logic [13:0] seq_outputs;
  assign seq_outputs = {
    cdc_ctrl.centre_track,
    cdc_ctrl.centre_search,
    llr_ctrl.frame_locked,
    fsync_ctrl.search_restart,
    cpr_ctrl.loop_reset,
    foe_ctrl.loop_reset,
    foe_ctrl.fine_enable,
    foe_ctrl.coarse_load,
    mimo_ctrl.rde_enable,
    mimo_ctrl.update_enable,
    mimo_ctrl.tap_reset,
    tr_ctrl.rate_preload,
    tr_ctrl.loop_reset,
    tr_ctrl.loop_enable
  };

  // Register model

  typedef struct packed {
    mimo_cfg_t mimo;
    fsync_cfg_t fsync;
    tr_cfg_t tr;
  } cfg_set_snapshot_t;
  int trace_unused[$];

  bit mapped[Words];
  logic [31:0] rw_mask[Words];
  logic [31:0] ro_mask[Words];
  logic [31:0] wo_mask[Words];
  logic [31:0] w1c_mask[Words];
  logic [31:0] reset_value[Words];
  logic [31:0] model[Words];
  logic [15:0] mapped_list[$];

  task automatic load_registers();
    int fd;
    int address;
    int high;
    int low;
    logic [31:0] reset;
    logic [31:0] mask;
    string access;
    string name;
    string field;
    int word;
    for (int index = 0; index < Words; index++) begin
      mapped[index] = 1'b0;
      rw_mask[index] = '0;
      ro_mask[index] = '0;
      wo_mask[index] = '0;
      w1c_mask[index] = '0;
      reset_value[index] = '0;
    end
    fd = $fopen({data_dir, "/regs.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/regs.txt", data_dir);
    while ($fscanf(
        fd, "%h %d %d %s %h %s %s", address, high, low, access, reset, name, field
    ) == 7) begin
      word = address >> 2;
      mask = 32'((64'd1 << (high - low + 1)) - 1) << low;
      if (!mapped[word]) mapped_list.push_back(16'(address));
      mapped[word] = 1'b1;
      case (access)
        "RW", "RW-S": rw_mask[word] |= mask;
        "RO": ro_mask[word] |= mask;
        "WO": wo_mask[word] |= mask;
        "W1C": w1c_mask[word] |= mask;
        default: $fatal(1, "unknown access type %s", access);
      endcase
      reset_value[word] |= (reset << low) & mask;
    end
    $fclose(fd);
    if (mapped_list.size() < 50) $fatal(1, "register table too short (%0d)", mapped_list.size());
    $display("tb: %0d registers read from the specification table", mapped_list.size());
  endtask

  task automatic model_reset();
    for (int word = 0; word < Words; word++) model[word] = reset_value[word] & rw_mask[word];
  endtask

  function automatic bit is_hist(input logic [15:0] address);
    return (address[15:12] == 4'h1) || (address[15:12] == 4'h2);
  endfunction

  function automatic bit is_dynamic(input logic [15:0] address);
    return (address == RegStatus) || (address == RegIrqStatus) || (address == RegSeqOutputs)
        || (address == RegSeqCd) || ((address >= 16'h0080) && (address <= 16'h009C));
  endfunction

  // Status before the read
  fe_status_t fe_before;
  cdc_status_t cdc_before;
  tr_status_t tr_before;
  mimo_status_t mimo_before;
  foe_status_t foe_before;
  cpr_status_t cpr_before;
  fsync_status_t fsync_before;
  llr_status_t llr_before;
  llr_ring_t ring_before;
  mon_status_t mon_before;

  // Place live status fields
  function automatic logic [31:0] expected_status(input logic [15:0] address);
    logic [31:0] value;
    fe_status_t fe_status = fe_before;
    cdc_status_t cdc_status = cdc_before;
    tr_status_t tr_status = tr_before;
    mimo_status_t mimo_status = mimo_before;
    foe_status_t foe_status = foe_before;
    cpr_status_t cpr_status = cpr_before;
    fsync_status_t fsync_status = fsync_before;
    llr_status_t llr_status = llr_before;
    llr_ring_t llr_ring = ring_before;
    mon_status_t mon_status = mon_before;
    value = '0;
    case (address)
      16'h0000: value = 32'h4348_4453;
      16'h0004: value = {8'd1, 8'd0, 16'(P)};
      16'h01A0: value = 32'(fe_status.clip_count[0]);
      16'h01A4: value = 32'(fe_status.clip_count[1]);
      16'h01A8: value = 32'(fe_status.clip_count[2]);
      16'h01AC: value = 32'(fe_status.clip_count[3]);
      16'h01B0: value = {fe_status.power_valid, 7'd0, fe_status.power};
      16'h020C: begin
        value[15:0] = cdc_status.cd_active;
        value[16] = cdc_status.coef_busy;
        value[23:20] = cdc_status.fft_saturated;
      end
      16'h0210: value = {23'd0, cdc_status.centre_done, cdc_status.centre};
      16'h0304: value = {tr_status.metric_valid, 7'd0, tr_status.metric};
      16'h0308: value = {30'd0, tr_status.overflow, tr_status.locked};
      16'h030C: value = 32'(tr_status.tau) & 32'hFFF;
      16'h0310: value = 32'(tr_status.rate) & 32'hFF_FFFF;
      16'h0314: value = 32'(tr_status.overflow_count);
      16'h0318: value = 32'(tr_status.slip_count);
      16'h040C: begin
        value[11:0]  = mimo_status.tap.re;
        value[27:16] = mimo_status.tap.im;
      end
      16'h0410: value = {mimo_status.error_power[1], mimo_status.error_power[0]};
      16'h0414: value = 32'(mimo_status.singularity_count);
      16'h0418: value = {7'd0, mimo_status.ring_offset, 5'd0, mimo_status.ring_valid, mimo_status.rde};
      16'h041C: value = {8'd0, mimo_status.recentre_count, mimo_status.recentre_shift};
      16'h0504: value = 32'(foe_status.nco_freq) & 32'hFF_FFFF;
      16'h0508: value = 32'(foe_status.coarse_done);
      16'h0600: value = 32'(cpr_status.phase_slope) & 32'hFFFF;
      16'h0704: begin
        value[0]   = fsync_status.locked;
        value[1]   = fsync_status.word_found;
        value[2]   = fsync_status.swapped;
        value[5:4] = fsync_status.quadrant_x;
        value[7:6] = fsync_status.quadrant_y;
        value[8]   = fsync_status.singularity;
        value[9]   = fsync_status.sf_tag_valid;
      end
      16'h0708: value = 32'(fsync_status.slip_count);
      16'h070C: value = 32'(fsync_status.pilot_error_count);
      16'h0710: value = 32'(fsync_status.pilot_count);
      16'h0714: value = {fsync_status.sf_out_beat, fsync_status.sf_in_beat};
      16'h0800: value = {14'd0, llr_ring.valid, llr_status.noise_valid, llr_status.noise_variance};
      16'h0910:
      value = {29'd0, mon_status.capture_error, mon_status.capture_done, mon_status.capture_busy};
      16'h0914: value = 32'(mon_status.snr_db_q8);
      16'h0918: value = 32'(mon_status.pilot_bit_errors);
      16'h091C: value = 32'(mon_status.input_snr_db_q8);
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic bit refused(input logic [15:0] address, input logic [31:0] value);
    case (address)
      RegCdFixed: return ($signed(value[15:0]) > 2600) || ($signed(value[15:0]) < -2600);
      RegSeqControl: return (value[6:4] < 1) || (value[6:4] > 5);
      RegIntegrateBeats: return value[15:0] == 0;
      RegCommitHold: return value[7:0] == 0;
      RegMonCapture: return (value[2:0] > 4) || (value[14:8] == 0) || (value[14:8] > 64);
      RegMonHistControl: return value[5:4] > 1;
      default: return 1'b0;
    endcase
  endfunction

  // Model a performed write
  function automatic bit model_write(input logic [15:0] address, input logic [31:0] data,
                                     input logic [3:0] strobe);
    int word = address[15:2];
    logic [31:0] strobe_mask;
    logic [31:0] merged;
    if (!mapped[word]) return 1'b1;
    if ((rw_mask[word] | wo_mask[word] | w1c_mask[word]) == '0) return 1'b1;
    for (int index = 0; index < 4; index++) strobe_mask[8*index+:8] = {8{strobe[index]}};
    merged = ((model[word] & ~strobe_mask) | (data & strobe_mask)) & rw_mask[word];
    if (refused({address[15:2], 2'b00}, merged)) return 1'b1;
    model[word] = merged;
    return 1'b0;
  endfunction

  // AXI4-Lite master, random stalls

  logic [15:0] aw_queue[$];
  logic [35:0] w_queue[$];
  logic [15:0] ar_queue[$];
  int stall_percent = 30;
  bit driver_enable = 1'b1;
  bit aw_fire = 1'b0;
  bit w_fire = 1'b0;
  bit ar_fire = 1'b0;

  always @(posedge clk) begin
    aw_fire <= awvalid && awready;
    w_fire  <= wvalid && wready;
    ar_fire <= arvalid && arready;
  end

  always @(negedge clk) begin
    if (driver_enable) begin
      if (awvalid && aw_fire) awvalid = 1'b0;
      if (!awvalid && (aw_queue.size() > 0) && ($urandom_range(99) >= stall_percent)) begin
        awaddr  = aw_queue.pop_front();
        awvalid = 1'b1;
      end
      if (wvalid && w_fire) wvalid = 1'b0;
      if (!wvalid && (w_queue.size() > 0) && ($urandom_range(99) >= stall_percent)) begin
        {wstrb, wdata} = w_queue.pop_front();
        wvalid = 1'b1;
      end
      if (arvalid && ar_fire) arvalid = 1'b0;
      if (!arvalid && (ar_queue.size() > 0) && ($urandom_range(99) >= stall_percent)) begin
        araddr  = ar_queue.pop_front();
        arvalid = 1'b1;
      end
      bready = ($urandom_range(99) >= stall_percent);
      rready = ($urandom_range(99) >= stall_percent);
    end
  end

  // Monitor the port. A write or read is performed at the edge that loads its response.

  logic [15:0] monitor_aw[$];
  logic [35:0] monitor_w[$];
  logic [15:0] monitor_ar[$];
  bit b_valid_before = 1'b0;
  bit b_ready_before = 1'b0;
  bit r_valid_before = 1'b0;
  bit r_ready_before = 1'b0;
  logic [13:0] outputs_before = '0;
  logic track_before = 1'b0;
  bit model_enable = 1'b0;
  bit check_dynamic = 1'b0;
  bit check_step_outputs = 1'b0;
  int writes_issued = 0;
  int writes_done = 0;
  int reads_issued = 0;
  int reads_done = 0;
  logic [1:0] write_resp_log[int];
  logic [31:0] read_data_log[int];
  logic [1:0] read_resp_log[int];
  longint unsigned write_edge_log[int];
  longint unsigned read_edge_log[int];

  function automatic bit outputs_allowed(input int step, input logic [13:0] outputs);
    logic [13:0] rde;
    logic [13:0] track;
    rde   = (mimo_cfg.mode == Mode16qam && model[RegSeqControl[15:2]][8]) ? OutRde : 14'h0000;
    track = cdc_cfg.centre_enable ? OutTrack : 14'h0000;
    case (step)
      StepIdleValue, StepCdScanValue: return outputs == OutIdle;
      StepCentreValue: return outputs inside {OutIdle, OutIdle | OutSearch};
      StepClockValue: return outputs inside {OutIdle, 12'h70C, 12'h709};
      StepCmaValue: return outputs inside {12'h709, 12'h711};
      StepFoeValue:
      return (outputs == (12'h711 | rde)) || (outputs == (12'h651 | rde))
          || (outputs == (12'h611 | rde)) || (outputs == (12'h491 | rde));
      StepFrameValue:
      return (outputs == (14'h0491 | track | rde)) || (outputs == (14'h0091 | track | rde));
      StepTrackValue: return outputs == (14'h0891 | track | rde);
      default: return 1'b0;
    endcase
  endfunction

  always @(posedge clk) begin
    bit read_loaded;
    bit write_loaded;
    logic [15:0] address;
    logic [31:0] data;
    logic [3:0] strobe;
    logic [31:0] expected;
    int word;
    bit expect_error;
    if (!rst_n) begin
      monitor_aw.delete();
      monitor_w.delete();
      monitor_ar.delete();
      b_valid_before = 1'b0;
      r_valid_before = 1'b0;
    end else begin
      read_loaded  = rvalid && (!r_valid_before || r_ready_before);
      write_loaded = bvalid && (!b_valid_before || b_ready_before);

      // Reads first: a read sees the value before a write at the same edge
      if (read_loaded) begin
        address = monitor_ar.pop_front();
        address[1:0] = 2'b00;
        word = address[15:2];
        read_data_log[reads_done] = rdata;
        read_resp_log[reads_done] = rresp;
        read_edge_log[reads_done] = cycle - 1;
        reads_done++;
        if (model_enable && !is_hist(address)) begin
          if (!mapped[word]) begin
            check(rresp == Slverr && rdata == '0, $sformatf(
                  "read %h unmapped: resp %0d data %h", address, rresp, rdata));
          end else if (!is_dynamic(address) || check_dynamic) begin
            expected = (model[word] & rw_mask[word]) | (expected_status(address) & ro_mask[word]);
            check(rresp == Okay && rdata == expected, $sformatf(
                  "read %h: got %h resp %0d, expected %h", address, rdata, rresp, expected));
          end
        end
        if (check_step_outputs && address == RegStatus) begin
          check(outputs_allowed(int'(rdata[6:4]), outputs_before), $sformatf(
                "step %0d with live controls %h", rdata[6:4], outputs_before));
          check(
              track_before == (int'(rdata[6:4]) inside {StepFoeValue, StepFrameValue,
                                                           StepTrackValue}),
              $sformatf("step %0d with chd_mimo's track at %0d", rdata[6:4], track_before));
        end
        if (check_step_outputs && address == RegSeqOutputs) begin
          check(rdata == 32'(outputs_before), $sformatf(
                "SEQ_OUTPUTS %h against controls %h", rdata, outputs_before));
        end
      end

      if (write_loaded) begin
        address = monitor_aw.pop_front();
        address[1:0] = 2'b00;
        {strobe, data} = monitor_w.pop_front();
        write_resp_log[writes_done] = bresp;
        write_edge_log[writes_done] = cycle - 1;
        writes_done++;
        if (model_enable && !is_hist(address)) begin
          expect_error = model_write(address, data, strobe);
          check(bresp == (expect_error ? Slverr : Okay), $sformatf(
                "write %h to %h strobe %b: resp %0d, expected %0d",
                data,
                address,
                strobe,
                bresp,
                expect_error ? Slverr : Okay
                ));
        end
      end

      if (awvalid && awready) monitor_aw.push_back(awaddr);
      if (wvalid && wready) monitor_w.push_back({wstrb, wdata});
      if (arvalid && arready) monitor_ar.push_back(araddr);
      b_valid_before = bvalid;
      b_ready_before = bready;
      r_valid_before = rvalid;
      r_ready_before = rready;
    end
    outputs_before = seq_outputs;
    track_before = mimo_ctrl.track;
    fe_before = fe_status;
    cdc_before = cdc_status;
    tr_before = tr_status;
    mimo_before = mimo_status;
    foe_before = foe_status;
    cpr_before = cpr_status;
    fsync_before = fsync_status;
    llr_before = llr_status;
    ring_before = llr_ring;
    mon_before = mon_status;
  end

  // Issue transactions
  task automatic post_write(input logic [15:0] address, input logic [31:0] data,
                            input logic [3:0] strobe = 4'hF);
    aw_queue.push_back(address);
    w_queue.push_back({strobe, data});
    writes_issued++;
  endtask

  task automatic post_read(input logic [15:0] address);
    ar_queue.push_back(address);
    reads_issued++;
  endtask

  task automatic write_reg(input logic [15:0] address, input logic [31:0] data,
                           output logic [1:0] resp, input logic [3:0] strobe = 4'hF);
    int ticket = writes_issued;
    post_write(address, data, strobe);
    wait (writes_done > ticket);
    resp = write_resp_log[ticket];
  endtask

  task automatic write_ok(input logic [15:0] address, input logic [31:0] data);
    logic [1:0] resp;
    write_reg(address, data, resp);
    check(resp == Okay, $sformatf("write %h to %h answered %0d", data, address, resp));
  endtask

  task automatic read_reg(input logic [15:0] address, output logic [31:0] data,
                          output logic [1:0] resp);
    int ticket = reads_issued;
    post_read(address);
    wait (reads_done > ticket);
    data = read_data_log[ticket];
    resp = read_resp_log[ticket];
  endtask

  task automatic read_value(input logic [15:0] address, output logic [31:0] data);
    logic [1:0] resp;
    read_reg(address, data, resp);
    check(resp == Okay, $sformatf("read %h answered %0d", address, resp));
  endtask

  task automatic drain();
    wait ((writes_done == writes_issued) && (reads_done == reads_issued));
    repeat (2) @(posedge clk);
  endtask

  // Drive a write request by hand
  task automatic present_write(input logic [15:0] address, input logic [31:0] data);
    awvalid = 1'b1;
    awaddr  = address;
    wvalid  = 1'b1;
    wdata   = data;
    wstrb   = 4'hF;
    bready  = 1'b1;
  endtask

  // Stop the driver and request a write at the next falling edge
  task automatic hold_write(input logic [15:0] address, input logic [31:0] data);
    drain();
    driver_enable = 1'b0;
    @(negedge clk);
    present_write(address, data);
  endtask

  // Histogram responder

  logic [15:0] hist_counts[2][1024];
  bit hist_mute = 1'b0;
  bit hist_late = 1'b0;
  int hist_countdown = -1;
  hist_request_t hist_held;
  int hist_requests = 0;

  always @(posedge clk) begin
    hist_response <= '0;
    if (hist_countdown == 0) begin
      hist_response <= '{valid: 1'b1, count: hist_counts[hist_held.pol][hist_held.bin]};
      if (hist_held.clear) hist_counts[hist_held.pol][hist_held.bin] = '0;
    end
    if (hist_countdown >= 0) hist_countdown--;
    if (hist_request.valid) begin
      hist_requests++;
      check(hist_countdown < 0, "histogram request while one is outstanding");
      hist_held = hist_request;
      hist_countdown = hist_mute ? -1 : (hist_late ? 40 : $urandom_range(6));
    end
  end

  // Model unit status

  bit plant_enable = 1'b0;
  bit signal_on = 1'b1;
  bit tr_allow = 1'b1;
  bit mimo_allow = 1'b1;
  bit fsync_allow = 1'b1;
  bit pilot_errors_on = 1'b0;
  int beat_percent = 100;
  logic [15:0] mimo_converged_power = 16'h0100;
  int mimo_converge_count[2] = '{20, 20};
  int mimo_spike_at = -1;
  int mimo_spike_beats_list[2] = '{1, 100};
  int mimo_spike_beats = 0;
  int foe_coarse_freq = 0;
  int foe_drift = 0;
  int foe_drift_cycles = 0;
  int foe_fine_cycles = 0;
  logic [15:0] mimo_open_power = 16'h8000;
  int cd_true = 1234;
  cd_t plant_cd = '0;
  int coef_timer = 0;
  int tr_count = 0;
  int mimo_count = 0;
  int foe_count = -1;
  int fsync_count = 0;
  int out_beat = 0;
  int fe_lead = 0;
  bit centre_allow = 1'b1;
  bit search_before = 1'b0;
  int centre_beats = 0;
  int search_starts = 0;

  function automatic counter_t saturating_add(input counter_t count, input logic [7:0] increment);
    return (int'(count) + int'(increment) > 16'hFFFF) ? 16'hFFFF : count + 16'(increment);
  endfunction

  function automatic metric_t metric_of(input int cd);
    int distance = (cd > cd_true) ? cd - cd_true : cd_true - cd;
    return (distance >= 2048) ? '0 : metric_t'(24'h40_0000 - distance * 2048);
  endfunction

  always @(negedge clk) begin
    if (plant_enable) begin
      fe_status.power_valid = ($urandom_range(99) < beat_percent);
      fe_status.power = signal_on ? 24'h01_0000 : 24'h00_0010;

      if (cdc_ctrl.cd_ps_nm != plant_cd) begin
        plant_cd   = cdc_ctrl.cd_ps_nm;
        coef_timer = 4;
      end
      cdc_status.coef_busy = (coef_timer != 0);
      if (coef_timer != 0) coef_timer--;
      else cdc_status.cd_active = plant_cd;

      // Step the centre search
      if (cdc_ctrl.centre_search && !search_before) begin
        centre_beats = 0;
        search_starts++;
        cdc_status.centre = '0;
        cdc_status.centre_done = 1'b0;
      end else if (cdc_ctrl.centre_search && centre_allow && fe_status.power_valid
          && !cdc_status.centre_done) begin
        centre_beats++;
        if (centre_beats % 4 == 0) cdc_status.centre = cdc_status.centre + 1'b1;
        cdc_status.centre_done = (centre_beats >= 12);
      end
      search_before = cdc_ctrl.centre_search;

      tr_status.metric = metric_of(plant_cd);
      tr_status.metric_valid = 1'b1;
      if (tr_ctrl.loop_reset) tr_count = 0;
      else if (tr_ctrl.loop_enable) tr_count++;
      tr_status.locked = tr_allow && (tr_count >= 20);

      if (mimo_ctrl.tap_reset) mimo_count = 0;
      else if (mimo_ctrl.update_enable) mimo_count++;
      for (int pol = 0; pol < 2; pol++) begin
        mimo_status.error_power[pol] = mimo_ctrl.tap_reset ? 16'hFFFF
            : ((mimo_allow && mimo_count >= mimo_converge_count[pol]) ? mimo_converged_power
            : mimo_open_power);
      end

      // Lift both outputs above the threshold for a while
      if (!mimo_ctrl.tap_reset && (mimo_spike_at >= 0) && (mimo_count >= mimo_spike_at)
          && (mimo_count < mimo_spike_at + mimo_spike_beats))
        mimo_status.error_power = {2{mimo_open_power}};

      // Restart the coarse window
      if (foe_ctrl.loop_reset) foe_count = -1;
      else if (foe_ctrl.coarse_load) foe_count = 0;
      else if ((foe_count >= 0) && (foe_count < CoarseWindowBeats) && fe_status.power_valid)
        foe_count++;
      foe_status.coarse_done = (foe_count >= CoarseWindowBeats);

      // Load the coarse estimate, then move the fine loop by the drift
      if (foe_ctrl.loop_reset) begin
        foe_fine_cycles = 0;
        foe_status.nco_freq = '0;
      end else if (foe_status.coarse_done) begin
        if (foe_ctrl.fine_enable) foe_fine_cycles++;
        foe_status.nco_freq = freq_t'(foe_coarse_freq
            + ((foe_fine_cycles > foe_drift_cycles) ? foe_drift : 0));
      end

      if (fsync_ctrl.search_restart) fsync_count = 0;
      else fsync_count++;
      fsync_status.locked = fsync_allow && (fsync_count >= 30);
      out_beat++;
      fsync_status.sf_out_beat = 16'((out_beat / SuperframeBeats + 4) * SuperframeBeats);
      fsync_status.sf_in_beat = fsync_status.sf_out_beat + 16'd7;
      fsync_status.sf_tag_valid = fsync_status.locked;
      fe_in_beat = 16'(out_beat + 7 + fe_lead);

      // Count pilots, saturating
      fsync_status.pilot_increment = '0;
      fsync_status.pilot_error_increment = '0;
      if (fsync_status.locked && (out_beat % PilotBeats == 0)) begin
        fsync_status.pilot_increment = 8'(PilotsPerBeat);
        if (pilot_errors_on) fsync_status.pilot_error_increment = 8'(PilotsPerBeat);
      end
      fsync_status.pilot_count =
          saturating_add(fsync_status.pilot_count, fsync_status.pilot_increment);
      fsync_status.pilot_error_count =
          saturating_add(fsync_status.pilot_error_count, fsync_status.pilot_error_increment);
    end
  end

  // Monitor hold and coarse load

  int hold_beats = 0;
  bit hold_from_rise = 1'b0;
  int preload_hold_beats = -1;
  bit preload_hold_from_rise = 1'b0;
  int preload_count = 0;
  longint unsigned preload_cycle = 0;
  longint unsigned enable_cycle = 0;
  int coarse_load_count = 0;
  bit coarse_done_seen = 1'b0;
  bit reset_before = 1'b0;
  bit enable_before = 1'b0;
  bit preload_before = 1'b0;
  bit coarse_load_before = 1'b0;
  bit fine_before = 1'b0;

  always @(posedge clk) begin
    int hold_now;
    if (rst_n && plant_enable && !ctl_dp_reset) begin
      hold_now = int'(model[RegClockHold[15:2]][15:0]);

      // Count hold beats
      if (tr_ctrl.loop_reset && !reset_before) begin
        hold_beats = 0;
        hold_from_rise = 1'b1;
      end
      if (tr_ctrl.loop_reset && fe_status.power_valid && !cdc_status.coef_busy) hold_beats++;

      // Check preload against hold
      if (tr_ctrl.rate_preload) begin
        check(!preload_before, "rate_preload high for two cycles");
        check(!tr_ctrl.loop_enable && !tr_ctrl.loop_reset, $sformatf(
              "rate_preload with loop_enable %0d loop_reset %0d",
              int'(tr_ctrl.loop_enable),
              int'(tr_ctrl.loop_reset)
              ));
        check(reset_before, "rate_preload without a hold before it");
        if (model_enable) begin
          check(hold_beats >= hold_now - 1, $sformatf(
                "rate_preload after %0d held beats, CLOCK_HOLD is %0d", hold_beats, hold_now));
        end
        preload_hold_beats = hold_beats;
        preload_hold_from_rise = hold_from_rise;
        preload_count++;
        preload_cycle = cycle;
      end
      if (tr_ctrl.loop_enable && !enable_before) begin
        check(preload_before, "loop_enable rose without a rate_preload in the cycle before");
        enable_cycle = cycle;
      end

      // Check coarse load pulse
      if (foe_ctrl.coarse_load) begin
        check(!coarse_load_before, "coarse_load high for two cycles");
        coarse_load_count++;
        coarse_done_seen = 1'b0;
      end
      if (foe_status.coarse_done) coarse_done_seen = 1'b1;
      if (foe_ctrl.fine_enable && !fine_before) begin
        check(coarse_done_seen, "fine loop enabled before coarse_done");
      end
    end
    if (!tr_ctrl.loop_reset) hold_from_rise = 1'b0;
    reset_before = tr_ctrl.loop_reset;
    enable_before = tr_ctrl.loop_enable;
    preload_before = tr_ctrl.rate_preload;
    coarse_load_before = foe_ctrl.coarse_load;
    fine_before = foe_ctrl.fine_enable;
  end

  // Test helpers

  task automatic hard_reset();
    rst_n_raw = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n_raw = 1'b1;
    wait (rst_n);
    @(posedge clk);
    model_reset();
  endtask

  task automatic quiet_status();
    fe_status = '0;
    cdc_status = '0;
    tr_status = '0;
    mimo_status = '0;
    foe_status = '0;
    cpr_status = '0;
    fsync_status = '0;
    llr_status = '0;
    llr_ring = '0;
    mon_status = '0;
  endtask

  task automatic random_status();
    fe_status = fe_status_t'({$urandom, $urandom, $urandom});
    cdc_status = cdc_status_t'($urandom);
    tr_status = tr_status_t'({$urandom, $urandom, $urandom, $urandom});
    mimo_status = mimo_status_t'({$urandom, $urandom, $urandom});
    foe_status = foe_status_t'($urandom);
    cpr_status = cpr_status_t'($urandom);
    fsync_status =
        fsync_status_t'($bits(fsync_status_t)'({$urandom, $urandom, $urandom, $urandom}));
    llr_status = llr_status_t'($urandom);
    llr_ring = llr_ring_t'($urandom);
    mon_status = mon_status_t'({$urandom, $urandom});

    // Clear beats and events
    fe_status.power_valid = 1'b0;
    cdc_status.fft_saturated = '0;
    tr_status.overflow = 1'b0;
    tr_status.overflow_count = '0;
    mimo_status.singularity_count = '0;
    fsync_status.singularity = 1'b0;
    fsync_status.slip_count = '0;
    fsync_status.pilot_increment = '0;
    fsync_status.pilot_error_increment = '0;
    mon_status.capture_done = 1'b0;
    mon_status.capture_error = 1'b0;
  endtask

  function automatic logic [15:0] random_address();
    int choice = $urandom_range(99);
    if (choice < 70) return mapped_list[$urandom_range(mapped_list.size()-1)];
    if (choice < 80)
      return mapped_list[$urandom_range(mapped_list.size()-1)] | 16'($urandom_range(3));
    if (choice < 90) return 16'($urandom_range(16'h0FFC)) & 16'hFFFC;
    return 16'h3000 + (16'($urandom) & 16'hCFFC);
  endfunction

  function automatic logic [31:0] random_data(input logic [15:0] address);
    case ($urandom_range(
        3
    ))
      0: return $urandom;
      1: return 32'($urandom_range(127));
      2: return 32'(16'(int'($urandom_range(5400)) - 2700));
      default: return model[address[15:2]] ^ (32'd1 << $urandom_range(31));
    endcase
  endfunction

  task automatic wait_step(input int step, input int limit, input string what);
    logic [31:0] value;
    int waited = 0;
    do begin
      read_value(RegStatus, value);
      waited++;
    end while ((int'(value[6:4]) != step) && (waited < limit));
    check(int'(value[6:4]) == step, $sformatf("%s: step %0d, expected %0d", what, value[6:4], step
          ));
  endtask

  // Trace visited steps
  task automatic trace_steps(input int last, input int limit, output int trace[$]);
    logic [31:0] value;
    int step;
    trace.delete();
    for (int poll = 0; poll < limit; poll++) begin
      read_value(RegStatus, value);
      step = int'(value[6:4]);
      if ((trace.size() == 0) || (trace[$] != step)) trace.push_back(step);
      if (step == last) break;
    end
  endtask

  function automatic string trace_text(input int trace[$]);
    string text = "";
    foreach (trace[index]) text = {text, $sformatf("%0d ", trace[index])};
    return text;
  endfunction

  // Check the steps visited, against one path or either of two
  task automatic check_path(input int trace[$], input string what, input string path,
                            input string other = "");
    check(trace_text(trace) == path || (other != "" && trace_text(trace) == other), $sformatf(
          "%s %s", what, trace_text(trace)));
  endtask

  task automatic check_reached(input int trace[$], input int step, input string what);
    check(trace[$] == step, $sformatf("%s %s", what, trace_text(trace)));
  endtask

  task automatic stop_sequencer(input logic [31:0] control);
    write_ok(RegSeqControl, control);
    wait_step(StepIdleValue, 50, "sequencer disabled");
  endtask

  // Commit a mode from idle and start the sequencer again
  task automatic restart_in_mode(input logic [31:0] mode);
    stop_sequencer(32'h32);
    write_ok(RegMode, mode);
    write_ok(RegCommand, 32'h1);
    write_ok(RegSeqControl, 32'h33);
  endtask

  task automatic report(input string name, input int failures);
    $display("tb: %s %s", name, (errors == failures) ? "passed" : "FAILED");
  endtask

  // Expect the CD scan result
  function automatic int expected_scan_cd(input int integrate);
    longint best_sum = -1;
    int best = -2600;
    int start;
    int stop;
    for (int cd = -2600; cd <= 2600; cd += ScanCoarse) begin
      longint sum = longint'(integrate) * longint'(metric_of(cd) >> 8);
      if (sum > best_sum) begin
        best_sum = sum;
        best = cd;
      end
    end
    start = (best - ScanSpan < -2600) ? -2600 : best - ScanSpan;
    stop = (best + ScanSpan > 2600) ? 2600 : best + ScanSpan;
    best_sum = -1;
    for (int cd = start; cd <= stop; cd += ScanFine) begin
      longint sum = longint'(integrate) * longint'(metric_of(cd) >> 8);
      if (sum > best_sum) begin
        best_sum = sum;
        best = cd;
      end
    end
    return best;
  endfunction

  // Test scenarios

  task automatic scenario_reset_values();
    logic [31:0] value;
    logic [1:0] resp;
    int failures = errors;
    $display("tb: reset values of %0d registers", mapped_list.size());
    foreach (mapped_list[index]) begin
      logic [15:0] address = mapped_list[index];
      int word = address[15:2];
      logic [31:0] expected;
      read_reg(address, value, resp);
      expected = (reset_value[word] & (rw_mask[word] | w1c_mask[word])) |
          (expected_status(address) & ro_mask[word]);
      // The sequencer leaves its idle step for centring in the first cycle after reset
      if (address == RegStatus) expected = 32'(StepCentreValue) << 4;
      if (address == RegSeqOutputs) expected = 32'(OutIdle);
      check(resp == Okay && value == expected, $sformatf(
            "reset value of %h: got %h resp %0d, expected %h", address, value, resp, expected));
    end
    for (int word = 0; word < 32; word++) begin
      read_reg(16'h0120 + 16'(4 * word), value, resp);
      check(value == ((word % 8 == 3) ? 32'd256 : 32'd0), $sformatf(
            "skew tap %0d reset %h", word, value));
    end
    report("reset values", failures);
  endtask

  bit random_safe = 1'b0;

  task automatic scenario_random_traffic(input int count);
    int failures = errors;
    $display("tb: %0d random accesses with stalls on every channel", count);
    model_enable = 1'b1;

    // Write and read every register
    foreach (mapped_list[index]) begin
      logic [15:0] address = mapped_list[index];
      if (random_safe && address < 16'h0100) continue;
      post_write(address, random_data(address), 4'hF);
      post_read(address);
    end
    drain();
    fork
      for (int index = 0; index < count; index++) begin
        logic [15:0] address = random_address();
        if (random_safe && address < 16'h0100) address = 16'h0400;
        post_write(address, random_data(address), 4'($urandom_range(15)));
        if ($urandom_range(3) == 0) wait (writes_issued - writes_done < 3);
        else wait (writes_issued == writes_done);
      end
      for (int index = 0; index < count; index++) begin
        post_read(random_address());
        if ($urandom_range(3) == 0) wait (reads_issued - reads_done < 3);
        else wait (reads_issued == reads_done);
      end
    join
    drain();
    foreach (mapped_list[index]) post_read(mapped_list[index]);
    drain();
    report("random traffic", failures);
  endtask

  task automatic scenario_refused_writes();
    logic [31:0] value;
    logic [1:0] resp;
    int failures = errors;
    $display("tb: refused writes leave registers unchanged");
    write_ok(RegCdFixed, 32'd100);
    write_reg(RegCdFixed, 32'd2601, resp);
    check(resp == Slverr, "CD 2601 not refused");
    write_reg(RegCdFixed, 32'hFFFF_F5D7, resp);
    check(resp == Slverr, "CD -2601 not refused");
    write_reg(RegCdFixed, 32'h0000_0B00, resp, 4'b0010);
    check(resp == Slverr, "CD 0x0B64 by strobe not refused");
    read_value(RegCdFixed, value);
    check(value == 32'd100, $sformatf("CD after refusals %h", value));
    write_ok(RegCdFixed, 32'hFFFF_F5D8);
    read_value(RegCdFixed, value);
    check(value == 32'h0000_F5D8, $sformatf("CD -2600 read %h", value));
    for (int step = 0; step < 8; step++) begin
      if (step inside {[1 : 5]}) continue;
      write_reg(RegSeqControl, (32'(step) << 4) | 32'h1, resp);
      check(resp == Slverr, $sformatf("relock step %0d not refused", step));
    end
    write_reg(RegIntegrateBeats, 32'd0, resp);
    check(resp == Slverr, "INTEGRATE_BEATS 0 not refused");
    write_reg(RegCommitHold, 32'd0, resp);
    check(resp == Slverr, "COMMIT_HOLD 0 not refused");
    write_reg(RegMonCapture, 32'h0000_4005, resp);
    check(resp == Slverr, "capture tap 5 not refused");
    write_reg(RegMonCapture, 32'h0000_4100, resp);
    check(resp == Slverr, "capture beats 65 not refused");
    write_reg(RegMonHistControl, 32'h0000_0020, resp);
    check(resp == Slverr, "hist source 2 not refused");
    write_reg(RegId, 32'h0, resp);
    check(resp == Slverr, "write to ID not refused");
    write_reg(16'h0C00, 32'h0, resp);
    check(resp == Slverr, "unmapped write not refused");
    read_reg(16'h3004, value, resp);
    check(resp == Slverr && value == '0, "unmapped read not refused");
    drain();
    report("refused writes", failures);
  endtask

  task automatic scenario_same_cycle();
    logic [31:0] old_value;
    int failures = errors;
    int write_ticket;
    int read_ticket;
    $display("tb: read and write of one register in the same cycle");
    stall_percent = 0;
    drain();
    read_value(RegLosBeats, old_value);
    write_ticket = writes_issued;
    read_ticket  = reads_issued;
    @(negedge clk);
    post_write(RegLosBeats, old_value + 32'd5);
    post_read(RegLosBeats);
    drain();
    check(write_edge_log[write_ticket] == read_edge_log[read_ticket], $sformatf(
          "write performed at %0d, read at %0d",
          write_edge_log[write_ticket],
          read_edge_log[read_ticket]
          ));
    check(read_data_log[read_ticket] == old_value, $sformatf(
          "same-edge read returned %h, expected the old %h", read_data_log[read_ticket], old_value
          ));
    read_value(RegLosBeats, old_value);
    check(old_value == model[RegLosBeats[15:2]], "write not applied");

    // Different registers in one cycle
    write_ticket = writes_issued;
    read_ticket  = reads_issued;
    @(negedge clk);
    post_write(RegLolErrors, 32'd77);
    post_read(RegLolWindow);
    drain();
    check(write_edge_log[write_ticket] == read_edge_log[read_ticket],
          "different registers not performed together");
    stall_percent = 30;
    report("same-cycle access", failures);
  endtask

  task automatic scenario_histogram();
    logic [31:0] value;
    logic [1:0] resp;
    int failures = errors;
    int read_ticket;
    int write_ticket;
    longint unsigned start;
    $display("tb: histogram window reads, clears and time-out");
    foreach (hist_counts[pol, bin]) hist_counts[pol][bin] = 16'($urandom);
    for (int index = 0; index < 40; index++) begin
      int pol = $urandom_range(1);
      int bin = $urandom_range(1023);
      logic [15:0] address = (pol ? RegHistY : RegHistX) + 16'(4 * bin);
      logic [15:0] expected = hist_counts[pol][bin];
      read_reg(address, value, resp);
      check(resp == Okay && value == {16'd0, expected}, $sformatf(
            "hist %0d/%0d read %h, expected %h", pol, bin, value, expected));
      if (index % 4 == 0) begin
        write_reg(address, $urandom, resp, 4'($urandom_range(1, 15)));
        check(resp == Okay && hist_counts[pol][bin] == '0, "hist clear failed");
        read_value(address, value);
        check(value == 0, "hist bin not zero after clear");
      end
    end

    // Read and clear together
    hist_counts[1][5] = 16'd1234;
    stall_percent = 0;
    drain();
    read_ticket  = reads_issued;
    write_ticket = writes_issued;
    @(negedge clk);
    post_write(RegHistY + 16'd20, 32'h0);
    post_read(RegHistY + 16'd20);
    drain();
    check(read_data_log[read_ticket] == 32'd1234, $sformatf(
          "read with clear returned %h", read_data_log[read_ticket]));
    check(write_resp_log[write_ticket] == Okay && hist_counts[1][5] == 0, "clear with read failed");

    // Write with no strobes
    hist_counts[0][9] = 16'd99;
    write_reg(RegHistX + 16'd36, 32'h0, resp, 4'b0000);
    check(resp == Okay && hist_counts[0][9] == 16'd99, "strobeless hist write cleared the bin");

    // Check SLVERR on no answer
    hist_mute = 1'b1;
    start = cycle;
    read_reg(RegHistX, value, resp);
    check(resp == Slverr && value == 0, "unanswered hist read not SLVERR");
    check(cycle - start <= 32 + 8, $sformatf("hist time-out took %0d cycles", cycle - start));
    write_reg(RegHistX, 32'h0, resp);
    check(resp == Slverr, "unanswered hist clear not SLVERR");
    hist_mute = 1'b0;
    repeat (4) @(posedge clk);
    hist_countdown = -1;

    // Check a late answer
    hist_late = 1'b1;
    read_reg(RegHistX + 16'd8, value, resp);
    check(resp == Slverr, "hist read answered after the time limit not SLVERR");
    hist_late = 1'b0;
    hist_counts[0][3] = 16'h0ABC;
    read_reg(RegHistX + 16'd12, value, resp);
    check(resp == Okay && value == 32'h0ABC, $sformatf(
          "hist read after a late answer returned %h resp %0d", value, resp));
    read_value(16'h0000, value);
    check(value == 32'h4348_4453, "register read after hist time-out");
    stall_percent = 30;
    report("histogram", failures);
  endtask

  // Histogram port order

  int hist_order[$];
  longint unsigned hist_order_edge[$];
  longint unsigned aw_take_edge = 0;
  longint unsigned w_take_edge = 0;
  longint unsigned ar_take_edge = 0;

  always @(posedge clk) begin
    if (hist_request.valid) begin
      hist_order.push_back(int'(hist_request.clear));
      hist_order_edge.push_back(cycle - 1);
    end
    if (awvalid && awready) aw_take_edge = cycle;
    if (wvalid && wready) w_take_edge = cycle;
    if (arvalid && arready) ar_take_edge = cycle;
  end

  // Hold a request by hand until it is taken
  task automatic hand_read(input logic [15:0] address);
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = address;
    reads_issued++;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
  endtask

  task automatic hand_write(input logic [15:0] address, input logic [31:0] data);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = address;
    wvalid  = 1'b1;
    wdata   = data;
    wstrb   = 4'hF;
    writes_issued++;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (awvalid && awready) aw_done = 1'b1;
      if (wvalid && wready) w_done = 1'b1;
      @(negedge clk);
      if (aw_done) awvalid = 1'b0;
      if (w_done) wvalid = 1'b0;
    end
  endtask

  task automatic scenario_histogram_order();
    int failures = errors;
    int write_ticket;
    int read_ticket;
    int clear_position;
    int reads_between;
    longint unsigned waiting_edge;
    longint unsigned start;
    $display("tb: histogram clear behind a stream of histogram reads");
    foreach (hist_counts[pol, bin]) hist_counts[pol][bin] = 16'(bin + 1);
    stall_percent = 0;
    drain();
    hist_order.delete();
    hist_order_edge.delete();
    write_ticket = writes_issued;
    for (int index = 0; index < 12; index++) post_read(RegHistX + 16'(4 * index));
    repeat (3) @(posedge clk);
    post_write(RegHistY + 16'd40, 32'h0);
    drain();
    waiting_edge = (aw_take_edge > w_take_edge) ? aw_take_edge : w_take_edge;
    clear_position = -1;
    reads_between = 0;
    foreach (hist_order[index]) begin
      if (hist_order[index] == 1 && clear_position < 0) clear_position = index;
      if (hist_order[index] == 0 && clear_position < 0 && hist_order_edge[index] > waiting_edge)
        reads_between++;
    end
    $display("tb: clear sent as request %0d of %0d, %0d reads sent after it was waiting",
             clear_position, hist_order.size(), reads_between);
    check(clear_position >= 0, "clear never sent to the histogram");
    check(reads_between <= 1, $sformatf("%0d reads passed a waiting clear", reads_between));
    check(hist_order.size() - clear_position - 1 >= 2, "clear sent only after the read stream");
    check(write_resp_log[write_ticket] == Okay && hist_counts[1][10] == 0, "clear failed");

    $display("tb: histogram clear behind a read whose data is held");
    driver_enable = 1'b0;
    read_ticket = reads_issued;
    write_ticket = writes_issued;
    @(negedge clk);
    rready = 1'b0;
    bready = 1'b1;
    start = cycle;
    hand_read(RegHistX + 16'd4);
    hand_read(RegHistX + 16'd8);
    hand_write(RegHistY + 16'd12, 32'h0);
    waiting_edge = (aw_take_edge > w_take_edge) ? aw_take_edge : w_take_edge;
    wait (writes_done > write_ticket || cycle > waiting_edge + 40);
    check(writes_done > write_ticket && write_edge_log[write_ticket] <= waiting_edge + 12,
          $sformatf("clear with read data held answered %0s",
                    (writes_done > write_ticket)
                        ? $sformatf("%0d cycles after its handshakes",
                                    write_edge_log[write_ticket] - waiting_edge)
                        : "not within 40 cycles"));
    check(reads_done == read_ticket + 1, "second read performed with the read data held");
    while (cycle < start + 200) @(negedge clk);
    rready = 1'b1;
    wait (reads_done == read_ticket + 2 && writes_done == write_ticket + 1);
    check(read_data_log[read_ticket] == 32'd2 && read_data_log[read_ticket+1] == 32'd3,
          "reads behind held data returned wrong counts");
    check(write_resp_log[write_ticket] == Okay && hist_counts[1][3] == 0,
          "clear behind held read data failed");

    $display("tb: histogram read behind a clear whose response is held");
    repeat (2) @(posedge clk);
    @(negedge clk);
    bready = 1'b0;
    read_ticket = reads_issued;
    write_ticket = writes_issued;
    start = cycle;
    hand_write(RegHistX + 16'd16, 32'h0);
    hand_write(RegHistX + 16'd20, 32'h0);
    hand_read(RegHistY + 16'd24);
    wait (reads_done > read_ticket || cycle > ar_take_edge + 40);
    check(reads_done > read_ticket && read_edge_log[read_ticket] <= ar_take_edge + 12,
          "read behind a held clear response not answered within 12 cycles");
    check(writes_done == write_ticket + 1, "second clear performed with its response slot held");
    while (cycle < start + 200) @(negedge clk);
    bready = 1'b1;
    wait (reads_done > read_ticket && writes_done == write_ticket + 2);
    check(read_data_log[read_ticket] == 32'd7, "read behind a held clear returned a wrong count");
    check(write_resp_log[write_ticket] == Okay && write_resp_log[write_ticket+1] == Okay
          && hist_counts[0][4] == 0 && hist_counts[0][5] == 0, "clears behind held response failed");

    @(negedge clk);
    driver_enable = 1'b1;
    stall_percent = 30;
    drain();
    report("histogram order", failures);
  endtask

  task automatic scenario_interrupt();
    logic [31:0] value;
    int failures = errors;
    $display("tb: interrupt sources, enables and write-one-to-clear");
    model_enable = 1'b0;
    write_ok(RegIrqStatus, 32'h1FF);
    for (int source = 0; source < 9; source++) begin
      if (source inside {2, 3, 8}) continue;
      @(negedge clk);
      case (source)
        0: cdc_status.fft_saturated[$urandom_range(3)] = 1'b1;
        1: tr_status.overflow_count++;
        4: mimo_status.singularity_count++;
        5: fsync_status.slip_count++;
        6: mon_status.capture_done = 1'b1;
        7: mon_status.capture_error = 1'b1;
        default: ;
      endcase
      repeat (3) @(posedge clk);
      read_value(RegIrqStatus, value);
      check(value == (32'd1 << source), $sformatf("source %0d set status %h", source, value));
      check(!irq, $sformatf("irq high with source %0d disabled", source));
      write_ok(RegIrqEnable, 32'd1 << source);
      @(posedge clk);
      check(irq, $sformatf("irq low with source %0d enabled", source));
      write_ok(RegIrqStatus, 32'd1 << source);
      @(posedge clk);
      check(!irq, $sformatf("irq high after clearing source %0d", source));
      read_value(RegIrqStatus, value);
      check(value == 0, $sformatf("source %0d status %h after clear", source, value));
      write_ok(RegIrqEnable, 32'd0);
    end

    // Check falling flags raise nothing
    @(negedge clk);
    cdc_status.fft_saturated = '0;
    mon_status.capture_done  = 1'b0;
    mon_status.capture_error = 1'b0;
    tr_status.overflow_count = '0;
    fsync_status.slip_count  = '0;
    repeat (4) @(posedge clk);
    read_value(RegIrqStatus, value);
    check(value == 0, $sformatf("status %h after falling flags", value));

    // Check event wins over clear
    write_ok(RegIrqEnable, 32'h020);
    fork
      begin
        repeat (60) begin
          @(negedge clk);
          fsync_status.slip_count++;
        end
      end
      begin
        repeat (10) @(posedge clk);
        write_ok(RegIrqStatus, 32'h020);
        read_value(RegIrqStatus, value);
        check(value[5], "clear won over a new event in the same cycle");
        check(irq, "irq dropped while the event continued");
      end
    join
    repeat (4) @(posedge clk);
    write_ok(RegIrqStatus, 32'h020);
    read_value(RegIrqStatus, value);
    check(value == 0, "clear after the events stopped");

    // Land an event on clear
    fsync_status.slip_count++;
    repeat (4) @(posedge clk);
    read_value(RegIrqStatus, value);
    check(value == 32'h020, "slip event before the timed clear");
    for (int lands = 0; lands < 2; lands++) begin
      int ticket;
      hold_write(RegIrqStatus, 32'h020);
      if (lands == 1) fsync_status.slip_count++;
      ticket = writes_issued;
      writes_issued++;
      @(posedge clk);
      check(awready && wready, "timed clear not taken");
      @(negedge clk);
      awvalid = 1'b0;
      wvalid = 1'b0;
      driver_enable = 1'b1;
      drain();
      read_value(RegIrqStatus, value);
      if (lands == 1) begin
        check(value == 32'h020, $sformatf("clear and event at one edge left %h", value));
        write_ok(RegIrqStatus, 32'h020);
      end else begin
        check(value == 0, $sformatf("timed clear alone left %h", value));
        fsync_status.slip_count++;
        repeat (4) @(posedge clk);
      end
    end
    check(!irq, "irq after the last clear");
    write_ok(RegIrqEnable, 32'd0);
    report("interrupt", failures);
  endtask

  // Capture the next commit
  commit_t seen_commit;
  mimo_cfg_t seen_mimo;
  tr_cfg_t seen_tr;
  fsync_cfg_t seen_fsync;
  longint unsigned seen_commit_cycle;
  int commit_count = 0;

  always @(posedge clk) begin
    if (dp_commit.request) begin
      seen_commit = dp_commit;
      seen_mimo = mimo_cfg;
      seen_tr = tr_cfg;
      seen_fsync = fsync_cfg;
      seen_commit_cycle = cycle;
      commit_count++;
    end
  end

  // Commit the centring enable
  task automatic set_centring(input bit enable);
    write_ok(RegCdcControl, 32'h50 | 32'(enable));
    write_ok(RegCommand, 32'h1);
    repeat (4) @(posedge clk);
    check(cdc_cfg.centre_enable == enable && cdc_cfg.centre_blocks_log2 == 3'd5, $sformatf(
          "centring enable %0d not committed", enable));
  endtask

  task automatic scenario_centring();
    logic [31:0] value;
    int failures = errors;
    int trace[$];
    int starts;
    $display("tb: band centring as the first step");
    model_enable = 1'b1;
    check_step_outputs = 1'b1;
    plant_enable = 1'b1;
    signal_on = 1'b1;
    centre_allow = 1'b1;
    write_ok(RegSettleBeats, 32'd8);
    write_ok(RegClockHold, 32'd24);
    write_ok(RegCdFixed, 32'd300);
    write_ok(RegSeqControl, 32'h33);
    write_ok(RegIrqStatus, 32'h1FF);
    set_centring(1'b1);
    write_ok(RegCommand, 32'h2);
    trace_steps(StepTrackValue, 600, trace);
    check_path(trace, "centring path", "7 2 3 4 5 6 ");
    read_value(RegCdcCentre, value);
    check(value == 32'h103, $sformatf("CDC_CENTRE %h after the search, expected 103", value));
    read_value(RegStepBeatsCentre, value);
    check(value >= 20 && value <= 40, $sformatf("centring step took %0d beats", value));
    check(cdc_ctrl.centre_track && !cdc_ctrl.centre_search, "handover not on in the track step");
    check(!llr_ctrl.ring_clear, "ring estimate held clear in the track step");

    $display("tb: centring time-out keeps the centre and goes on to the next step");
    centre_allow = 1'b0;
    write_ok(RegTimeoutCentre, 32'd100);
    write_ok(RegCommand, 32'h2);

    // Raise an overflow while centring
    wait_step(StepCentreValue, 50, "centring step before a gearbox overflow");
    @(negedge clk);
    tr_status.overflow_count++;
    trace_steps(StepClockValue, 400, trace);
    check(trace_text(trace) == "7 2 ", $sformatf("centring time-out path %s with an overflow",
                                                  trace_text(trace)));
    read_value(RegIrqStatus, value);
    check(value[8], "time-out status not set by the centring step");
    read_value(RegStatus, value);
    check(value[7], "centre_timeout not set");
    read_value(RegStepBeatsCentre, value);
    check(value >= 100 && value <= 102, $sformatf("centring beats at time-out %0d", value));
    centre_allow = 1'b1;
    trace_steps(StepTrackValue, 600, trace);
    check_reached(trace, StepTrackValue, "no track after the time-out:");
    write_ok(RegCommand, 32'h2);
    trace_steps(StepClockValue, 400, trace);
    read_value(RegStatus, value);
    check(!value[7], "centre_timeout not cleared by a new centring step");
    trace_steps(StepTrackValue, 600, trace);

    $display("tb: loss of signal returns through a new search");
    starts = search_starts;
    @(negedge clk);
    signal_on = 1'b0;
    repeat (30) @(posedge clk);
    read_value(RegStatus, value);
    check(value[3] && value[6:4] == 0, $sformatf("no loss of signal: status %h", value));
    check(!cdc_ctrl.centre_track && !cdc_ctrl.centre_search, "centre controls on without signal");
    @(negedge clk);
    signal_on = 1'b1;
    trace_steps(StepTrackValue, 600, trace);
    check_path(trace, "return path", "0 7 2 3 4 5 6 ", "7 2 3 4 5 6 ");
    check(search_starts == starts + 1, $sformatf(
          "%0d searches on the return", search_starts - starts));

    $display("tb: centring disabled starts at the next step");
    stop_sequencer(32'h32);
    set_centring(1'b0);
    write_ok(RegSeqControl, 32'h33);
    write_ok(RegCommand, 32'h2);
    trace_steps(StepTrackValue, 600, trace);
    check_path(trace, "path without centring", "2 3 4 5 6 ", "6 2 3 4 5 6 ");
    check(!cdc_ctrl.centre_track, "handover on with centring disabled");
    write_ok(RegTimeoutCentre, 32'd4096);
    write_ok(RegIrqStatus, 32'h1FF);
    stop_sequencer(32'h32);
    do read_value(RegStatus, value); while (value[1:0] != 2'b00);
    check_step_outputs = 1'b0;
    report("centring", failures);
  endtask

  task automatic bring_to_track();
    int trace[$];
    plant_enable = 1'b1;
    signal_on = 1'b1;
    tr_allow = 1'b1;
    mimo_allow = 1'b1;
    fsync_allow = 1'b1;
    write_ok(RegSettleBeats, 32'd8);
    write_ok(RegClockHold, 32'd24);
    write_ok(RegIntegrateBeats, 32'd16);
    write_ok(RegCdFixed, 32'd300);
    write_ok(RegSeqControl, 32'h33);
    write_ok(RegCommand, 32'h2);
    trace_steps(StepTrackValue, 400, trace);
    check_reached(trace, StepTrackValue, "track not reached:");
  endtask

  task automatic scenario_commit();
    logic [31:0] value;
    int failures = errors;
    int count;
    int ticket;
    int tag;
    longint unsigned distance;
    $display("tb: immediate commit with the frozen set held");
    model_enable = 1'b1;
    stop_sequencer(32'h30);
    write_ok(RegMode, 32'h1);
    write_ok(RegTrLoop, 32'h345);
    repeat (4) @(posedge clk);
    check(mimo_cfg.mode == ModeQpsk && tr_cfg.kp_shift == 4'd6, "shadow write reached a unit");
    count  = commit_count;
    ticket = writes_issued;
    write_ok(RegCommand, 32'h1);
    wait (commit_count > count);
    check(seen_commit.immediate, "commit before lock not immediate");
    check(seen_commit_cycle == write_edge_log[ticket] + 2, $sformatf(
          "request seen at %0d, commit performed at %0d", seen_commit_cycle, write_edge_log[ticket]
          ));
    check(
        seen_mimo.mode == Mode16qam && seen_tr.kp_shift == 4'd5 && seen_tr.ki_shift == 4'd4
          && seen_tr.metric_shift == 4'd3,
        "frozen set differs from the shadow set");
    check(
        foe_cfg.mode == Mode16qam && cpr_cfg.mode == Mode16qam && fsync_cfg.mode == Mode16qam
          && llr_cfg.mode == Mode16qam,
        "mode not in every unit");
    repeat (3) @(posedge clk);
    read_value(RegStatus, value);
    check(value[1:0] == 2'b00, $sformatf("busy after an immediate commit: %h", value));

    $display("tb: tagged commit in lock, writes and a second request while busy");
    write_ok(RegCommitHold, 32'(TestCommitHold));
    bring_to_track();
    write_ok(RegMode, 32'h0);
    count = commit_count;
    write_ok(RegCommand, 32'h1);
    wait (commit_count > count);
    tag = seen_commit.out_beat;
    check(!seen_commit.immediate, "commit in lock was immediate");
    check(
        seen_commit.out_beat == fsync_status.sf_out_beat
          && seen_commit.in_beat == fsync_status.sf_in_beat,
        "tags differ from chd_fsync's");
    check(seen_mimo.mode == ModeQpsk, "tagged commit carried the old mode");
    read_value(RegStatus, value);
    check(value[0], "busy not set during a tagged commit");
    write_ok(RegFsyncControl, 32'h0000_0520);
    write_ok(RegMode, 32'h1);
    repeat (4) @(posedge clk);
    check(fsync_cfg.detect_threshold == 6'd48 && mimo_cfg.mode == ModeQpsk,
          "frozen set changed during a commit");
    count = commit_count;
    write_ok(RegCommand, 32'h1);
    read_value(RegStatus, value);
    check(value[1:0] == 2'b11, $sformatf("second request not waiting: %h", value));
    wait (commit_count > count);
    distance = longint'(16'(seen_commit.out_beat - 16'(tag)));
    check(distance >= TestCommitHold * SuperframeBeats, $sformatf(
          "second commit after %0d beats, hold is %0d", distance, TestCommitHold * SuperframeBeats
          ));
    check(seen_fsync.detect_threshold == 6'h20 && seen_mimo.mode == Mode16qam,
          "second commit missed the writes made while busy");

    $display("tb: lock lost during a tagged commit");
    wait (dp_commit.request == 1'b0);
    repeat (4) @(posedge clk);
    read_value(RegStatus, value);
    check(value[0] == 1'b1 || value[6:4] == 3'(StepTrackValue), "second commit not in flight");
    count = commit_count;
    @(negedge clk);
    fsync_allow = 1'b0;
    wait (commit_count > count);
    check(seen_commit.immediate, "lock loss did not finish the commit at once");
    check(seen_fsync.detect_threshold == 6'h20, "frozen set changed on lock loss");
    repeat (3) @(posedge clk);
    read_value(RegStatus, value);
    check(value[0] == 1'b0, "busy after lock loss");
    fsync_allow = 1'b1;
    write_ok(RegIrqStatus, 32'h1FF);
    report("commit", failures);
  endtask

  // Tagged commit against chd_fe's beat count

  bit margin_log_enable = 1'b0;
  beat_number_t margin_tag_in[longint unsigned];
  beat_number_t margin_tag_out[longint unsigned];
  bit margin_tag_valid[longint unsigned];
  beat_number_t margin_fe[longint unsigned];

  always @(posedge clk) begin
    if (margin_log_enable) begin
      margin_tag_in[cycle] = fsync_status.sf_in_beat;
      margin_tag_out[cycle] = fsync_status.sf_out_beat;
      margin_tag_valid[cycle] = fsync_status.sf_tag_valid;
      margin_fe[cycle] = fe_in_beat;
    end
  end

  // Lead of the tag sampled at edge X - 1 over the count sampled at edge X - 2
  function automatic int margin_lead(input longint unsigned edge_x);
    return int'($signed(margin_tag_in[edge_x-1] - margin_fe[edge_x-2]));
  endfunction

  function automatic bit margin_allows(input longint unsigned edge_x);
    return margin_tag_valid[edge_x-1] && margin_tag_valid[edge_x] && (margin_lead(edge_x) >= 8);
  endfunction

  task automatic scenario_commit_margin();
    logic [31:0] value;
    int failures = errors;
    int phases[$] = '{2, 12, 13, 14, 15, 16, 17, 18, 20, 40};
    int waited = 0;
    int at_once = 0;
    $display("tb: tagged commits against chd_fe's beat count");
    model_enable = 1'b1;
    bring_to_track();
    write_ok(RegCommitHold, 32'd1);
    stall_percent = 0;
    drain();
    @(negedge clk);
    fe_lead = 4 * SuperframeBeats - 24;
    margin_log_enable = 1'b1;
    foreach (phases[index]) begin
      int count = commit_count;
      int ticket;
      longint unsigned performed;
      longint unsigned issued;

      // Perform the commit at a chosen phase of the tag
      do @(negedge clk); while (out_beat % SuperframeBeats != phases[index]);
      ticket = writes_issued;
      post_write(RegCommand, 32'h1);
      wait (writes_done > ticket);
      performed = write_edge_log[ticket];
      if (commit_count == count) begin
        read_value(RegStatus, value);
        if (commit_count == count) begin
          check(value[1:0] == 2'b10, $sformatf("STATUS %h while the commit waits for a tag", value));
        end
      end
      wait (commit_count > count);
      issued = seen_commit_cycle - 1;
      $display("tb: commit performed at edge %0d (tag phase %0d, lead %0d) issued at edge %0d (lead %0d)",
               performed, phases[index], margin_lead(performed + 1), issued, margin_lead(issued));

      // Check the rule at every edge from the commit to the request
      check(!seen_commit.immediate, "commit in lock was immediate");
      check(issued > performed && margin_allows(issued), $sformatf(
            "request issued at edge %0d with the tag %0d beats ahead", issued, margin_lead(issued)));
      for (longint unsigned edge_x = performed + 1; edge_x < issued; edge_x++) begin
        check(!margin_allows(edge_x), $sformatf(
              "request still waiting at edge %0d with the tag %0d beats ahead", edge_x,
              margin_lead(edge_x)));
      end
      check(
          seen_commit.in_beat == margin_tag_in[issued-1]
            && seen_commit.out_beat == margin_tag_out[issued-1],
          "request carried a tag other than the one checked");
      if (issued == performed + 1) at_once++;
      else waited++;

      // Wait for the hold
      do read_value(RegStatus, value); while (value[1:0] != 2'b00);
    end
    check(at_once > 0 && waited > 0, $sformatf(
          "%0d commits issued at once and %0d after waiting, both expected", at_once, waited));
    @(negedge clk);
    fe_lead = 0;
    margin_log_enable = 1'b0;
    margin_tag_in.delete();
    margin_tag_out.delete();
    margin_tag_valid.delete();
    margin_fe.delete();
    write_ok(RegCommitHold, 32'(TestCommitHold));
    stall_percent = 30;
    report("commit margin", failures);
  endtask

  task automatic scenario_sequencer();
    logic [31:0] value;
    int failures = errors;
    int trace[$];
    int expected_cd;
    $display("tb: acquisition with the CD fixed");
    model_enable = 1'b1;
    check_step_outputs = 1'b1;
    stall_percent = 10;
    write_ok(RegMode, 32'h1);
    write_ok(RegCommand, 32'h1);
    plant_enable = 1'b1;
    write_ok(RegSettleBeats, 32'd8);
    write_ok(RegClockHold, 32'd24);
    write_ok(RegIntegrateBeats, 32'd16);
    write_ok(RegCdFixed, 32'hFFFF_FF38);
    write_ok(RegSeqControl, 32'h33);
    write_ok(RegCommand, 32'h2);
    trace_steps(StepTrackValue, 600, trace);
    check_path(trace, "fixed-CD path", "2 3 4 5 6 ");
    read_value(RegSeqCd, value);
    check(value == 32'h0000_FF38, $sformatf("SEQ_CD %h with CD fixed at -200", value));
    check(cdc_ctrl.cd_ps_nm == -16'sd200, "fixed CD not sent to chd_cdc");
    read_value(RegSeqOutputs, value);

    $display("tb: acquisition with a CD scan over a synthetic metric, RDE after CMA");
    cd_true = 1234;
    expected_cd = expected_scan_cd(16);
    write_ok(RegSeqControl, 32'h131);
    write_ok(RegCommand, 32'h2);
    trace_steps(StepTrackValue, 8000, trace);
    check_path(trace, "scan path", "1 2 3 4 5 6 ");
    read_value(RegSeqCd, value);
    check($signed(value[15:0]) == expected_cd, $sformatf(
          "scan chose %0d, expected %0d", $signed(value[15:0]), expected_cd));
    for (int step = 0; step < 5; step++) begin
      read_value(16'h0080 + 16'(4 * step), value);
      check(value > 0, $sformatf("step %0d beat count is zero", step + 1));
    end

    $display("tb: loss of signal and return");
    write_ok(RegIrqStatus, 32'h1FF);
    write_ok(RegLosBeats, 32'd16);

    // Check short dips ignored, though each clears the ring estimate
    ring_clear_seen = 1'b0;
    repeat (8) begin
      @(negedge clk);
      signal_on = 1'b0;
      repeat (12) @(negedge clk);
      signal_on = 1'b1;
    end
    check(ring_clear_seen, "ring estimate not cleared by a faded beat");
    repeat (4) @(posedge clk);
    read_value(RegIrqStatus, value);
    check(!value[2], "loss of signal raised by dips shorter than LOS_BEATS");
    read_value(RegStatus, value);
    check(value[6:4] == 3'(StepTrackValue), "dips left the track step");

    @(negedge clk);
    signal_on = 1'b0;
    repeat (30) @(posedge clk);
    read_value(RegStatus, value);
    check(value[3] && value[6:4] == 0, $sformatf("no loss of signal: status %h", value));
    check(!llr_ctrl.frame_locked, "LLR port enabled without signal");
    read_value(RegIrqStatus, value);
    check(value[2], "loss-of-signal status not set");
    cd_true = -512;
    expected_cd = expected_scan_cd(16);
    @(negedge clk);
    signal_on = 1'b1;
    trace_steps(StepTrackValue, 8000, trace);
    check_path(trace, "return path", "0 1 2 3 4 5 6 ", "1 2 3 4 5 6 ");
    read_value(RegSeqCd, value);
    check($signed(value[15:0]) == expected_cd, $sformatf(
          "rescan chose %0d, expected %0d", $signed(value[15:0]), expected_cd));

    $display("tb: loss of lock re-enters at the selected step");
    write_ok(RegSeqControl, 32'h43);
    write_ok(RegIrqStatus, 32'h1FF);
    @(negedge clk);
    fsync_allow = 1'b0;
    trace_steps(StepFoeValue, 200, trace);
    check_path(trace, "relock path", "6 4 ", "4 ");
    read_value(RegIrqStatus, value);
    check(value[3], "loss-of-lock status not set");
    fsync_allow = 1'b1;
    trace_steps(StepTrackValue, 400, trace);
    check(trace[$] == StepTrackValue, "no relock after the training word returned");

    $display("tb: pilot error rate over the threshold");
    write_ok(RegLolWindow, 32'd16);
    write_ok(RegLolErrors, 32'd4);
    write_ok(RegIrqStatus, 32'h1FF);
    repeat (100) @(posedge clk);
    read_value(RegIrqStatus, value);
    check(!value[3], "loss of lock without pilot errors");
    @(negedge clk);
    pilot_errors_on = 1'b1;
    trace_steps(StepFoeValue, 400, trace);
    check_reached(trace, StepFoeValue, "pilot errors path");
    @(negedge clk);
    pilot_errors_on = 1'b0;
    trace_steps(StepTrackValue, 400, trace);

    // Fill a window with errors
    $display("tb: pilot error rate with the chd_fsync pilot counters saturated");
    write_ok(RegLolErrors, 32'd16);
    write_ok(RegIrqStatus, 32'h1FF);
    @(negedge clk);
    pilot_errors_on = 1'b1;
    for (int wait_cycles = 0; wait_cycles < SaturationCycles; wait_cycles++) begin
      if (fsync_status.pilot_error_count == '1) break;
      @(posedge clk);
    end
    repeat (40 * PilotBeats * 16 / PilotsPerBeat) @(posedge clk);
    read_value(RegFsyncPilotCount, value);
    check(value == 32'hFFFF, $sformatf("pilot count %h, not saturated", value));
    read_value(RegFsyncPilotErrorCount, value);
    check(value == 32'hFFFF, $sformatf("pilot error count %h, not saturated", value));
    read_value(RegIrqStatus, value);
    check(!value[3], "loss of lock with LOL_WINDOW errors among LOL_WINDOW pilots");
    read_value(RegStatus, value);
    check(value[6:4] == 3'(StepTrackValue), "left the track step at the error limit");
    write_ok(RegLolErrors, 32'd15);
    trace_steps(StepFoeValue, 400, trace);
    check_reached(trace, StepFoeValue, "saturated counters path");
    read_value(RegIrqStatus, value);
    check(value[3], "no loss of lock from pilot errors after the counters saturated");
    @(negedge clk);
    pilot_errors_on = 1'b0;
    trace_steps(StepTrackValue, 400, trace);

    // Check the LOS_BEATS boundary
    $display("tb: loss of signal at exactly LOS_BEATS low beats");
    write_ok(RegIrqStatus, 32'h1FF);
    for (int beats = 15; beats <= 16; beats++) begin
      @(posedge clk);
      signal_on = 1'b0;
      repeat (beats) @(posedge clk);
      signal_on = 1'b1;
      repeat (8) @(posedge clk);
      read_value(RegIrqStatus, value);
      check(value[2] == (beats == 16), $sformatf(
            "dip of %0d beats with LOS_BEATS 16: loss of signal %0d", beats, value[2]));
    end
    trace_steps(StepTrackValue, 400, trace);
    check_reached(trace, StepTrackValue, "no return after the dip:");

    $display("tb: gearbox overflow re-enters at the frame step");
    @(negedge clk);
    tr_status.overflow_count++;
    trace_steps(StepFrameValue, 200, trace);
    check_reached(trace, StepFrameValue, "overflow path");
    trace_steps(StepTrackValue, 400, trace);

    $display("tb: step time-out restarts from the first step");
    write_ok(RegIrqStatus, 32'h1FF);
    write_ok(RegTimeoutCma, 32'd200);
    @(negedge clk);
    mimo_allow = 1'b0;
    write_ok(RegSeqControl, 32'h33);
    write_ok(RegCommand, 32'h2);
    trace_steps(StepCmaValue, 400, trace);
    trace_steps(StepClockValue, 400, trace);
    check_path(trace, "time-out path", "3 2 ");
    read_value(RegIrqStatus, value);
    check(value[8], "time-out status not set");
    read_value(RegStepBeatsCma, value);
    check(value >= 200 && value <= 202, $sformatf("CMA beats at time-out %0d", value));
    check(mimo_ctrl.tap_reset, "taps not reset after time-out");
    write_ok(RegSeqControl, 32'h31);
    write_ok(RegCommand, 32'h2);
    trace_steps(StepCmaValue, 8000, trace);
    trace_steps(StepCdScanValue, 400, trace);
    check_path(trace, "time-out with scan", "3 1 ");
    mimo_allow = 1'b1;
    write_ok(RegTimeoutCma, 32'd4096);
    write_ok(RegSeqControl, 32'h33);
    write_ok(RegCommand, 32'h2);
    trace_steps(StepTrackValue, 600, trace);
    check_step_outputs = 1'b0;
    stall_percent = 30;
    report("sequencer", failures);
  endtask

  task automatic scenario_clock_hold();
    logic [31:0] value;
    int failures = errors;
    int trace[$];
    int hold;
    int loads;
    $display("tb: clock step holds the timing loop for CLOCK_HOLD beats at 70 %% beat duty");
    model_enable = 1'b1;
    check_step_outputs = 1'b1;
    hold = int'(reset_value[RegClockHold[15:2]][15:0]);
    check(hold >= MinClockHold, $sformatf("CLOCK_HOLD resets to %0d, below %0d", hold, MinClockHold
          ));
    check(int'(reset_value[RegTimeoutClock[15:2]]) > hold + SlowestLockEdges, $sformatf(
          "TIMEOUT_CLOCK resets to %0d, too close to the hold", reset_value[RegTimeoutClock[15:2]]
          ));
    write_ok(RegClockHold, 32'(hold));
    write_ok(RegSeqControl, 32'h33);
    write_ok(RegIrqStatus, 32'h1FF);
    beat_percent = 70;
    loads = coarse_load_count;
    preload_hold_beats = -1;
    write_ok(RegCommand, 32'h2);
    trace_steps(StepTrackValue, 3000, trace);
    check_path(trace, "clock hold path", "2 3 4 5 6 ", "6 2 3 4 5 6 ");
    $display("tb: preload after %0d held beats (CLOCK_HOLD %0d), loop enabled %0d cycle later",
             preload_hold_beats, hold, enable_cycle - preload_cycle);

    // The sequencer counts beats one cycle after the ports, and its hold ends one cycle after the
    // count is reached, so the port count misses at most the first beat and adds the last two
    check(
        preload_hold_from_rise && preload_hold_beats >= hold - 1 && preload_hold_beats <= hold + 2,
        $sformatf("preload after %0d held beats, CLOCK_HOLD is %0d", preload_hold_beats, hold));
    check(enable_cycle == preload_cycle + 1,
          "loop_enable not raised in the cycle after the preload");
    check(coarse_load_count == loads + 1, $sformatf(
          "%0d coarse_load pulses in one FOE step", coarse_load_count - loads));
    read_value(RegStepBeatsClock, value);
    check(value >= hold && value <= hold + 30, $sformatf(
          "clock step took %0d beats, not left at lock", value));

    $display("tb: clock step without lock ends at its time-out");
    write_ok(RegClockHold, 32'd40);
    write_ok(RegTimeoutClock, 32'd300);
    @(negedge clk);
    tr_allow = 1'b0;
    write_ok(RegCommand, 32'h2);
    trace_steps(StepClockValue, 200, trace);
    repeat (250) @(posedge clk);
    read_value(RegStatus, value);
    check(value[6:4] == 3'(StepClockValue), $sformatf("clock step left without lock: %h", value));
    read_value(RegIrqStatus, value);
    check(!value[8], "time-out raised before TIMEOUT_CLOCK beats");
    repeat (300) @(posedge clk);
    read_value(RegIrqStatus, value);
    check(value[8], "no time-out from the clock step without lock");
    tr_allow = 1'b1;
    beat_percent = 100;
    write_ok(RegTimeoutClock, reset_value[RegTimeoutClock[15:2]]);
    write_ok(RegClockHold, 32'd24);
    write_ok(RegCommand, 32'h2);
    trace_steps(StepTrackValue, 600, trace);
    check_reached(trace, StepTrackValue, "no lock after the time-out:");
    check_step_outputs = 1'b0;
    report("clock hold", failures);
  endtask

  task automatic scenario_cma_threshold();
    logic [31:0] value;
    int failures = errors;
    int trace[$];
    $display("tb: CMA exit threshold per mode");
    model_enable = 1'b1;
    check_step_outputs = 1'b1;
    mimo_converged_power = 16'd4700;
    write_ok(RegTimeoutCma, 32'd400);
    write_ok(RegIrqStatus, 32'h1FF);

    // 16QAM under CMA settles near 4,700, above the QPSK threshold
    restart_in_mode(32'h1);
    trace_steps(StepTrackValue, 600, trace);
    check_path(trace, "16QAM path", "2 3 4 5 6 ", "0 2 3 4 5 6 ");
    read_value(RegIrqStatus, value);
    check(!value[8], "16QAM CMA step timed out");

    // Check QPSK keeps CMA step
    restart_in_mode(32'h0);
    trace_steps(StepCmaValue, 400, trace);
    trace_steps(StepClockValue, 400, trace);
    check_path(trace, "QPSK path", "3 2 ");
    read_value(RegIrqStatus, value);
    check(value[8], "QPSK CMA step at 4,700 did not time out");
    read_value(RegStepBeatsCma, value);
    check(value >= 400 && value <= 402, $sformatf("CMA beats at time-out %0d", value));

    mimo_converged_power = 16'h0100;
    write_ok(RegTimeoutCma, 32'd4096);
    trace_steps(StepTrackValue, 600, trace);
    check_reached(trace, StepTrackValue, "QPSK track not reached:");
    write_ok(RegIrqStatus, 32'h1FF);
    check_step_outputs = 1'b0;
    report("CMA threshold", failures);
  endtask

  // Converge one output late
  task automatic scenario_cma_per_output();
    logic [31:0] value;
    int failures = errors;
    int trace[$];
    int late;
    int settle;
    $display("tb: CMA exit waits for each output");
    model_enable = 1'b1;
    check_step_outputs = 1'b1;
    // Keep the mean below threshold
    mimo_converged_power = 16'd1000;
    mimo_open_power = 16'd6000;
    write_ok(RegTimeoutCma, 32'd4096);
    write_ok(RegIrqStatus, 32'h1FF);
    write_ok(RegMode, 32'h1);
    for (int pol = 0; pol < 2; pol++) begin
      late = 300 + 100 * pol;
      mimo_converge_count[pol] = late;
      mimo_converge_count[1-pol] = 20;

      // Restart and run to track
      stop_sequencer(32'h32);
      write_ok(RegCommand, 32'h1);
      write_ok(RegSeqControl, 32'h33);
      trace_steps(StepTrackValue, 2000, trace);
      check_reached(trace, StepTrackValue, $sformatf("late output %0d path", pol));
      read_value(RegStepBeatsCma, value);
      $display("tb: output %0d converges %0d cycles into the CMA step, which lasts %0d beats", pol,
               late, value);

      // The run phase starts after the hold, the late output's power is sampled once more, and
      // the step ends after CmaRunBeats converged beats in a row
      settle = int'(model[RegSettleBeats[15:2]][15:0]);
      check(int'(value) >= settle + late + CmaRunBeats
            && int'(value) <= settle + late + CmaRunBeats + 4, $sformatf(
            "CMA step of %0d beats, hold %0d, output %0d converged after %0d",
            value,
            settle,
            pol,
            late
            ));
      read_value(RegIrqStatus, value);
      check(!value[8], "CMA step timed out");
    end
    mimo_converge_count = '{20, 20};
    mimo_converged_power = 16'h0100;
    mimo_open_power = 16'h8000;
    write_ok(RegMode, 32'h0);
    write_ok(RegIrqStatus, 32'h1FF);
    check_step_outputs = 1'b0;
    report("CMA per output", failures);
  endtask

  // Break the converged run
  task automatic scenario_cma_run();
    logic [31:0] value;
    int failures = errors;
    int trace[$];
    int settle;
    int resume;
    $display("tb: CMA exit needs %0d converged beats in a row", CmaRunBeats);
    model_enable = 1'b1;
    check_step_outputs = 1'b1;
    mimo_converged_power = 16'd2800;
    mimo_open_power = 16'd4500;
    write_ok(RegTimeoutCma, 32'd4096);
    write_ok(RegIrqStatus, 32'h1FF);
    settle = int'(model[RegSettleBeats[15:2]][15:0]);
    restart_in_mode(32'h0);
    trace_steps(StepTrackValue, 2000, trace);

    // Run with one beat above the threshold, then with a gap of 100 beats
    foreach (mimo_spike_beats_list[index]) begin
      mimo_spike_at = 200;
      mimo_spike_beats = mimo_spike_beats_list[index];
      resume = mimo_spike_at + mimo_spike_beats;
      stop_sequencer(32'h32);
      write_ok(RegSeqControl, 32'h33);
      trace_steps(StepTrackValue, 2000, trace);
      check_reached(trace, StepTrackValue, $sformatf("run broken for %0d beats", mimo_spike_beats));
      read_value(RegStepBeatsCma, value);
      $display("tb: above the threshold for %0d beats from cycle %0d, CMA step of %0d beats",
               mimo_spike_beats, mimo_spike_at, value);
      check(int'(value) >= settle + resume + CmaRunBeats
            && int'(value) <= settle + resume + CmaRunBeats + 4, $sformatf(
            "CMA step of %0d beats, hold %0d, converged again after %0d", value, settle, resume));
      read_value(RegIrqStatus, value);
      check(!value[8], "CMA step timed out");
    end

    // Check the threshold itself, 4,095 converged and 4,096 not
    mimo_spike_at = -1;
    mimo_converged_power = 16'd4096;
    write_ok(RegTimeoutCma, 32'd600);
    stop_sequencer(32'h32);
    write_ok(RegSeqControl, 32'h33);
    trace_steps(StepCmaValue, 400, trace);
    trace_steps(StepClockValue, 1000, trace);
    check_path(trace, "error power at the threshold", "3 2 ");
    mimo_converged_power = 16'd4095;
    write_ok(RegTimeoutCma, 32'd4096);
    write_ok(RegIrqStatus, 32'h1FF);
    trace_steps(StepTrackValue, 2000, trace);
    check_reached(trace, StepTrackValue, "error power under the threshold:");
    read_value(RegStepBeatsCma, value);
    check(int'(value) >= settle + mimo_converge_count[0] + CmaRunBeats
          && int'(value) <= settle + mimo_converge_count[0] + CmaRunBeats + 4, $sformatf(
          "CMA step of %0d beats, hold %0d, converged after %0d", value, settle,
          mimo_converge_count[0]));

    mimo_converged_power = 16'h0100;
    mimo_open_power = 16'h8000;
    mimo_spike_beats = 0;
    write_ok(RegIrqStatus, 32'h1FF);
    check_step_outputs = 1'b0;
    report("CMA run", failures);
  endtask

  // Drift the fine loop from the coarse estimate
  task automatic guard_case(input int coarse, input int drift, input int after_cycles,
                            input bit rejected, input string path);
    logic [31:0] value;
    int trace[$];
    $display("tb: coarse estimate %0d, fine loop moves by %0d after %0d fine cycles", coarse,
             drift, after_cycles);
    foe_coarse_freq = coarse;
    foe_drift = drift;
    foe_drift_cycles = after_cycles;
    write_ok(RegIrqStatus, 32'h1FF);
    stop_sequencer(32'h32);
    write_ok(RegSeqControl, 32'h33);
    if (rejected) begin
      trace_steps(StepFoeValue, 2000, trace);
      trace_steps(StepClockValue, 2000, trace);
      check_path(trace, $sformatf("drift %0d from %0d", drift, coarse), path);
      read_value(RegIrqStatus, value);
      check(value[8], $sformatf("drift %0d from %0d raised no acq_timeout", drift, coarse));
      check(foe_ctrl.loop_reset, "fine loop not reset after the rejection");
      foe_drift = 0;
      trace_steps(StepTrackValue, 2000, trace);
      check_reached(trace, StepTrackValue, "no lock after the rejection:");
    end else begin
      trace_steps(StepFoeValue, 2000, trace);
      trace_steps(StepTrackValue, 2000, trace);
      check_path(trace, $sformatf("drift %0d from %0d", drift, coarse), path);
      read_value(RegIrqStatus, value);
      check(!value[8], $sformatf("drift %0d from %0d raised acq_timeout", drift, coarse));
    end
    read_value(RegFoeNcoFreq, value);
    check(value == (32'(coarse + foe_drift) & 32'hFF_FFFF), $sformatf(
          "FOE_NCO_FREQ %h in the track step", value));
  endtask

  task automatic scenario_freq_guard();
    logic [31:0] value;
    int failures = errors;
    int trace[$];
    $display("tb: fine loop drift outside -%0d to +%0d rejects the coarse estimate", PullIn,
             PullIn - 1);
    model_enable = 1'b1;
    check_step_outputs = 1'b1;
    write_ok(RegTimeoutCma, 32'd4096);

    // Drift at the edges of the range, in the FOE step and in the frame step
    guard_case(1000000, PullIn - 1, 2, 1'b0, "4 5 6 ");
    guard_case(1000000, PullIn, 2, 1'b1, "4 2 ");
    guard_case(-1000000, -PullIn, 20, 1'b0, "4 5 6 ");
    guard_case(-1000000, -PullIn - 1, 20, 1'b1, "4 5 2 ");
    guard_case(-300, -PullIn - 1, 2, 1'b1, "4 2 ");
    guard_case(8388607, -PullIn, 20, 1'b0, "4 5 6 ");
    guard_case(8388607, -16777215, 20, 1'b1, "4 5 2 ");
    guard_case(-8388608, PullIn - 1, 2, 1'b0, "4 5 6 ");

    // Leave the track step and its re-entry into the frame step alone
    foe_coarse_freq = 1000;
    foe_drift = 0;
    write_ok(RegIrqStatus, 32'h1FF);
    @(negedge clk);
    foe_drift = 400000;
    repeat (200) @(posedge clk);
    read_value(RegStatus, value);
    check(value[6:4] == 3'(StepTrackValue), "drift in the track step left it");
    @(negedge clk);
    tr_status.overflow_count++;
    trace_steps(StepFrameValue, 200, trace);
    trace_steps(StepTrackValue, 400, trace);
    check_path(trace, "overflow re-entry after a drift", "5 6 ");
    read_value(RegIrqStatus, value);
    check(!value[8], "drift before a re-entry into the frame step raised acq_timeout");

    foe_coarse_freq = 0;
    foe_drift = 0;
    foe_drift_cycles = 0;
    write_ok(RegCommand, 32'h2);
    trace_steps(StepTrackValue, 2000, trace);
    check_reached(trace, StepTrackValue, "no lock after the guard cases:");
    write_ok(RegIrqStatus, 32'h1FF);
    check_step_outputs = 1'b0;
    report("frequency guard", failures);
  endtask

  // Force power-up values into the flops, because the simulator's random start covers chd_top only
  task automatic scenario_random_start();
    chd_ctl_pkg::live_set_t live;
    chd_ctl_pkg::irq_vector_t status;
    int failures = errors;
    $display("tb: outputs quiet in reset whatever the flops power up with");
    live = chd_ctl_pkg::live_reset_value();
    live.irq_enable = chd_ctl_pkg::irq_vector_t'($urandom) | 1'b1;
    status = chd_ctl_pkg::irq_vector_t'($urandom) | 1'b1;
    force rst_n = 1'b0;
    force dut.u_regfile.live_q = live;
    force dut.u_irq.status_q = status;
    force dut.u_axil.b_valid_q = 1'b1;
    force dut.u_axil.r_valid_q = 1'b1;
    for (int edge_number = 0; edge_number < 4; edge_number++) begin
      @(posedge clk);
      check(irq === 1'b0, $sformatf(
            "irq %b in reset with status %h enabled %h", irq, status, int'(live.irq_enable)));
      check(bvalid === 1'b0 && rvalid === 1'b0, "response valid in reset");
      check(awready === 1'b0 && wready === 1'b0 && arready === 1'b0, "ready in reset");
    end
    release dut.u_regfile.live_q;
    release dut.u_irq.status_q;
    release dut.u_axil.b_valid_q;
    release dut.u_axil.r_valid_q;
    release rst_n;
    report("random start", failures);
  endtask

  task automatic scenario_resets();
    logic [31:0] value;
    logic [1:0] resp;
    int failures = errors;
    int ticket;
    int reads_before;
    longint unsigned release_edge;
    cfg_set_snapshot_t frozen_before;
    $display("tb: soft reset in mid-traffic with a tagged commit in flight");
    model_enable = 1'b1;
    write_ok(RegCommitHold, 32'd8);
    write_ok(RegCommand, 32'h1);
    repeat (4) @(posedge clk);
    read_value(RegStatus, value);
    check(value[0] && value[6:4] == 3'(StepTrackValue), $sformatf(
          "no tagged commit in flight before the soft reset: %h", value));
    frozen_before = '{mimo: mimo_cfg, fsync: fsync_cfg, tr: tr_cfg};
    random_safe   = 1'b1;
    fork
      scenario_random_traffic(200);
      begin
        repeat (40) @(posedge clk);
        write_ok(RegControl, 32'h1);
        repeat (3) @(posedge clk);
        check(ctl_dp_reset, "soft reset not driven");
        check(!llr_ctrl.frame_locked, "frame lock held in soft reset");
        check(llr_ctrl.ring_clear, "ring estimate not cleared in soft reset");
      end
    join
    read_value(RegStatus, value);
    check(value[0] == 1'b0 && value[6:4] == 0, $sformatf("status in soft reset %h", value));
    hist_counts[1][77] = 16'h0777;
    read_reg(RegHistY + 16'd308, value, resp);
    check(ctl_dp_reset && resp == Okay && value == 32'h0777, "hist read during soft reset");
    check(
        mimo_cfg == frozen_before.mimo && fsync_cfg == frozen_before.fsync
          && tr_cfg == frozen_before.tr,
        "frozen set changed by the soft reset");

    // Release with an early read
    stall_percent = 0;
    hold_write(RegControl, 32'h0);
    rready = 1'b1;
    @(posedge clk);
    check(awready && wready, "soft reset release write not taken");
    ticket = writes_issued;
    writes_issued++;
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b1;
    araddr  = RegCdFixed;
    @(posedge clk);
    release_edge = cycle;
    check(ctl_dp_reset, "soft reset released before the write was performed");
    @(negedge clk);
    check(!ctl_dp_reset, "soft reset still high after the write");
    @(posedge clk);
    check(arready && arvalid, "read in the first cycle after soft reset not taken");
    reads_issued++;
    @(negedge clk);
    arvalid = 1'b0;
    driver_enable = 1'b1;
    drain();
    check(write_edge_log[ticket] == release_edge, "release write performed late");
    check(read_resp_log[reads_issued-1] == Okay, "first read after soft reset failed");
    trace_steps(StepTrackValue, 600, trace_unused);
    check(trace_unused[$] == StepTrackValue, "no reacquisition after soft reset");
    stall_percent = 30;

    $display("tb: hard reset in mid-traffic, access at the first accepting edge");
    fork
      begin
        fork
          scenario_random_traffic(1000);
        join_none
        repeat (150) @(posedge clk);
        @(negedge clk);
        rst_n_raw = 1'b0;
        disable fork;
      end
    join
    driver_enable = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    writes_issued = 0;
    writes_done = 0;
    reads_issued = 0;
    reads_done = 0;
    plant_enable = 1'b0;
    quiet_status();
    repeat (3) @(posedge clk);
    check(!awready && !wready && !arready && !bvalid && !rvalid, "ports active in reset");
    @(negedge clk);
    rst_n_raw = 1'b1;

    // Request from the first edge
    present_write(RegLosBeats, 32'd99);
    arvalid = 1'b1;
    araddr = RegId;
    rready = 1'b1;
    for (int edge_number = 1; edge_number <= 3; edge_number++) begin
      @(posedge clk);
      if (edge_number < 3) begin
        check(!awready && !wready && !arready, $sformatf(
              "request accepted at edge %0d after reset", edge_number));
      end else begin
        check(awready && wready && arready, "request not accepted at edge 3 after reset");
      end
    end
    model_reset();
    writes_issued = 1;
    reads_issued  = 1;
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    driver_enable = 1'b1;
    drain();
    check(write_resp_log[0] == Okay && read_data_log[0] == 32'h4348_4453,
          "first accesses after reset failed");
    read_value(RegLosBeats, value);
    check(value == 32'd99, "write at the first accepting edge lost");
    read_value(RegLolErrors, value);
    check(value == 32'd128, $sformatf("LOL_ERRORS %0d after reset", value));
    report("resets", failures);
  endtask

  // Run the scenarios

  initial begin
    if (!$value$plusargs("data_dir=%s", data_dir)) $fatal(1, "missing +data_dir");
    $display("tb: control unit at SymbolsPerBeat=%0d", P);
    scenario_random_start();
    load_registers();
    random_status();
    hard_reset();
    scenario_reset_values();
    scenario_random_traffic(1500);
    scenario_refused_writes();
    scenario_same_cycle();
    scenario_histogram();
    scenario_histogram_order();
    quiet_status();
    hard_reset();
    scenario_centring();
    scenario_interrupt();
    scenario_commit();
    scenario_commit_margin();
    scenario_sequencer();
    scenario_clock_hold();
    scenario_cma_threshold();
    scenario_cma_per_output();
    scenario_cma_run();
    scenario_freq_guard();
    scenario_resets();
    $display("tb: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
