// FFT radix-2 butterfly slice

module chd_fft_butterfly #(
    parameter int Width = 14,
    parameter int TopTurns = 0,
    parameter int BottomTurns = 0,
    parameter bit Scale = 1'b1
) (
    input logic clk,
    input logic enable,
    input logic signed [Width-1:0] top_re,
    input logic signed [Width-1:0] top_im,
    input logic signed [Width-1:0] bottom_re,
    input logic signed [Width-1:0] bottom_im,
    output logic signed [Width-1:0] sum_re_q,
    output logic signed [Width-1:0] sum_im_q,
    output logic signed [Width-1:0] diff_re_q,
    output logic signed [Width-1:0] diff_im_q,
    output logic saturated_q
);

  localparam int SumWidth = Width + 2;
  localparam logic signed [SumWidth-1:0] RoundBias = SumWidth'(Scale);

  typedef logic signed [SumWidth-1:0] sum_t;

  sum_t top_rot_re;
  sum_t top_rot_im;
  sum_t bottom_rot_re;
  sum_t bottom_rot_im;
  sum_t sum_re;
  sum_t sum_im;
  sum_t diff_re;
  sum_t diff_im;
  logic signed [Width-1:0] sum_re_clipped;
  logic signed [Width-1:0] sum_im_clipped;
  logic signed [Width-1:0] diff_re_clipped;
  logic signed [Width-1:0] diff_im_clipped;
  logic [3:0] clip;

  // Rotate by (-j)^turns
  function automatic sum_t rotated_re(logic signed [Width-1:0] re, logic signed [Width-1:0] im,
                                      int turns);
    case (turns % 4)
      1: return sum_t'(im);
      2: return -sum_t'(re);
      3: return -sum_t'(im);
      default: return sum_t'(re);
    endcase
  endfunction

  function automatic sum_t rotated_im(logic signed [Width-1:0] re, logic signed [Width-1:0] im,
                                      int turns);
    case (turns % 4)
      1: return -sum_t'(re);
      2: return -sum_t'(im);
      3: return sum_t'(re);
      default: return sum_t'(im);
    endcase
  endfunction

  assign top_rot_re = rotated_re(top_re, top_im, TopTurns);
  assign top_rot_im = rotated_im(top_re, top_im, TopTurns);
  assign bottom_rot_re = rotated_re(bottom_re, bottom_im, BottomTurns);
  assign bottom_rot_im = rotated_im(bottom_re, bottom_im, BottomTurns);

  // Add, subtract and halve
  assign sum_re = (top_rot_re + bottom_rot_re + RoundBias) >>> Scale;
  assign sum_im = (top_rot_im + bottom_rot_im + RoundBias) >>> Scale;
  assign diff_re = (top_rot_re - bottom_rot_re + RoundBias) >>> Scale;
  assign diff_im = (top_rot_im - bottom_rot_im + RoundBias) >>> Scale;

  // Saturate to the output width
  localparam logic signed [Width-1:0] Max = $signed({1'b0, {(Width - 1) {1'b1}}});
  localparam logic signed [Width-1:0] Min = $signed({1'b1, {(Width - 1) {1'b0}}});

  function automatic logic [Width:0] saturate(sum_t value);
    logic [SumWidth-Width:0] head;
    logic saturated;
    head = value[SumWidth-1:Width-1];
    saturated = !((&head) || !(|head));
    if (!saturated) begin
      return {1'b0, value[Width-1:0]};
    end else if (value[SumWidth-1]) begin
      return {1'b1, Min};
    end
    return {1'b1, Max};
  endfunction

  assign {clip[0], sum_re_clipped}  = saturate(sum_re);
  assign {clip[1], sum_im_clipped}  = saturate(sum_im);
  assign {clip[2], diff_re_clipped} = saturate(diff_re);
  assign {clip[3], diff_im_clipped} = saturate(diff_im);

  always_ff @(posedge clk) begin
    if (enable) begin
      sum_re_q <= sum_re_clipped;
      sum_im_q <= sum_im_clipped;
      diff_re_q <= diff_re_clipped;
      diff_im_q <= diff_im_clipped;
      saturated_q <= |clip;
    end
  end

endmodule
