// Demapper testbench

module tb
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
);

  localparam int P = SymbolsPerBeat;
  localparam int SymbolBits = Pols * P * $bits(symbol_t);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ctl_dp_reset = 1'b0;
  commit_t ctl_dp_commit = '0;
  llr_cfg_t ctl_llr_cfg = '0;
  llr_ctrl_t ctl_llr_ctrl = '0;
  logic fsync_llr_valid = 1'b0;
  symbol_t [Pols-1:0][P-1:0] fsync_llr_symbol = '0;
  logic [P-1:0] fsync_llr_mask = '0;
  logic [P-1:0] fsync_llr_pilot = '0;
  logic [Pols-1:0][P-1:0][1:0] fsync_llr_reference = '0;
  logic fsync_llr_sf_start = 1'b0;
  beat_tag_t fsync_llr_tag = '0;

  `include "llr_dut.svh"

  always #1 clk = !clk;

  `include "../model_common/params.svh"

  int applied_cycle = -1;
  int dump_handle;
  int beats_out = 0;
  int ring_handle;
  llr_ring_t ring_logged = '0;

  // Record every change of the ring estimate port
  always @(posedge clk) begin
    if (rst_n && applied_cycle >= 0 && llr_mimo_ring != ring_logged) begin
      $fdisplay(ring_handle, "%0d %0d %0d", applied_cycle, llr_mimo_ring.valid,
                llr_mimo_ring.offset);
      ring_logged <= llr_mimo_ring;
    end
  end

  // Record output beats and cycles
  always @(posedge clk) begin
    if (rst_n && applied_cycle >= 0) begin
      if (llr_fec_valid) begin
        $fdisplay(dump_handle, "%0d %0d %0d %h %h", applied_cycle, llr_fec_sf_start, llr_fec_mode,
                  llr_fec_mask, llr_fec_llr);
        beats_out++;
        checks++;
        if (!ctl_llr_ctrl.frame_locked || ctl_dp_reset) begin
          errors++;
          $error("output valid without frame lock or in soft reset");
        end
      end
    end
  end

  initial begin
    int stimulus;
    int controls;
    int valid;
    int beat;
    int sf_start;
    logic [P-1:0] mask;
    logic [P-1:0] pilot;
    logic [Pols*P*2-1:0] reference;
    logic [SymbolBits-1:0] value;
    int locked;
    int reset;
    int ring_clear;
    int total;
    int status_handle;
    if (!$value$plusargs("data_dir=%s", data_dir)) $fatal(1, "missing +data_dir");
    read_params();
    params_ready = 1'b1;
    total = params["cycles"];
    ctl_llr_cfg.mode = mode_t'(params["initial_mode"]);
    stimulus = $fopen({data_dir, "/stimulus.hex"}, "r");
    controls = $fopen({data_dir, "/controls.hex"}, "r");
    dump_handle = $fopen({data_dir, "/dump.txt"}, "w");
    ring_handle = $fopen({data_dir, "/ring.txt"}, "w");
    if (stimulus == 0 || controls == 0 || dump_handle == 0) $fatal(1, "cannot open the data files");
    $display("tb: P = %0d, %0d cycles of stimulus", P, total);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    for (int cycle = 0; cycle < total; cycle++) begin
      if ($fscanf(
              stimulus,
              "%h %h %h %h %h %h %h\n",
              valid,
              beat,
              sf_start,
              mask,
              pilot,
              reference,
              value
          ) != 7) begin
        $fatal(1, "stimulus line %0d unreadable", cycle);
      end
      if ($fscanf(controls, "%d %d %d\n", locked, reset, ring_clear) != 3)
        $fatal(1, "control line %0d unreadable", cycle);
      applied_cycle <= cycle;
      fsync_llr_valid <= valid[0];
      fsync_llr_tag.out_beat <= 16'(beat);
      fsync_llr_tag.in_beat <= 16'(beat);
      fsync_llr_sf_start <= sf_start[0];
      fsync_llr_mask <= mask;
      fsync_llr_pilot <= pilot;
      fsync_llr_reference <= reference;
      fsync_llr_symbol <= value;
      ctl_llr_ctrl.frame_locked <= locked[0];
      ctl_llr_ctrl.ring_clear <= ring_clear[0];
      ctl_dp_reset <= reset[0];
      ctl_dp_commit <= '0;
      if (cycle == params["commit_cycle"]) begin
        ctl_dp_commit.request <= 1'b1;
        ctl_dp_commit.out_beat <= 16'(params["commit_beat"]);
        ctl_llr_cfg.mode <= mode_t'(params["commit_mode"]);
        $display("tb: commit of mode %0d for beat %0d in cycle %0d", params["commit_mode"],
                 params["commit_beat"], cycle);
      end
      if (cycle % 1000 == 0) begin
        $display("tb: cycle %0d of %0d, %0d output beats, noise variance %0d (valid %0d)", cycle,
                 total, beats_out, int'(llr_ctl_status.noise_variance),
                 int'(llr_ctl_status.noise_valid));
      end
      @(posedge clk);
    end
    fsync_llr_valid <= 1'b0;
    repeat (100) @(posedge clk);
    $fclose(dump_handle);
    $fclose(ring_handle);
    status_handle = $fopen({data_dir, "/status.txt"}, "w");
    $fdisplay(status_handle, "%0d %0d", int'(llr_ctl_status.noise_variance),
              int'(llr_ctl_status.noise_valid));
    $fclose(status_handle);
    $display("tb: %0d output beats, final noise variance %0d", beats_out,
             int'(llr_ctl_status.noise_variance));
    if (dut_llr.u_llr_chk.failures > 0) begin
      errors += dut_llr.u_llr_chk.failures;
      $display("tb: %0d assertion failures in the bound checker", dut_llr.u_llr_chk.failures);
    end
    finish_test();
  end

endmodule
