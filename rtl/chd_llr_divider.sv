// Sequential restoring divider

module chd_llr_divider #(
    parameter int NumeratorWidth = 32,
    parameter int DenominatorWidth = 32,
    parameter int QuotientWidth = 16,
    localparam int Halves = (DenominatorWidth > 16) ? 2 : 1,
    localparam int LowWidth = (Halves == 2) ? DenominatorWidth / 2 : DenominatorWidth,
    localparam int HighWidth = DenominatorWidth - LowWidth
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  logic                        start,
    input  logic [  NumeratorWidth-1:0] numerator,
    input  logic [DenominatorWidth-1:0] denominator,
    input  logic [DenominatorWidth-1:0] remainder_start,
    output logic                        done,
    output logic [   QuotientWidth-1:0] quotient
);

  localparam int CountWidth = $clog2(NumeratorWidth + 1);
  localparam logic [QuotientWidth-1:0] QuotientMax = '1;

  logic busy_q;
  logic phase_q;
  logic last_phase;
  logic [CountWidth-1:0] count_q;
  logic [NumeratorWidth-1:0] numerator_q;
  logic [DenominatorWidth-1:0] denominator_q;
  logic [DenominatorWidth-1:0] remainder_q;
  logic [NumeratorWidth-1:0] quotient_q;
  logic [DenominatorWidth:0] remainder_shift;
  logic [LowWidth:0] low_trial;
  logic [DenominatorWidth-1:0] difference;
  logic borrow;
  logic take;

  assign last_phase = (Halves == 1) || phase_q;

  // Shift and trial subtract
  assign remainder_shift = {remainder_q, numerator_q[NumeratorWidth-1]};
  assign low_trial = {1'b0, remainder_shift[LowWidth-1:0]} - {1'b0, denominator_q[LowWidth-1:0]};

  // Subtract a wide divisor in two cycles, the low half first, so that no
  // cycle holds a carry chain longer than half the divisor
  if (Halves == 2) begin : g_split
    logic [LowWidth-1:0] low_difference_q;
    logic low_borrow_q;
    logic [HighWidth:0] high_trial;

    always_ff @(posedge clk) begin
      if (busy_q && !phase_q) begin
        low_difference_q <= low_trial[LowWidth-1:0];
        low_borrow_q <= low_trial[LowWidth];
      end
    end

    assign high_trial = {1'b0, remainder_shift[DenominatorWidth-1:LowWidth]}
        - {1'b0, denominator_q[DenominatorWidth-1:LowWidth]} - (HighWidth + 1)'(low_borrow_q);
    assign difference = {high_trial[HighWidth-1:0], low_difference_q};
    assign borrow = high_trial[HighWidth];
  end else begin : g_whole
    assign difference = low_trial[LowWidth-1:0];
    assign borrow = low_trial[LowWidth];
  end

  // Take difference unless borrowed
  assign take = remainder_shift[DenominatorWidth] || !borrow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      phase_q <= 1'b0;
      count_q <= '0;
      done <= 1'b0;
    end else if (clear) begin
      busy_q <= 1'b0;
      phase_q <= 1'b0;
      count_q <= '0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy_q  <= 1'b1;
        phase_q <= 1'b0;
        count_q <= CountWidth'(NumeratorWidth);
      end else if (busy_q) begin
        phase_q <= (Halves == 2) && !phase_q;
        if (last_phase) begin
          count_q <= count_q - 1'b1;
          if (count_q == CountWidth'(1)) begin
            busy_q <= 1'b0;
            done   <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      numerator_q <= numerator;
      denominator_q <= denominator;
      remainder_q <= remainder_start;
      quotient_q <= '0;
    end else if (busy_q && last_phase) begin
      numerator_q <= {numerator_q[NumeratorWidth-2:0], 1'b0};
      remainder_q <= take ? difference : remainder_shift[DenominatorWidth-1:0];
      quotient_q  <= {quotient_q[NumeratorWidth-2:0], take};
    end
  end

  // Saturate overflow and zero divisor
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
