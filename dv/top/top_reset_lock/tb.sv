// Resets in lock

module tb
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
);

  localparam int BeatsPerSuperframe = 8192 / SymbolsPerBeat;

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  int relock_beats;
  int cd_ps_nm;
  mode_t mode;

  // Relock and check the port
  task automatic relock(input string after);
    bit locked;
    h.wait_lock(h.u_adc.beats_played + relock_beats, locked);
    h.check(locked, $sformatf("no frame lock within %0d ADC beats of the %s", relock_beats, after));
    if (locked) $display("[%0d] frame lock again after the %s", h.cycle, after);
  endtask

  // Check a first-cycle read
  task automatic first_cycle_read(input logic [15:0] address, input logic [31:0] expected,
                                  input longint unsigned taken_at, input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    h.u_axil.read(address, data, resp, 1);
    h.check(h.u_axil.ar_cycle == taken_at, $sformatf(
            "%s: read taken at %0d, expected %0d", what, h.u_axil.ar_cycle, taken_at));
    h.check(resp == 2'b00 && data == expected, $sformatf(
            "%s: register %h reads %h with response %0d, expected %h",
            what,
            address,
            data,
            resp,
            expected
            ));
  endtask

  initial begin
    bit locked;
    int llr_beats;
    logic [31:0] status;

    relock_beats = int'(h.setting("relock_beats", 5000));
    cd_ps_nm = int'(h.setting("cd_ps_nm", 0));
    mode = mode_t'(h.setting("mode", 0));
    h.start_chain(chd_tb_pkg::PaceEvery, locked);
    if (locked) begin
      // Hard reset mid-superframe
      h.wait_superframes(3);
      h.u_llr.wait_beats(BeatsPerSuperframe / 2 + 5);
      @(negedge h.clk);
      $display("[%0d] hard reset in lock", h.cycle);
      h.rst_n = 1'b0;
      h.note("hard_reset_cycle", h.cycle);
      repeat (4) @(posedge h.clk);
      h.rst_n <= 1'b1;
      repeat (2) @(posedge h.clk);

      // Read SEQ_CONTROL in the first cycle after reset, with the ADC beat of that cycle.
      // The counter still holds its value from before edge 2 here.
      first_cycle_read(h.RegSeqControl, 32'h131, h.u_axil.cycle + 1,
                       "first read after the hard reset");
      h.expect_read(h.RegCdFixed, 32'hFFFF, 32'h0, "CD_FIXED after the hard reset");
      h.expect_read(h.RegTrSlipCount, 32'hFFFF, 32'h0, "TR_SLIP_COUNT after the hard reset");
      llr_beats = h.u_llr.beats;
      h.note("hard_release_cycle", h.cycle);

      // Set up again and lock
      h.setup_fixed_cd(cd_ps_nm, mode, 0);
      relock("hard reset");

      // Soft reset mid-superframe
      h.wait_superframes(3);
      h.u_llr.wait_beats(BeatsPerSuperframe / 2 + 9);
      $display("[%0d] soft reset in lock", h.cycle);
      h.write(h.RegControl, 32'h1);
      h.note("soft_reset_cycle", h.cycle);
      llr_beats = h.u_llr.beats;
      repeat (12) @(posedge h.clk);
      h.check(h.u_llr.beats == llr_beats, "LLR beats during the soft reset");

      // Clear and read at once
      fork
        h.write(h.RegControl, 32'h0);
        begin
          // The counter has already moved past the edge that performed the write
          wait (h.s_axil_bvalid === 1'b1);
          first_cycle_read(h.RegControl, 32'h0, h.u_axil.cycle, "first read after the soft reset");
        end
      join
      h.u_llr.restart();
      h.note("soft_release_cycle", h.cycle);
      h.expect_read(h.RegCdFixed, 32'hFFFF, 32'(cd_ps_nm) & 32'hFFFF,
                    "CD_FIXED across the soft reset");
      h.expect_read(h.RegTrSlipCount, 32'hFFFF, 32'h0, "TR_SLIP_COUNT after the soft reset");
      h.read(h.RegStatus, status);
      h.check(!status[2], $sformatf("frame_locked right after the soft reset, STATUS %h", status));
      relock("soft reset");
    end
    h.end_chain();
    h.finish();
  end

endmodule
