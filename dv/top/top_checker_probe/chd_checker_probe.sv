// Faults forced into the invariant checkers

module chd_chain_probe (
    input logic clk
);

  // Inject a false gearbox drop
  initial begin
    longint dropped;
    @(tb.probe_chain);
    @(negedge clk);
    dropped = u_chd_chain_chk.beats_dropped + 1;
    force u_chd_chain_chk.beats_dropped = dropped;
    @(negedge clk);
    release u_chd_chain_chk.beats_dropped;
  end

endmodule

module chd_llr_probe (
    input logic clk
);

  // Clear the checker's own copy of the symbols for a few beats, so every bit it expects is 0.
  // A force on the checker's input port would reach chd_llr as well, because the simulator joins
  // the port to the design's net.
  initial begin
    @(tb.probe_llr);
    @(negedge clk);
    force u_llr_chk.symbol_q = '0;
    repeat (4) @(negedge clk);
    release u_llr_chk.symbol_q;
  end

endmodule

module chd_cpr_probe
  import chd_pkg::*;
(
    input logic clk
);

  logic [Pols-1:0][15:0] turned;

  // Turn the carry the checker sees by half a turn for one cycle. The checker has no copy of its
  // own here, so the force may reach chd_cpr's register too.
  initial begin
    @(tb.probe_cpr);
    @(negedge clk);
    turned = u_chd_cpr_chk.carry ^ {Pols{16'h8000}};
    force u_chd_cpr_chk.carry = turned;
    @(negedge clk);
    release u_chd_cpr_chk.carry;
  end

endmodule

bind chd_tr chd_chain_probe u_chd_chain_probe (.clk(clk));

bind chd_llr chd_llr_probe u_chd_llr_probe (.clk(clk));

bind chd_cpr chd_cpr_probe u_chd_cpr_probe (.clk(clk));
