// Front-end output captured before a silence and after its return

module tb #(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  `include "../common/capture.svh"

  // Wait until the player has passed a beat
  task automatic wait_beats(input int beats);
    while (h.u_adc.beats_played < beats && !h.u_adc.file_ended) @(posedge h.clk);
  endtask

  initial begin
    int capture_beats;
    int capture_after;

    capture_beats = int'(h.setting("capture_beats", 64));
    capture_after = int'(h.setting("capture_after", 0));
    h.watchdog_limit = h.setting("watchdog_cycles", 20000);
    h.u_adc.open_files(h.data_path("adc.hex"), h.own_path("adc_log.txt"));
    h.u_adc.set_pace(chd_tb_pkg::PaceEvery);
    $display("[%0d] reset", h.cycle);
    h.hard_reset();

    // Commit the lane gains before the first beat
    if (h.setting("fe_gain_0", -1) >= 0) begin
      for (int lane = 0; lane < chd_pkg::Lanes; lane++)
        h.write(h.RegFeGainXi + 16'(4 * lane), 32'(h.setting($sformatf("fe_gain_%0d", lane), 256)));
      h.write(h.RegCommand, 32'h1);
      for (int lane = 0; lane < chd_pkg::Lanes; lane++)
        h.expect_read(h.RegFeGainXi + 16'(4 * lane), 32'h3FF,
                      32'(h.setting($sformatf("fe_gain_%0d", lane), 256)), "lane gain");
      $display("[%0d] lane gains committed", h.cycle);
    end
    fork
      h.u_adc.play(1 << 30);
    join_none

    // Capture chd_fe's output in settled noise, then after the silence
    wait_beats(int'(h.setting("capture_before", 0)));
    run_capture(0, 1, capture_beats, 64'h1000_0000);
    h.check(h.u_adc.beats_played < capture_after, $sformatf(
            "first capture saved after %0d ADC beats, past the second at %0d",
            h.u_adc.beats_played, capture_after));
    wait_beats(capture_after);
    h.check(!h.u_adc.file_ended, "sample file ended before the second capture");
    run_capture(1, 1, capture_beats, 64'h1001_0000);
    h.note("captures", 2);

    while (!h.u_adc.file_ended) @(posedge h.clk);
    h.u_adc.stop();
    h.u_adc.close_files();
    h.note("beats_played", h.u_adc.beats_played);
    $display("[%0d] %0d ADC beats played", h.cycle, h.u_adc.beats_played);
    h.check(h.u_mem.protocol_errors == 0,
            $sformatf("%0d AXI4 protocol errors in the memory model", h.u_mem.protocol_errors));
    h.finish();
  end

endmodule
