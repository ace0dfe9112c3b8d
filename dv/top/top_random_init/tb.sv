// Start from a random initial state

module tb
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  logic [31:0] value;

  initial begin
    h.watchdog_limit = 20000;
    h.u_adc.open_files(h.data_path("adc.hex"), "");
    h.u_adc.set_pace(chd_tb_pkg::PaceEvery);

    // Reset from random state
    $display("[%0d] reset from a random initial state", h.cycle);
    h.hard_reset();

    // Registers hold their reset values
    h.expect_read(h.RegId, 32'hFFFF_FFFF, 32'h4348_4453, "ID");
    h.expect_read(h.RegVersion, 32'hFFFF_FFFF, {8'd1, 8'd0, 16'(SymbolsPerBeat)}, "VERSION");
    h.expect_read(h.RegControl, 32'hFFFF_FFFF, 32'h0, "CONTROL");
    h.expect_read(h.RegMode, 32'hFFFF_FFFF, 32'h0, "MODE");
    h.expect_read(h.RegCdFixed, 32'hFFFF_FFFF, 32'h0, "CD_FIXED");
    h.expect_read(h.RegSeqControl, 32'hFFFF_FFFF, 32'h131, "SEQ_CONTROL");
    h.expect_read(h.RegIrqStatus, 32'hFFFF_FFFF, 32'h0, "IRQ_STATUS");
    h.expect_read(h.RegFePower, 32'h00FF_FFFF, 32'h0, "FE_POWER");
    h.expect_read(h.RegTrOverflowCount, 32'hFFFF_FFFF, 32'h0, "TR_OVERFLOW_COUNT");
    h.expect_read(h.RegFsyncSlipCount, 32'hFFFF_FFFF, 32'h0, "FSYNC_SLIP_COUNT");
    h.expect_read(h.RegFsyncStatus, 32'h0000_0001, 32'h0, "FSYNC_STATUS.locked");
    h.check(h.fec_valid === 1'b0 && h.irq === 1'b0 && h.m_axi_awvalid === 1'b0,
            "LLR valid, interrupt or capture request active after reset");

    // Run traffic past centring
    $display("[%0d] 1,200 ADC beats", h.cycle);
    h.u_adc.play(1200);
    h.u_adc.stop();
    h.read(h.RegFePower, value);
    h.check(value[23:0] != 0, "FE_POWER is zero after traffic");
    h.read(h.RegStatus, value);
    $display("[%0d] acquisition step %0d", h.cycle, value[6:4]);
    h.check(value[6:4] inside {[1 : 6]}, $sformatf("sequencer in step %0d after traffic", value[6:4]));

    h.u_adc.close_files();
    h.finish();
  end

endmodule
