// Sequential restoring divider

module chd_llr_divider #(
    parameter int NumeratorWidth = 32,
    parameter int DenominatorWidth = 32,
    parameter int QuotientWidth = 16
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  logic                        start,
    input  logic [  NumeratorWidth-1:0] numerator,
    input  logic [DenominatorWidth-1:0] denominator,
    output logic                        done,
    output logic [   QuotientWidth-1:0] quotient
);

  localparam int CountWidth = $clog2(NumeratorWidth + 1);
  localparam logic [QuotientWidth-1:0] QuotientMax = '1;

  logic busy_q;
  logic [CountWidth-1:0] count_q;
  logic [NumeratorWidth-1:0] numerator_q;
  logic [DenominatorWidth-1:0] denominator_q;
  logic [DenominatorWidth-1:0] remainder_q;
  logic [NumeratorWidth-1:0] quotient_q;
  logic [DenominatorWidth:0] remainder_shift;
  logic [DenominatorWidth+1:0] remainder_trial;
  logic take;

  // Shift in one numerator bit and try the subtraction
  assign remainder_shift = {remainder_q, numerator_q[NumeratorWidth-1]};
  assign remainder_trial = {1'b0, remainder_shift} - {2'b00, denominator_q};
  assign take = !remainder_trial[DenominatorWidth+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      count_q <= '0;
      done <= 1'b0;
    end else if (clear) begin
      busy_q <= 1'b0;
      count_q <= '0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy_q  <= 1'b1;
        count_q <= CountWidth'(NumeratorWidth);
      end else if (busy_q) begin
        count_q <= count_q - 1'b1;
        if (count_q == CountWidth'(1)) begin
          busy_q <= 1'b0;
          done   <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      numerator_q <= numerator;
      denominator_q <= denominator;
      remainder_q <= '0;
      quotient_q <= '0;
    end else if (busy_q) begin
      numerator_q <= {numerator_q[NumeratorWidth-2:0], 1'b0};
      remainder_q <= take ? remainder_trial[DenominatorWidth-1:0]
          : remainder_shift[DenominatorWidth-1:0];
      quotient_q <= {quotient_q[NumeratorWidth-2:0], take};
    end
  end

  // Saturate a quotient wider than the result or a zero divisor
  always_comb begin
    quotient = quotient_q[QuotientWidth-1:0];
    if (denominator_q == '0) begin
      quotient = QuotientMax;
    end else if (NumeratorWidth > QuotientWidth) begin
      if (|(quotient_q >> QuotientWidth)) begin
        quotient = QuotientMax;
      end
    end
  end

endmodule
