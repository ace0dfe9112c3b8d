// One adaptive tap

module chd_mimo_tap
  import chd_pkg::*;
  import chd_mimo_pkg::*;
#(
    parameter int GradientWidth = 26,
    parameter int Log2Symbols = 4,
    parameter int ResetRe = 0,
    parameter int Copies = 1
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      clear,
    input  logic                                      step_enable,
    input  logic [GradientWidth-1:0]                  sum_re,
    input  logic [GradientWidth-1:0]                  carry_re,
    input  logic [GradientWidth-1:0]                  sum_im,
    input  logic [GradientWidth-1:0]                  carry_im,
    input  logic [              3:0]                  mu,
    input  logic                                      update,
    input  logic                                      load,
    input  tap_t                                      load_value,
    input  logic                                      move,
    input  acc_t                                      move_value,
    output acc_t                                      accumulator,
    output tap_t                                      tap,
    output tap_t [       Copies-1:0]                  filter_tap,
    output logic [       Copies-1:0][TapSumWidth-1:0] filter_sum,
    output logic [       Copies-1:0][TapSumWidth-1:0] filter_diff
);

  localparam int ScaleShift = 11 - Log2Symbols;
  localparam int TopWidth = AccWidth - AccFracBits;
  localparam int SumTopWidth = TopWidth + 2;
  localparam logic signed [AccWidth-1:0] ResetAcc = AccWidth'(ResetRe) <<< AccFracBits;
  localparam tap_t ResetTap = '{re: TapWidth'(ResetRe), im: '0};
  localparam logic signed [TapSumWidth-1:0] ResetSum = TapSumWidth'(ResetRe);
  localparam logic signed [TapSumWidth-1:0] ResetDiff = -TapSumWidth'(ResetRe);

  logic signed [GradientWidth-1:0] gradient_re;
  logic signed [GradientWidth-1:0] gradient_im;
  logic signed [StepWidth-1:0] scaled_re;
  logic signed [StepWidth-1:0] scaled_im;
  logic signed [StepWidth-1:0] step_re_q;
  logic signed [StepWidth-1:0] step_im_q;
  logic signed [AccWidth-1:0] acc_re_q;
  logic signed [AccWidth-1:0] acc_im_q;
  logic signed [AccWidth:0] next_re;
  logic signed [AccWidth:0] next_im;
  logic overflow;
  logic signed [TapSumWidth-1:0] tap_sum_d;
  logic signed [TapSumWidth-1:0] tap_diff_d;

  // Resolve and scale gradient
  assign gradient_re = sum_re + carry_re;
  assign gradient_im = sum_im + carry_im;
  assign scaled_re   = (StepWidth'(gradient_re) <<< ScaleShift) >>> mu;
  assign scaled_im   = (StepWidth'(gradient_im) <<< ScaleShift) >>> mu;

  always_ff @(posedge clk) begin
    if (step_enable) begin
      step_re_q <= scaled_re;
      step_im_q <= scaled_im;
    end
  end

  // Add the step, freezing the tap if either part leaves the accumulator range
  // Add one part of the step and flag a result outside the accumulator range. A step outside
  // AccWidth + 1 bits always overflows. Otherwise the upper bits are added for both values of
  // the fraction carry and selected by it, so the hold decision does not wait for the full add.
  function automatic logic [AccWidth:0] add_step(logic signed [AccWidth-1:0] acc,
                                                 logic signed [StepWidth-1:0] step);
    logic [AccFracBits:0] fraction;
    logic signed [SumTopWidth-1:0] top_plain;
    logic signed [SumTopWidth-1:0] top_carry;
    logic signed [SumTopWidth-1:0] top;
    logic step_large;
    fraction = {1'b0, acc[AccFracBits-1:0]} + {1'b0, step[AccFracBits-1:0]};
    top_plain = SumTopWidth'($signed(acc[AccWidth-1:AccFracBits])) +
        SumTopWidth'($signed(step[AccWidth:AccFracBits]));
    top_carry = SumTopWidth'($signed(acc[AccWidth-1:AccFracBits])) +
        SumTopWidth'($signed(step[AccWidth:AccFracBits])) + 1'b1;
    top = fraction[AccFracBits] ? top_carry : top_plain;
    step_large = step[StepWidth-1:AccWidth] != {(StepWidth - AccWidth) {step[StepWidth-1]}};
    return {
      step_large || (top[SumTopWidth-1:TopWidth-1] != {3{top[SumTopWidth-1]}}),
      top[TopWidth-1:0],
      fraction[AccFracBits-1:0]
    };
  endfunction

  assign next_re  = add_step(acc_re_q, step_re_q);
  assign next_im  = add_step(acc_im_q, step_im_q);
  assign overflow = next_re[AccWidth] || next_im[AccWidth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_re_q <= ResetAcc;
      acc_im_q <= '0;
    end else if (clear) begin
      acc_re_q <= ResetAcc;
      acc_im_q <= '0;
    end else if (load) begin
      acc_re_q <= {load_value.re, AccFracBits'(0)};
      acc_im_q <= {load_value.im, AccFracBits'(0)};
    end else if (move) begin
      acc_re_q <= move_value.re;
      acc_im_q <= move_value.im;
    end else if (update && !overflow) begin
      acc_re_q <= next_re[AccWidth-1:0];
      acc_im_q <= next_im[AccWidth-1:0];
    end
  end

  assign accumulator = '{re: acc_re_q, im: acc_im_q};

  // Form filter operands
  assign tap.re = acc_re_q[AccWidth-1:AccFracBits];
  assign tap.im = acc_im_q[AccWidth-1:AccFracBits];
  assign tap_sum_d = TapSumWidth'(tap.re) + TapSumWidth'(tap.im);
  assign tap_diff_d = TapSumWidth'(tap.im) - TapSumWidth'(tap.re);

  // Send the filter operands through a registered tree, with the sums formed at its root and
  // one leaf per group of filter slices. The copies load alike and are kept apart to bound the
  // fan-out of every bit. A clear reaches the root at once, so that the first beat after it is
  // filtered with the centre spike.
  localparam int Roots = (Copies + TapFanout - 1) / TapFanout;

  tap_t [Roots-1:0] root_tap;
  logic [Roots-1:0][TapSumWidth-1:0] root_sum;
  logic [Roots-1:0][TapSumWidth-1:0] root_diff;

  for (genvar root = 0; root < Roots; root++) begin : g_root
    (* keep *) tap_t root_tap_q;
    (* keep *) logic [TapSumWidth-1:0] root_sum_q;
    (* keep *) logic [TapSumWidth-1:0] root_diff_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        root_tap_q  <= ResetTap;
        root_sum_q  <= ResetSum;
        root_diff_q <= ResetDiff;
      end else if (clear) begin
        root_tap_q  <= ResetTap;
        root_sum_q  <= ResetSum;
        root_diff_q <= ResetDiff;
      end else begin
        root_tap_q  <= tap;
        root_sum_q  <= tap_sum_d;
        root_diff_q <= tap_diff_d;
      end
    end

    assign root_tap[root]  = root_tap_q;
    assign root_sum[root]  = root_sum_q;
    assign root_diff[root] = root_diff_q;
  end

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    (* keep *) tap_t filter_tap_copy_q;
    (* keep *) logic [TapSumWidth-1:0] filter_sum_copy_q;
    (* keep *) logic [TapSumWidth-1:0] filter_diff_copy_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        filter_tap_copy_q  <= ResetTap;
        filter_sum_copy_q  <= ResetSum;
        filter_diff_copy_q <= ResetDiff;
      end else begin
        filter_tap_copy_q  <= root_tap[copy/TapFanout];
        filter_sum_copy_q  <= root_sum[copy/TapFanout];
        filter_diff_copy_q <= root_diff[copy/TapFanout];
      end
    end

    assign filter_tap[copy]  = filter_tap_copy_q;
    assign filter_sum[copy]  = filter_sum_copy_q;
    assign filter_diff[copy] = filter_diff_copy_q;
  end

endmodule
