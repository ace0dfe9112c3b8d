// FFT output saturation

module chd_fft_saturate #(
    parameter int InWidth  = 16,
    parameter int OutWidth = 14
) (
    input logic signed [InWidth-1:0] value,
    output logic signed [OutWidth-1:0] clipped,
    output logic saturated
);

  localparam logic signed [OutWidth-1:0] Max = $signed({1'b0, {(OutWidth - 1) {1'b1}}});
  localparam logic signed [OutWidth-1:0] Min = $signed({1'b1, {(OutWidth - 1) {1'b0}}});

  logic [InWidth-OutWidth:0] head;

  // Detect overflowed head bits
  assign head = value[InWidth-1:OutWidth-1];
  assign saturated = !((&head) || !(|head));

  always_comb begin
    if (!saturated) begin
      clipped = $signed(value[OutWidth-1:0]);
    end else if (value[InWidth-1]) begin
      clipped = Min;
    end else begin
      clipped = Max;
    end
  end

endmodule
