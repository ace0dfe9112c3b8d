// Interrupt status

module chd_ctl_irq
  import chd_pkg::*;
  import chd_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only the flags and counters that raise events are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cdc_status_t   cdc_ctl_status,
    input tr_status_t    tr_ctl_status,
    input mimo_status_t  mimo_ctl_status,
    input fsync_status_t fsync_ctl_status,
    input mon_status_t   mon_ctl_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          event_loss_of_signal,
    input logic          event_loss_of_lock,
    input logic          event_timeout,
    input irq_vector_t   irq_clear,
    input irq_vector_t   irq_enable,

    output irq_vector_t irq_status,
    output logic        gearbox_event,
    output logic        irq
);

  typedef struct packed {
    logic [3:0] fft_saturated;
    logic overflow;
    counter_t overflow_count;
    counter_t singularity_count;
    logic fsync_singularity;
    counter_t slip_count;
    logic capture_done;
    logic capture_error;
  } watched_t;

  watched_t current;
  watched_t current_q;
  watched_t previous_q;
  irq_vector_t events;
  irq_vector_t status_q;

  assign current = '{
          fft_saturated: cdc_ctl_status.fft_saturated,
          overflow: tr_ctl_status.overflow,
          overflow_count: tr_ctl_status.overflow_count,
          singularity_count: mimo_ctl_status.singularity_count,
          fsync_singularity: fsync_ctl_status.singularity,
          slip_count: fsync_ctl_status.slip_count,
          capture_done: mon_ctl_status.capture_done,
          capture_error: mon_ctl_status.capture_error
      };

  // Find rising flags and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q  <= '0;
      previous_q <= '0;
    end else begin
      current_q  <= current;
      previous_q <= current_q;
    end
  end

  // Form the gearbox overflow event apart from the event vector, because the sequencer
  // reads it and feeds the vector back, which Verilator would take for a combinational loop.
  assign gearbox_event = (current_q.overflow && !previous_q.overflow)
      || (current_q.overflow_count > previous_q.overflow_count);

  // Collect the events
  always_comb begin
    events = '0;
    events[IrqFftSaturation] = |(current_q.fft_saturated & ~previous_q.fft_saturated);
    events[IrqGearboxOverflow] = gearbox_event;
    events[IrqLossOfSignal] = event_loss_of_signal;
    events[IrqLossOfLock] = event_loss_of_lock;
    events[IrqSingularity] = (current_q.singularity_count > previous_q.singularity_count)
        || (current_q.fsync_singularity && !previous_q.fsync_singularity);
    events[IrqCycleSlip] = current_q.slip_count > previous_q.slip_count;
    events[IrqCaptureDone] = current_q.capture_done && !previous_q.capture_done;
    events[IrqCaptureError] = current_q.capture_error && !previous_q.capture_error;
    events[IrqAcqTimeout] = event_timeout;
  end

  // Hold sticky status, events win
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      status_q <= (status_q & ~irq_clear) | events;
    end
  end

  assign irq_status = status_q;
  // Gate with the reset for a start with the synchronized reset already low. It then has no
  // falling edge, and the flops keep their power-up values until the first clock edge.
  assign irq = rst_n && |(status_q & irq_enable);

endmodule
