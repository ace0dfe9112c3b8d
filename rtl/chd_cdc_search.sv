// Band centre search and handover

module chd_cdc_search
  import chd_pkg::*;
#(
    parameter  int Points     = 64,
    localparam int CentreBits = $clog2(Points) - 3
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic        centre_enable,
    input logic  [2:0] blocks_log2,
    input logic        search,
    input logic        track,
    input logic        beat_valid,
    input freq_t       freq,

    input logic                                                  block_valid,
    input logic signed [Pols-1:0][Points-1:0][SpectrumWidth-1:0] block_re,
    input logic signed [Pols-1:0][Points-1:0][SpectrumWidth-1:0] block_im,

    output logic signed [CentreBits-1:0] centre,
    output logic                         done
);

  localparam int PointsLog2 = $clog2(Points);
  localparam int Span = Points / 16;
  localparam int BlockWidth = 24;
  localparam int SumWidth = BlockWidth + 7;
  localparam int SettleShift = (PointsLog2 > 8) ? PointsLog2 - 5 : 3;
  localparam int MostBlocksLog2 = 10;
  localparam int CountWidth = MostBlocksLog2 + 1;
  localparam int HalfBinShift = FreqWidth - PointsLog2;
  localparam int QuarterBinShift = HalfBinShift - 1;
  localparam int BinWidth = PointsLog2;

  typedef enum logic [2:0] {
    SearchIdle = 3'd0,
    SearchSettle = 3'd1,
    SearchIntegrate = 3'd2,
    SearchDifference = 3'd3,
    SearchMagnitude = 3'd4,
    SearchDecide = 3'd5,
    SearchDone = 3'd6
  } search_state_t;

  search_state_t state_q;
  logic search_q;
  logic settling_q;
  logic signed [CentreBits-1:0] centre_q;
  logic [3:0] settle_log2;
  logic [CountWidth-1:0] blocks_q;
  logic [CountWidth-1:0] entered_q;
  logic [CountWidth-1:0] summed_q;
  logic entering;

  // Integrate longer while settling. The spread of the imbalance grows with the window
  // width, and the small sizes must resolve a quarter of their wider bin.
  assign settle_log2 = (4'(blocks_log2) + 4'(SettleShift) > 4'(MostBlocksLog2)) ?
      4'(MostBlocksLog2) : 4'(blocks_log2) + 4'(SettleShift);
  assign entering = (state_q == SearchIntegrate) && (entered_q != blocks_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocks_q <= '0;
    end else begin
      blocks_q <= CountWidth'(1) << (settling_q ? settle_log2 : 4'(blocks_log2));
    end
  end

  // Measure window powers
  logic power_valid;
  logic [BlockWidth-1:0] power_upper;
  logic [BlockWidth-1:0] power_lower;

  chd_cdc_power #(
      .Points    (Points),
      .BlockWidth(BlockWidth)
  ) u_power (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear || (state_q == SearchSettle)),
      .in_valid (block_valid && entering),
      .in_re    (block_re),
      .in_im    (block_im),
      .centre   (centre_q),
      .out_valid(power_valid),
      .out_upper(power_upper),
      .out_lower(power_lower)
  );

  // Accumulate one decision in carry-save form
  typedef logic [SumWidth-1:0] sum_t;
  typedef sum_t [1:0] pair_t;

  function automatic pair_t accumulate(pair_t total, sum_t value);
    pair_t result;
    result[0] = total[0] ^ total[1] ^ value;
    result[1] = ((total[0] & total[1]) | (total[0] & value) | (total[1] & value)) << 1;
    return result;
  endfunction

  pair_t upper_q;
  pair_t lower_q;
  sum_t  upper;
  sum_t  lower;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_q   <= '0;
      lower_q   <= '0;
      entered_q <= '0;
      summed_q  <= '0;
    end else if (clear || (state_q == SearchSettle)) begin
      upper_q   <= '0;
      lower_q   <= '0;
      entered_q <= '0;
      summed_q  <= '0;
    end else begin
      if (block_valid && entering) begin
        entered_q <= entered_q + 1'b1;
      end
      if (power_valid) begin
        upper_q  <= accumulate(upper_q, SumWidth'(power_upper));
        lower_q  <= accumulate(lower_q, SumWidth'(power_lower));
        summed_q <= summed_q + 1'b1;
      end
    end
  end

  // Resolve the totals a cycle ahead of the difference stage, where the accumulators are final
  sum_t upper_total_q;
  sum_t lower_total_q;

  assign upper = upper_q[0] + upper_q[1];
  assign lower = lower_q[0] + lower_q[1];

  always_ff @(posedge clk) begin
    upper_total_q <= upper;
    lower_total_q <= lower;
  end

  // Form imbalance and size
  logic signed [SumWidth:0] imbalance_q;
  logic [SumWidth-1:0] size_q;
  logic [SumWidth-1:0] last_size_q;
  logic [1:0] sign_q;
  logic [1:0] last_sign_q;
  logic first_q;
  logic better_back;

  always_ff @(posedge clk) begin
    if (state_q == SearchDifference) begin
      imbalance_q <= $signed({1'b0, upper_total_q}) - $signed({1'b0, lower_total_q});
    end
    if (state_q == SearchMagnitude) begin
      size_q <= imbalance_q[SumWidth] ? SumWidth'(-imbalance_q) : SumWidth'(imbalance_q);
      sign_q <= {imbalance_q[SumWidth], imbalance_q != '0};
    end
  end

  assign better_back = last_size_q < size_q;

  // Choose next centre
  localparam logic [1:0] SignZero = 2'b00;
  localparam logic [1:0] SignUp = 2'b01;

  logic signed [CentreBits:0] widened;
  logic signed [CentreBits:0] stepped;
  logic stepped_in_range;
  logic keep_going;
  logic move;

  assign widened = (CentreBits + 1)'(centre_q);
  assign stepped = (sign_q == SignUp) ? widened + 1'b1 : widened - 1'b1;
  assign stepped_in_range = (stepped >= (CentreBits + 1)'(-Span))
      && (stepped < (CentreBits + 1)'(Span));
  assign keep_going = first_q || (sign_q == last_sign_q);
  assign move = (sign_q != SignZero) && stepped_in_range && (keep_going || better_back);

  // Follow the NCO frequency. A move needs three quarters of a bin, so the move
  // back lies half a bin away.
  freq_t freq_q;
  freq_t up_limit_q;
  freq_t down_limit_q;
  logic signed [BinWidth-1:0] bins_q;
  logic up_q;
  logic down_q;
  logic signed [CentreBits-1:0] limited_q;
  logic follow_q;
  logic signed [FreqWidth:0] rounded;
  freq_t up_limit;

  assign rounded  = (FreqWidth + 1)'(freq_q) + (FreqWidth + 1)'(1 << HalfBinShift);
  assign up_limit = FreqWidth'($signed({centre_q, 2'b11})) <<< QuarterBinShift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_q       <= '0;
      up_limit_q   <= '0;
      down_limit_q <= '0;
      bins_q       <= '0;
      up_q         <= 1'b0;
      down_q       <= 1'b0;
      limited_q    <= '0;
      follow_q     <= 1'b0;
    end else if (clear) begin
      freq_q       <= '0;
      up_limit_q   <= '0;
      down_limit_q <= '0;
      bins_q       <= '0;
      up_q         <= 1'b0;
      down_q       <= 1'b0;
      limited_q    <= '0;
      follow_q     <= 1'b0;
    end else begin
      if (beat_valid) begin
        freq_q <= freq;
      end
      up_limit_q <= up_limit;
      down_limit_q <= up_limit - (FreqWidth'(6) <<< QuarterBinShift);
      bins_q <= BinWidth'(rounded >>> (HalfBinShift + 1));
      up_q <= freq_q > up_limit_q;
      down_q <= freq_q < down_limit_q;
      if (bins_q < BinWidth'(-Span)) begin
        limited_q <= CentreBits'(-Span);
      end else if (bins_q > BinWidth'(Span - 1)) begin
        limited_q <= CentreBits'(Span - 1);
      end else begin
        limited_q <= CentreBits'(bins_q);
      end
      follow_q <= up_q || down_q;
    end
  end

  // Step the search
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= SearchIdle;
      search_q    <= 1'b0;
      settling_q  <= 1'b0;
      centre_q    <= '0;
      first_q     <= 1'b0;
      last_size_q <= '0;
      last_sign_q <= SignZero;
    end else if (clear) begin
      state_q     <= SearchIdle;
      search_q    <= 1'b0;
      settling_q  <= 1'b0;
      centre_q    <= '0;
      first_q     <= 1'b0;
      last_size_q <= '0;
      last_sign_q <= SignZero;
    end else begin
      search_q <= search;
      if (!centre_enable) begin
        state_q  <= search ? SearchDone : SearchIdle;
        centre_q <= '0;
      end else if (search && !search_q) begin
        state_q    <= SearchSettle;
        settling_q <= 1'b0;
        centre_q   <= '0;
        first_q    <= 1'b1;
      end else if (!search) begin
        if (state_q != SearchDone) begin
          state_q <= SearchIdle;
        end
        if (track && follow_q) begin
          centre_q <= limited_q;
        end
      end else begin
        unique case (state_q)
          SearchSettle: state_q <= SearchIntegrate;
          SearchIntegrate: begin
            if (summed_q == blocks_q) begin
              state_q <= SearchDifference;
            end
          end
          SearchDifference: state_q <= SearchMagnitude;
          SearchMagnitude: state_q <= SearchDecide;
          SearchDecide: begin
            // The first sign change of the walk starts the settling walk in place, because
            // near the carrier the imbalance of K blocks is no larger than its spread
            if (!settling_q && !keep_going) begin
              state_q <= SearchSettle;
              settling_q <= 1'b1;
              first_q <= 1'b1;
              last_size_q <= '0;
              last_sign_q <= SignZero;
            end else begin
              if (move) begin
                centre_q <= CentreBits'(stepped);
              end

              // Stop unless the sign holds
              if (move && keep_going) begin
                state_q <= SearchSettle;
              end else begin
                state_q <= SearchDone;
              end
              first_q <= 1'b0;
              last_size_q <= size_q;
              last_sign_q <= sign_q;
            end
          end
          default: ;
        endcase
      end
    end
  end

  assign centre = centre_q;
  assign done   = (state_q == SearchDone);

endmodule
