// Tap accumulator preset

module chd_mimo_tap_preset;

  // Force every accumulator while the testbench raises preset_on. A released variable keeps
  // the forced value until its next assignment, so a preset must fall where updates, moves
  // and loads are held off.
  for (genvar filter = 0; filter < chd_mimo_pkg::Filters; filter++) begin : g_filter
    for (genvar index = 0; index < chd_mimo_pkg::Taps; index++) begin : g_tap
      always @(posedge tb.preset_on) begin
        force tb.dut.g_filter[filter].u_update.u_taps.g_tap[index].u_tap.acc_re_q = tb.preset_acc[filter][index].re;
        force tb.dut.g_filter[filter].u_update.u_taps.g_tap[index].u_tap.acc_im_q = tb.preset_acc[filter][index].im;
      end

      always @(negedge tb.preset_on) begin
        release tb.dut.g_filter[filter].u_update.u_taps.g_tap[index].u_tap.acc_re_q;
        release tb.dut.g_filter[filter].u_update.u_taps.g_tap[index].u_tap.acc_im_q;
      end
    end
  end

endmodule

bind tb chd_mimo_tap_preset u_tap_preset ();
