// Capture AXI4 master proof harness

module mon_capture_formal
  import chd_pkg::*;
#(
    parameter int RowWidth = 256,
    parameter int MaxBeats = 8,
    parameter int ReadyWait = 2,
    parameter int ProgressBound = 160,
    parameter bit CheckProgress = 1'b0,
    localparam int RowWords = RowWidth / 128,
    localparam int WordIndexWidth = $clog2(RowWords + 1),
    localparam int StallLimit = ReadyWait + 1,
    localparam int WorkMax = MaxBeats + 3 * MaxBeats * RowWords
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      ctl_dp_reset,
    input logic                      capture_start,
    input logic [               6:0] capture_beats,
    input logic [              31:4] capture_address,
    input logic [WordIndexWidth-1:0] tap_words,
    input logic                      tap_valid,
    input logic [      RowWidth-1:0] tap_data,
    input logic                      m_axi_awready,
    input logic                      m_axi_wready,
    input logic                      m_axi_bvalid,
    input logic [               1:0] m_axi_bresp
);

  logic m_axi_awvalid;
  logic [31:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic m_axi_wvalid;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bready;
  logic capture_busy;
  logic capture_done;
  logic capture_error;

  chd_mon_capture #(
      .RowWidth(RowWidth),
      .MaxBeats(MaxBeats)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_dp_reset   (ctl_dp_reset),
      .capture_start  (capture_start),
      .capture_beats  (capture_beats),
      .capture_address(capture_address),
      .tap_words      (tap_words),
      .tap_valid      (tap_valid),
      .tap_data       (tap_data),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bresp    (m_axi_bresp),
      .capture_busy   (capture_busy),
      .capture_done   (capture_done),
      .capture_error  (capture_error)
  );

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Track open bursts
  logic burst_open_q;
  logic [8:0] beats_left_q;
  logic response_owed_q;
  logic aw_handshake;
  logic w_handshake;
  logic b_handshake;

  assign aw_handshake = m_axi_awvalid && m_axi_awready;
  assign w_handshake = m_axi_wvalid && m_axi_wready;
  assign b_handshake = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_open_q <= 1'b0;
      beats_left_q <= '0;
      response_owed_q <= 1'b0;
    end else begin
      if (aw_handshake) begin
        burst_open_q <= 1'b1;
        beats_left_q <= 9'(m_axi_awlen) + 9'd1;
      end else if (w_handshake) begin
        beats_left_q <= beats_left_q - 1'b1;
        if (beats_left_q == 9'd1) begin
          burst_open_q <= 1'b0;
          response_owed_q <= 1'b1;
        end
      end
      if (b_handshake) response_owed_q <= 1'b0;
    end
  end

  // Constrain the write responses
  logic b_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) b_held_q <= 1'b0;
    else b_held_q <= m_axi_bvalid && !m_axi_bready;
  end

  always_comb begin
    assume (!m_axi_bvalid || response_owed_q);
    if (b_held_q) assume (m_axi_bvalid);
  end

  // Bound every ready wait to ReadyWait cycles. The liveness proof needs a fair slave and tap.
  logic [3:0] aw_wait_q;
  logic [3:0] w_wait_q;
  logic [3:0] b_wait_q;
  logic [3:0] tap_wait_q;
  logic filling;

  assign filling = dut.state_q == 3'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_wait_q <= '0;
      w_wait_q <= '0;
      b_wait_q <= '0;
      tap_wait_q <= '0;
    end else begin
      aw_wait_q <= (m_axi_awvalid && !m_axi_awready) ? aw_wait_q + 1'b1 : '0;
      w_wait_q <= (m_axi_wvalid && !m_axi_wready) ? w_wait_q + 1'b1 : '0;
      b_wait_q <= (response_owed_q && !m_axi_bvalid) ? b_wait_q + 1'b1 : '0;
      tap_wait_q <= (filling && !tap_valid) ? tap_wait_q + 1'b1 : '0;
    end
  end

  always_comb begin
    assume (aw_wait_q < 4'(ReadyWait));
    assume (w_wait_q < 4'(ReadyWait));
    assume (b_wait_q < 4'(ReadyWait));
    assume (tap_wait_q < 4'(ReadyWait));
    assume (tap_words >= WordIndexWidth'(1) && tap_words <= WordIndexWidth'(RowWords));
  end

  // Register previous channel state
  logic aw_waiting_q;
  logic [31:0] awaddr_q;
  logic [7:0] awlen_q;
  logic w_waiting_q;
  logic [127:0] wdata_q;
  logic [15:0] wstrb_q;
  logic wlast_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_waiting_q <= 1'b0;
      w_waiting_q <= 1'b0;
    end else begin
      aw_waiting_q <= m_axi_awvalid && !m_axi_awready;
      w_waiting_q <= m_axi_wvalid && !m_axi_wready;
    end
  end

  always_ff @(posedge clk) begin
    awaddr_q <= m_axi_awaddr;
    awlen_q <= m_axi_awlen;
    wdata_q <= m_axi_wdata;
    wstrb_q <= m_axi_wstrb;
    wlast_q <= m_axi_wlast;
  end

  // Count capture cycles
  logic [8:0] busy_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_cycles_q <= '0;
    else if (!capture_busy) busy_cycles_q <= '0;
    else if (busy_cycles_q != '1) busy_cycles_q <= busy_cycles_q + 1'b1;
  end

  // Tie the burst model to the master state. The proof is not inductive without it.
  logic [2:0] state;

  assign state = dut.state_q;

  always_comb begin
    if (started && rst_n) begin
      state_legal: assert (state <= 3'd4);
      idle_quiet: assert (!(state <= 3'd1) || (!burst_open_q && !response_owed_q));
      address_quiet: assert (state != 3'd2 || (!burst_open_q && !response_owed_q
          && dut.remaining_q != '0));
      data_open: assert (state != 3'd3 || (burst_open_q && !response_owed_q
          && beats_left_q == 9'(dut.burst_left_q) && dut.burst_left_q != '0));
      response_owed: assert (state != 3'd4 || (!burst_open_q && response_owed_q));
      sizes_legal: assert (state == 3'd0 || (dut.words_q != '0
          && dut.words_q <= WordIndexWidth'(RowWords) && dut.beats_q != '0
          && dut.beats_q <= 4'(MaxBeats)));
      fill_in_range: assert (state != 3'd1 || dut.row_count_q < dut.beats_q);
      words_left_in_range: assert (dut.remaining_q <= 7'(MaxBeats * RowWords));
      address_aligned: assert (dut.address_q[3:0] == 4'd0);
    end
  end

  // Count the capture work left
  logic [15:0] work;

  always_comb begin
    unique case (state)
      3'd1: work = 16'(dut.beats_q - dut.row_count_q) + 16'(3 * dut.beats_q * dut.words_q);
      3'd2: work = 16'(3 * dut.remaining_q);
      3'd3: work = 16'(dut.burst_left_q) + 16'd1 + 16'(3 * dut.remaining_q);
      3'd4: work = 16'd1 + 16'(3 * dut.remaining_q);
      default: work = '0;
    endcase
  end

  // Count cycles since progress
  logic busy_before_q;
  logic [15:0] work_before_q;
  logic [8:0] stall_before_q;
  logic [8:0] stall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_before_q <= 1'b0;
      work_before_q <= '0;
      stall_before_q <= '0;
    end else begin
      busy_before_q <= capture_busy;
      work_before_q <= work;
      stall_before_q <= stall;
    end
  end

  assign stall = (!busy_before_q || work != work_before_q) ? '0 : stall_before_q + 1'b1;

  // Check the properties
  logic [12:0] burst_end;

  assign burst_end = {1'b0, m_axi_awaddr[11:0]} + 13'((9'(m_axi_awlen) + 9'd1) * 16);

  always_comb begin
    if (started && rst_n) begin
      aw_stable: assert (!aw_waiting_q
          || (m_axi_awvalid && m_axi_awaddr == awaddr_q && m_axi_awlen == awlen_q));
      w_stable: assert (!w_waiting_q || (m_axi_wvalid && m_axi_wdata == wdata_q
          && m_axi_wlast == wlast_q));
      wstrb_stable: assert (!w_waiting_q || m_axi_wstrb == wstrb_q);
      w_inside_burst: assert (!m_axi_wvalid || burst_open_q);
      wlast_on_last_beat: assert (!m_axi_wvalid || m_axi_wlast == (beats_left_q == 9'd1));
      no_page_crossing: assert (!m_axi_awvalid || burst_end <= 13'd4096);
      one_burst_outstanding: assert (!m_axi_awvalid || (!burst_open_q && !response_owed_q));
      response_accepted: assert (!response_owed_q || m_axi_bready);
    end
    if (started && rst_n && CheckProgress) begin
      capture_ends: assert (busy_cycles_q < 9'(ProgressBound));

      // Rank the capture work
      work_bounded: assert (work <= 16'(WorkMax));
      work_while_busy: assert (!capture_busy || work != '0);
      work_never_grows: assert (!(busy_before_q && capture_busy) || work <= work_before_q);
      stall_in_capture: assert (state != 3'd1 || 9'(tap_wait_q) == stall);
      stall_in_address: assert (state != 3'd2 || 9'(aw_wait_q) == stall);
      stall_in_response: assert (state != 3'd4 || 9'(b_wait_q) == stall);
      stall_row_idle: assert (state != 3'd3 || dut.row_loaded_q || dut.row_requested_q
          || stall == '0);
      stall_row_requested: assert (state != 3'd3 || dut.row_loaded_q || stall <= 9'd1);
      stall_row_loaded: assert (state != 3'd3 || !dut.row_loaded_q
          || stall <= 9'(w_wait_q) + 9'd2);
      row_single: assert (!(dut.row_loaded_q && dut.row_requested_q));
      stall_bounded: assert (stall <= 9'(StallLimit));
      cycles_ranked: assert (!capture_busy || 32'(busy_cycles_q) + (StallLimit + 1) * 32'(work)
          <= (StallLimit + 1) * WorkMax + 32'(stall));
    end
  end

endmodule
