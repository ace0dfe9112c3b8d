// Timing loop filter

module chd_tr_loop
  import chd_pkg::*;
#(
    localparam int WidthError = 18,
    localparam int PhaseFracBits = 28,
    localparam int WidthPhase = 31,
    localparam int WidthLock = 26,
    localparam int WidthStep = WidthError + 11
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic        [           3:0] kp_shift,
    input  logic        [           3:0] ki_shift,
    input  logic                         loop_enable,
    input  logic                         loop_reset,
    input  logic                         rate_preload,
    input  freq_t                        preload_rate,
    input  logic                         block_valid,
    input  logic                         slip_done,
    input  logic                         error_valid,
    input  logic signed [WidthError-1:0] error,
    input  logic signed [WidthError-1:0] error_real,
    output logic                         tau_valid,
    output tau_t                         tau,
    output slip_t                        slip,
    output tau_t                         tau_status,
    output freq_t                        rate,
    output logic                         locked,
    output logic                         slip_event
);

  localparam logic signed [WidthPhase-1:0] SlipThreshold = WidthPhase'(3 * 2 ** (PhaseFracBits - 2));
  localparam logic signed [WidthPhase-1:0] OneSample = WidthPhase'(2 ** PhaseFracBits);
  localparam logic signed [FreqWidth-1:0] RateMax = FreqWidth'(2 ** (FreqWidth - 1) - 1);
  // The average is 512 times the mean real part of the normalized determinant
  localparam int LockShift = 9;
  localparam logic signed [WidthLock-1:0] LockEnter = WidthLock'(2048 * 2 ** LockShift);
  localparam logic signed [WidthLock-1:0] LockExit = WidthLock'(1024 * 2 ** LockShift);
  localparam logic [6:0] LockUpdates = 7'd64;
  localparam int TauShift = PhaseFracBits - TauFracBits;
  localparam logic [6:0] PendingBlocks = 7'd64;

  logic update;
  logic update_s1;
  logic signed [WidthPhase-1:0] delta_s1;
  logic signed [WidthPhase-1:0] phase_q;
  logic signed [WidthPhase-1:0] phase_next;
  freq_t rate_q;
  logic pending_q;
  logic [6:0] pending_blocks_q;
  logic pending_expired;
  logic signed [WidthLock-1:0] lock_average_q;
  logic [6:0] lock_count_q;
  logic locked_q;

  assign update = error_valid && loop_enable && !loop_reset;

  // Form proportional and integral terms
  logic signed [WidthPhase-1:0] proportional;
  logic signed [WidthStep-1:0] integral_step;
  logic signed [WidthStep-1:0] rate_sum;
  freq_t rate_next;

  always_comb begin
    proportional = (WidthPhase'(error) <<< 11) >>> kp_shift;
    integral_step = (WidthStep'(error) <<< 10) >>> ki_shift;
    rate_sum = WidthStep'(rate_q) + integral_step;
    if (rate_sum > WidthStep'(RateMax)) begin
      rate_next = RateMax;
    end else if (rate_sum < -WidthStep'(RateMax)) begin
      rate_next = -RateMax;
    end else begin
      rate_next = FreqWidth'(rate_sum);
    end
  end

  // Update integrator and lock average
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_s1 <= 1'b0;
      rate_q <= '0;
      lock_average_q <= '0;
    end else if (clear || loop_reset) begin
      update_s1 <= 1'b0;
      rate_q <= '0;
      lock_average_q <= '0;
    end else begin
      update_s1 <= update;
      if (rate_preload) begin
        rate_q <= preload_rate;
      end else if (update) begin
        rate_q <= rate_next;
      end
      if (update) begin
        lock_average_q <= lock_average_q + WidthLock'(error_real) - (lock_average_q >>> LockShift);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (update) begin
      delta_s1 <= WidthPhase'(rate_q) + proportional;
    end
  end

  // Decide slips on previous phase
  slip_t slip_next;

  always_comb begin
    slip_next = SlipNone;
    if (!pending_q) begin
      if (phase_q > SlipThreshold) begin
        slip_next = SlipAdvance;
      end else if (phase_q < -SlipThreshold) begin
        slip_next = SlipRetard;
      end
    end
    case (slip_next)
      SlipAdvance: phase_next = phase_q + delta_s1 - OneSample;
      SlipRetard: phase_next = phase_q + delta_s1 + OneSample;
      default: phase_next = phase_q + delta_s1;
    endcase
  end

  // Update phase and strobe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
      tau_valid <= 1'b0;
      tau <= '0;
      slip <= SlipNone;
      slip_event <= 1'b0;
    end else if (clear) begin
      phase_q <= '0;
      tau_valid <= 1'b0;
      tau <= '0;
      slip <= SlipNone;
      slip_event <= 1'b0;
    end else if (loop_reset) begin
      phase_q <= '0;
      tau_valid <= 1'b1;
      tau <= '0;
      slip <= SlipNone;
      slip_event <= 1'b0;
    end else begin
      tau_valid  <= update_s1;
      slip_event <= update_s1 && slip_next != SlipNone;
      if (update_s1) begin
        phase_q <= phase_next;
        tau <= TauWidth'(phase_next >>> TauShift);
        slip <= slip_next;
      end
    end
  end

  // A slip stays pending until its block returns. It is dropped after 64 blocks without it,
  // so a slip lost on the way cannot stop later slips.
  assign pending_expired = block_valid && pending_blocks_q == PendingBlocks - 7'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      pending_blocks_q <= '0;
    end else if (clear || loop_reset) begin
      pending_q <= 1'b0;
      pending_blocks_q <= '0;
    end else if (update_s1 && slip_next != SlipNone) begin
      pending_q <= 1'b1;
      pending_blocks_q <= '0;
    end else if (slip_done || pending_expired) begin
      pending_q <= 1'b0;
      pending_blocks_q <= '0;
    end else if (pending_q && block_valid) begin
      pending_blocks_q <= pending_blocks_q + 7'd1;
    end
  end

  // Detect lock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_count_q <= '0;
      locked_q <= 1'b0;
    end else if (clear || loop_reset || !loop_enable) begin
      lock_count_q <= '0;
      locked_q <= 1'b0;
    end else if (update_s1) begin
      if (lock_average_q < LockExit) begin
        lock_count_q <= '0;
        locked_q <= 1'b0;
      end else if (lock_average_q > LockEnter) begin
        if (lock_count_q != LockUpdates) begin
          lock_count_q <= lock_count_q + 7'd1;
        end
        if (lock_count_q + 7'd1 >= LockUpdates) begin
          locked_q <= 1'b1;
        end
      end else begin
        lock_count_q <= '0;
      end
    end
  end

  // Report status
  assign tau_status = TauWidth'(phase_q >>> TauShift);
  assign rate = rate_q;
  assign locked = locked_q;

endmodule
