// Frame synchronizer and demapper testbench

module tb
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
);

  localparam int P = SymbolsPerBeat;
  localparam int SymbolBits = Pols * P * $bits(symbol_t);
  localparam int FlagBits = Pols * P / SubBlockSymbols;
  localparam int LlrLatency = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ctl_dp_reset = 1'b0;
  commit_t ctl_dp_commit = '0;
  llr_cfg_t ctl_llr_cfg = '0;
  llr_ctrl_t ctl_llr_ctrl;

  `include "../fsync_model/fsync_dut.svh"

  `include "../llr_model/llr_dut.svh"

  assign ctl_llr_ctrl.frame_locked = fsync_ctl_status.locked;
  assign ctl_llr_ctrl.ring_clear = 1'b0;
  assign ctl_llr_ctrl.counter_clear = 1'b0;

  always #1 clk = !clk;

  `include "../model_common/params.svh"

  int fsync_handle;
  int llr_handle;
  int fsync_beats = 0;
  int llr_beats = 0;
  int new_mode_beats = 0;
  int lock_changes = 0;
  int last_sf_tag = -1;
  logic locked_q = 1'b0;
  logic [LlrLatency-1:0][15:0] tag_pipe = '0;

  // Log both output ports
  always @(posedge clk) begin
    if (rst_n) begin
      tag_pipe <= {tag_pipe[LlrLatency-2:0], fsync_llr_tag.out_beat};
      locked_q <= fsync_ctl_status.locked;
      if (fsync_ctl_status.locked != locked_q) begin
        lock_changes++;
        $display("tb: lock %0d after %0d output beats", int'(fsync_ctl_status.locked), fsync_beats);
      end
      if (fsync_llr_valid) begin
        if (fsync_llr_sf_start) last_sf_tag <= fsync_llr_tag.out_beat;
        $fdisplay(fsync_handle, "%0d %h %h %h %h %h 0", fsync_llr_sf_start,
                  int'(fsync_llr_tag.out_beat), fsync_llr_mask, fsync_llr_pilot,
                  fsync_llr_reference,
                  fsync_llr_symbol);
        fsync_beats++;
      end
      if (llr_fec_valid) begin
        $fdisplay(llr_handle, "%h %0d %0d %h %h", tag_pipe[LlrLatency-1], llr_fec_sf_start,
                  llr_fec_mode, llr_fec_mask, llr_fec_llr);
        llr_beats++;
        if (llr_fec_mode == Mode16qam) new_mode_beats++;
      end
    end
  end

  initial begin
    int stimulus;
    int valid;
    int in_beat;
    int out_beat;
    logic [SymbolBits-1:0] value;
    logic [FlagBits-1:0] flags;
    int total;
    int status_handle;
    if (!$value$plusargs("data_dir=%s", data_dir)) $fatal(1, "missing +data_dir");
    read_params();
    params_ready = 1'b1;
    total = params["cycles"];
    ctl_fsync_cfg.mode = ModeQpsk;
    ctl_fsync_cfg.diff_decode = params["diff"][0];
    ctl_fsync_cfg.detect_threshold = 6'(params["threshold"]);
    ctl_fsync_cfg.missing_limit = 4'(params["missing_limit"]);
    ctl_llr_cfg.mode = ModeQpsk;
    ctl_llr_cfg.diff_decode = params["diff"][0];
    stimulus = $fopen({data_dir, "/stimulus.hex"}, "r");
    fsync_handle = $fopen({data_dir, "/dump.txt"}, "w");
    llr_handle = $fopen({data_dir, "/llr_dump.txt"}, "w");
    if (stimulus == 0 || fsync_handle == 0 || llr_handle == 0) begin
      $fatal(1, "cannot open the data files in %s", data_dir);
    end
    $display("tb: P = %0d, %0d cycles of stimulus", P, total);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    for (int cycle = 0; cycle < total; cycle++) begin
      if ($fscanf(stimulus, "%h %h %h %h %h\n", valid, in_beat, out_beat, flags, value) != 5) begin
        $fatal(1, "stimulus line %0d unreadable", cycle);
      end
      ctl_dp_commit <= '0;
      if (cycle == params["commit_cycle"]) begin
        ctl_dp_commit.request <= 1'b1;
        ctl_dp_commit.out_beat <= 16'(params["commit_beat"]);
        ctl_fsync_cfg.mode <= Mode16qam;
        ctl_llr_cfg.mode <= Mode16qam;
        check(fsync_ctl_status.locked, "commit issued before lock");
        $display("tb: commit of 16QAM for beat %0d in cycle %0d", params["commit_beat"], cycle);
      end
      cpr_fsync_valid <= valid[0];
      cpr_fsync_tag.in_beat <= 16'(in_beat);
      cpr_fsync_tag.out_beat <= 16'(out_beat);
      cpr_fsync_symbol <= value;
      cpr_fsync_marginal <= flags;
      if (cycle % 2000 == 0) begin
        $display("tb: cycle %0d of %0d, locked %0d, %0d demapper beats, %0d in 16QAM", cycle,
                 total, int'(fsync_ctl_status.locked), llr_beats, new_mode_beats);
      end
      @(posedge clk);
    end
    cpr_fsync_valid <= 1'b0;
    repeat (20) @(posedge clk);
    $fclose(fsync_handle);
    $fclose(llr_handle);
    status_handle = $fopen({data_dir, "/status.txt"}, "w");
    $fdisplay(status_handle, "%0d %0d %0d %0d %0d %0d %0d", int'(fsync_ctl_status.sf_out_beat),
              int'(fsync_ctl_status.sf_in_beat), int'(fsync_ctl_status.sf_tag_valid), last_sf_tag,
              int'(fsync_ctl_status.slip_count), int'(fsync_ctl_status.pilot_count),
              int'(fsync_ctl_status.pilot_error_count));
    $fclose(status_handle);

    $display("tb: %0d frame beats, %0d demapper beats, %0d in 16QAM, slip count %0d", fsync_beats,
             llr_beats, new_mode_beats, int'(fsync_ctl_status.slip_count));
    check(fsync_ctl_status.locked && lock_changes == 1, "lock not held through the mode change");
    check(int'(fsync_ctl_status.slip_count) == params["expect_slips"], "slip count differs");
    check(!fsync_ctl_status.singularity, "singularity reported");
    check(llr_beats > 0 && new_mode_beats > 0, "no demapper output in one of the modes");
    if (dut.u_fsync_chk.failures > 0 || dut_llr.u_llr_chk.failures > 0) begin
      errors += dut.u_fsync_chk.failures + dut_llr.u_llr_chk.failures;
      $display("tb: %0d assertion failures in the bound checkers",
               dut.u_fsync_chk.failures + dut_llr.u_llr_chk.failures);
    end
    finish_test();
  end

endmodule
