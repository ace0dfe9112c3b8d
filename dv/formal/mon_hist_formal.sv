// Histogram request proof harness

module mon_hist_formal
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 2
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   ctl_dp_reset,
    input logic                                   hist_enable,
    input logic                                   hist_freeze,
    input logic                           [1:0]   hist_source,
    input logic                                   mimo_mon_valid,
    input symbol_t [Pols-1:0][SymbolsPerBeat-1:0] mimo_mon_symbol,
    input logic                                   cpr_mon_valid,
    input symbol_t [Pols-1:0][SymbolsPerBeat-1:0] cpr_mon_symbol,
    input hist_request_t                          ctl_mon_hist_request
);

  hist_response_t mon_ctl_hist_response;

  chd_mon_hist #(
      .SymbolsPerBeat(SymbolsPerBeat)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_dp_reset         (ctl_dp_reset),
      .hist_enable          (hist_enable),
      .hist_freeze          (hist_freeze),
      .hist_source          (hist_source),
      .mimo_mon_valid       (mimo_mon_valid),
      .mimo_mon_symbol      (mimo_mon_symbol),
      .cpr_mon_valid        (cpr_mon_valid),
      .cpr_mon_symbol       (cpr_mon_symbol),
      .ctl_mon_hist_request (ctl_mon_hist_request),
      .mon_ctl_hist_response(mon_ctl_hist_response)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Age the outstanding request
  logic outstanding_q;
  logic [2:0] age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
      age_q <= '0;
    end else if (ctl_mon_hist_request.valid) begin
      outstanding_q <= 1'b1;
      age_q <= 3'd1;
    end else if (mon_ctl_hist_response.valid) begin
      outstanding_q <= 1'b0;
      age_q <= '0;
    end else if (outstanding_q && age_q != '1) begin
      age_q <= age_q + 1'b1;
    end
  end

  // Send one request at a time, as the register slave does.
  always_comb begin
    if (outstanding_q && !mon_ctl_hist_response.valid) assume (!ctl_mon_hist_request.valid);
  end

  // Check the properties
  always_comb begin
    if (started && rst_n) begin
      response_needs_request: assert (!mon_ctl_hist_response.valid || outstanding_q);
      response_not_early: assert (!mon_ctl_hist_response.valid || age_q >= 3'd2);
      response_within_three: assert (!outstanding_q || age_q <= 3'd3);
    end
  end

endmodule
