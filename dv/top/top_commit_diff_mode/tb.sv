// Commits of differential decoding and of the mode in lock

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  localparam int BeatsPerSuperframe = 8192 / SymbolsPerBeat;

  int input_file = 0;
  int output_file = 0;
  int commit_file = 0;
  int slip_file = 0;
  chd_pkg::counter_t slip_count_q = '0;

  // Record the frame synchronizer's beats
  always @(posedge h.clk) begin
    if (h.rst_n === 1'b1) begin
      if (input_file != 0 && h.dut.cpr_fsync_valid && !h.dut.ctl_dp_reset)
        $fwrite(input_file, "%0d %h %h %h\n", h.cycle, h.dut.cpr_fsync_tag.out_beat,
                h.dut.cpr_fsync_marginal, h.dut.cpr_fsync_symbol);
      if (output_file != 0 && h.dut.fsync_llr_valid)
        $fwrite(output_file, "%0d %0d %h %h %h %h %h\n", h.cycle, h.dut.fsync_llr_sf_start,
                h.dut.fsync_llr_tag.out_beat, h.dut.fsync_llr_mask, h.dut.fsync_llr_pilot,
                h.dut.fsync_llr_reference, h.dut.fsync_llr_symbol);
      if (slip_file != 0 && h.dut.fsync_ctl_status.slip_count != slip_count_q)
        $fwrite(slip_file, "%0d %0d\n", h.cycle, h.dut.fsync_ctl_status.slip_count);
      slip_count_q <= h.dut.fsync_ctl_status.slip_count;
      if (commit_file != 0 && h.dut.ctl_dp_commit.request)
        $fwrite(commit_file, "%0d %0d %0d %0d\n", h.cycle, h.dut.ctl_dp_commit.out_beat,
                h.dut.ctl_fsync_cfg.mode, h.dut.ctl_fsync_cfg.diff_decode);
    end
  end

  // Commit a setting and wait for it
  task automatic commit(input logic [31:0] mode, input string what);
    logic [31:0] status;
    $display("[%0d] commit of %s at ADC beat %0d", h.cycle, what, h.u_adc.beats_played);
    h.note("commit_cycle", h.cycle);
    h.write(h.RegMode, mode);
    h.write(h.RegCommand, 32'h1);
    do begin
      repeat (64) @(posedge h.clk);
      h.read(h.RegStatus, status);
    end while (status[0] && !h.u_adc.file_ended);
    h.check(!status[0], $sformatf("commit_busy still set after the commit of %s", what));
    h.check(status[2], $sformatf("lock lost across the commit of %s, STATUS %h", what, status));
    $display("[%0d] commit of %s finished", h.cycle, what);
  endtask

  // Stop the records before their files close
  task automatic close_records();
    int files[4] = '{input_file, output_file, commit_file, slip_file};
    input_file = 0;
    slip_file = 0;
    output_file = 0;
    commit_file = 0;
    foreach (files[i]) $fclose(files[i]);
  endtask

  initial begin
    bit locked;
    int switch_beat;

    switch_beat = int'(h.setting("switch_beat", 0));
    input_file = $fopen(h.data_path("fsync_input.txt"), "w");
    output_file = $fopen(h.data_path("fsync_output.txt"), "w");
    commit_file = $fopen(h.data_path("commits.txt"), "w");
    slip_file = $fopen(h.data_path("slip_counts.txt"), "w");
    h.start_chain(chd_tb_pkg::PaceEvery, locked);
    if (locked) begin
      h.u_llr.check_mode = 0;

      // Differential decoding first, mid-superframe
      h.wait_superframes(1);
      h.u_llr.wait_beats(BeatsPerSuperframe / 3);
      commit(32'h2, "differential decoding");
      h.check(h.u_adc.beats_played < switch_beat - BeatsPerSuperframe / 2,
              $sformatf("differential decoding committed after ADC beat %0d, switch at %0d",
                        h.u_adc.beats_played, switch_beat));

      // Then 16QAM, half a superframe ahead of the switch
      while (h.u_adc.beats_played < switch_beat - BeatsPerSuperframe / 2) @(posedge h.clk);
      commit(32'h3, "16QAM");
    end
    h.end_chain();
    close_records();
    h.finish();
  end

endmodule
