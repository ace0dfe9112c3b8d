// Response multiply of a range of bins

module chd_cdc_bin_group
  import chd_pkg::*;
  import chd_cdc_table_pkg::*;
#(
    parameter  int Points     = 64,
    parameter  int FirstBin   = 0,
    parameter  int Bins       = 16,
    parameter  int BranchBins = 16,
    localparam int Branches   = (Bins + BranchBins - 1) / BranchBins
) (
    input logic clk,

    input logic      [         6:0]           valid_stage,
    input spectrum_t [    Bins-1:0][Pols-1:0] spectrum_h0,
    input tau_t      [Branches-1:0]           tau,
    input logic      [    Bins-1:0][    15:0] phase_h1,
    input logic      [    Bins-1:0][    11:0] magnitude,

    output spectrum_t [Bins-1:0][Pols-1:0] spectrum_h7
);

  localparam int CentreRange = Points / 16;
  localparam int CentreBits = $clog2(Points) - 3;
  localparam int FirstBranch = FirstBin / BranchBins;

  // Multiply each bin of the range
  for (genvar index = 0; index < Bins; index++) begin : g_bin
    localparam int Bin = FirstBin + index;

    chd_cdc_bin #(
        .Points  (Points),
        .Bin     (Bin),
        .Centring(!cdc_magnitude_flat(Points, Bin + CentreRange, 1 << CentreBits))
    ) u_bin (
        .clk        (clk),
        .valid_stage(valid_stage),
        .spectrum_h0(spectrum_h0[index]),
        .tau        (tau[Bin/BranchBins-FirstBranch]),
        .phase_h1   (phase_h1[index]),
        .magnitude  (magnitude[index]),
        .spectrum_h7(spectrum_h7[index])
    );
  end

endmodule
