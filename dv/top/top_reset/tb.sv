// Resets in mid-traffic

module tb
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
);

  localparam int Samples = 2 * SymbolsPerBeat;
  localparam logic [7:0] BeatLevel = 8'd100;

  // Expected beat power
  localparam int BeatPower = 256 * 100 * 100;

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  logic [31:0] data;
  logic [1:0] resp;
  longint unsigned edge2;

  // Traffic in the background
  task automatic traffic(input int beats);
    fork
      h.u_adc.play(beats);
    join_none
  endtask

  task automatic expect_power(input int expected, input string what);
    logic [31:0] value;
    repeat (40) @(posedge h.clk);
    h.read(h.RegFePower, value);
    h.check(value[23:0] == expected, $sformatf("%s: FE_POWER reads %0d, expected %0d", what,
                                               value[23:0], expected));
  endtask

  // Release reset to edge 2
  task automatic release_reset();
    h.rst_n <= 1'b1;
    repeat (2) @(posedge h.clk);
    edge2 = h.cycle;
  endtask

  // Assert reset between edges
  task automatic assert_reset_async();
    @(negedge h.clk);
    h.rst_n = 1'b0;
  endtask

  initial begin
    h.watchdog_limit = 40000;
    h.u_adc.open_files(h.data_path("adc.hex"), "");
    h.u_adc.set_pace(chd_tb_pkg::PaceEvery);

    // Start with a non-default mode
    $display("[%0d] reset and start traffic", h.cycle);
    h.hard_reset();
    h.write(h.RegMode, 32'h1);
    h.write(h.RegCdFixed, 32'h0064);
    traffic(200);

    // Hard reset in mid-traffic
    repeat (120) @(posedge h.clk);
    $display("[%0d] hard reset with ADC beats flowing", h.cycle);
    assert_reset_async();
    wait fork;
    repeat (3) @(posedge h.clk);

    // Check early beats ignored
    $display("[%0d] release; beats at edges 1 and 2, none after", h.cycle);
    h.rst_n <= 1'b1;
    h.u_adc.drive_value(BeatLevel);
    @(posedge h.clk);
    @(posedge h.clk);
    h.u_adc.drive_value(8'd0, 0);
    expect_power(0, "beats at edges 1 and 2");
    h.expect_read(h.RegMode, 32'h3, 32'h0, "MODE after reset");
    h.expect_read(h.RegCdFixed, 32'hFFFF, 32'h0, "CD_FIXED after reset");

    // Transfer right after reset
    traffic(100);
    repeat (60) @(posedge h.clk);
    $display("[%0d] hard reset, then a write, a read and a beat in the first cycle", h.cycle);
    assert_reset_async();
    wait fork;
    repeat (3) @(posedge h.clk);
    release_reset();
    h.u_adc.drive_value(BeatLevel);
    fork
      begin
        h.u_axil.write(h.RegCdFixed, 32'h0123, resp, 4'hf, 1);
        h.check(resp == 2'b00, "first-cycle write refused");
        h.check(h.u_axil.aw_cycle == edge2 + 1 && h.u_axil.w_cycle == edge2 + 1,
                $sformatf("first-cycle write taken at edges %0d and %0d, expected %0d",
                          h.u_axil.aw_cycle - edge2 + 2, h.u_axil.w_cycle - edge2 + 2, 3));
      end
      begin
        h.u_axil.read(h.RegSeqControl, data, resp, 1);
        h.check(h.u_axil.ar_cycle == edge2 + 1, "first-cycle read not taken at edge 3");
        h.check(resp == 2'b00 && data == 32'h131,
                $sformatf("SEQ_CONTROL reads %h with response %0d after reset", data, resp));
      end
      begin
        @(posedge h.clk);
        h.u_adc.drive_value(8'd0, 0);
      end
    join
    expect_power(BeatPower, "beat at edge 3");
    h.expect_read(h.RegCdFixed, 32'hFFFF, 32'h0123, "first-cycle write");
    h.expect_read(h.RegId, 32'hFFFF_FFFF, 32'h4348_4453, "ID");

    // Soft reset in mid-traffic
    traffic(200);
    repeat (80) @(posedge h.clk);
    $display("[%0d] soft reset with ADC beats flowing", h.cycle);
    h.write(h.RegControl, 32'h1);
    h.expect_read(h.RegControl, 32'h1, 32'h1, "CONTROL.soft_reset");
    wait fork;
    expect_power(0, "beats during the soft reset");
    h.expect_read(h.RegId, 32'hFFFF_FFFF, 32'h4348_4453, "ID during the soft reset");

    // Check beats to release ignored
    $display("[%0d] soft reset release with beats up to the releasing edge", h.cycle);
    fork
      h.write(h.RegControl, 32'h0);
      begin
        while (!(h.s_axil_wvalid && h.s_axil_wready) && !(h.s_axil_awvalid && h.s_axil_awready))
          @(posedge h.clk);
        h.u_adc.drive_value(BeatLevel);
        wait (h.s_axil_bvalid === 1'b1);
        h.u_adc.drive_value(8'd0, 0);
      end
    join
    expect_power(0, "beats up to the edge that clears the soft reset");

    // Beat right after soft reset
    $display("[%0d] soft reset release with a beat in the first cycle after it", h.cycle);
    h.write(h.RegControl, 32'h1);
    repeat (10) @(posedge h.clk);
    fork
      h.write(h.RegControl, 32'h0);
      begin
        wait (h.s_axil_bvalid === 1'b1);
        h.u_adc.drive_value(BeatLevel);
        @(posedge h.clk);
        h.u_adc.drive_value(8'd0, 0);
      end
      begin
        longint unsigned taken_at;
        wait (h.s_axil_bvalid === 1'b1);
        taken_at = h.u_axil.cycle;
        h.u_axil.read(h.RegControl, data, resp, 1);
        h.check(h.u_axil.ar_cycle == taken_at, "read after the soft reset not taken at once");
        h.check(resp == 2'b00 && data == 32'h0, $sformatf(
                "CONTROL reads %h with response %0d after the soft reset", data, resp));
      end
    join
    expect_power(BeatPower, "beat at the edge after the soft reset ends");
    h.expect_read(h.RegCdFixed, 32'hFFFF, 32'h0123, "CD_FIXED across the soft reset");

    h.u_adc.close_files();
    h.finish();
  end

endmodule
