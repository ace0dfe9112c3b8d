// AXI4-Lite slave

module chd_ctl_axil
  import chd_pkg::*;
  import chd_ctl_pkg::*;
  import chd_ctl_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    // Accesses are to whole words, so the two low address bits are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [15:0] s_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [15:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,

    // Register file
    output logic        reg_write_valid,
    output logic [15:2] reg_write_address,
    output logic [31:0] reg_write_data,
    output logic [ 3:0] reg_write_strobe,
    input  logic        reg_write_error,
    output logic [15:2] reg_read_address,
    input  logic [31:0] reg_read_data,
    input  logic        reg_read_error,

    // Histogram access
    output hist_request_t  ctl_mon_hist_request,
    input  hist_response_t mon_ctl_hist_response
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam int TimerWidth = $clog2(HistTimeoutCycles);

  typedef enum logic [1:0] {
    HistIdle  = 2'd0,
    HistWait  = 2'd1,
    HistDone  = 2'd2,
    HistFlush = 2'd3
  } hist_state_t;

  function automatic logic in_hist_window(input logic [3:0] address_page);
    return (address_page == AddrHistX[15:12]) || (address_page == AddrHistY[15:12]);
  endfunction

  logic aw_full_q;
  logic [15:2] aw_address_q;
  logic w_full_q;
  logic [31:0] w_data_q;
  logic [3:0] w_strobe_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;
  logic ar_full_q;
  logic [15:2] ar_address_q;
  logic r_valid_q;
  logic [31:0] r_data_q;
  logic [1:0] r_resp_q;

  hist_state_t hist_state_q;
  logic hist_owner_write_q;
  logic [TimerWidth-1:0] hist_timer_q;
  logic [15:0] hist_count_q;
  logic hist_error_q;
  logic hist_owed_q;
  logic hist_write_passed_q;
  hist_request_t hist_request_q;

  logic write_pair;
  logic write_window;
  logic write_hist;
  logic write_slot_free;
  logic read_slot_free;
  logic read_hist;
  logic hist_read_waiting;
  logic hist_write_waiting;
  logic hist_read_ready;
  logic hist_write_ready;
  logic hist_read_start;
  logic hist_write_start;
  logic hist_read_done;
  logic hist_write_done;
  logic write_plain_done;
  logic write_done;
  logic read_plain_done;
  logic read_done;

  // Completion conditions
  assign write_pair = aw_full_q && w_full_q;
  assign write_window = in_hist_window(aw_address_q[15:12]);
  assign write_hist = write_window && (w_strobe_q != '0);
  assign write_slot_free = !b_valid_q || s_axil_bready;
  assign read_slot_free = !r_valid_q || s_axil_rready;
  assign read_hist = in_hist_window(ar_address_q[15:12]);

  // Pick the next histogram access. An access starts only with its response
  // slot free, so a held response never keeps the port busy. A read goes
  // ahead of a write that waits with it, and a write passed over goes next.
  assign hist_read_waiting = ar_full_q && read_hist;
  assign hist_write_waiting = write_pair && write_hist;
  assign hist_read_ready = hist_read_waiting && read_slot_free;
  assign hist_write_ready = hist_write_waiting && write_slot_free;
  assign hist_write_start = (hist_state_q == HistIdle) && hist_write_ready
      && (hist_write_passed_q || !hist_read_ready);
  assign hist_read_start = (hist_state_q == HistIdle) && hist_read_ready && !hist_write_start;
  assign hist_read_done = (hist_state_q == HistDone) && !hist_owner_write_q && read_slot_free;
  assign hist_write_done = (hist_state_q == HistDone) && hist_owner_write_q && write_slot_free;

  assign write_plain_done = write_pair && !write_hist && write_slot_free;
  assign write_done = write_plain_done || hist_write_done;
  assign read_plain_done = ar_full_q && !read_hist && read_slot_free;
  assign read_done = read_plain_done || hist_read_done;

  // Ready is gated by reset so nothing is taken before release
  assign s_axil_awready = rst_n && (!aw_full_q || write_done);
  assign s_axil_wready = rst_n && (!w_full_q || write_done);
  assign s_axil_arready = rst_n && (!ar_full_q || read_done);

  assign s_axil_bvalid = rst_n && b_valid_q;
  assign s_axil_bresp = b_resp_q;
  assign s_axil_rvalid = rst_n && r_valid_q;
  assign s_axil_rdata = r_data_q;
  assign s_axil_rresp = r_resp_q;

  assign reg_write_valid = write_plain_done && !write_window;
  assign reg_write_address = aw_address_q;
  assign reg_write_data = w_data_q;
  assign reg_write_strobe = w_strobe_q;
  assign reg_read_address = ar_address_q;
  assign ctl_mon_hist_request = hist_request_q;

  // Address and data slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
      aw_address_q <= '0;
      w_full_q <= 1'b0;
      w_data_q <= '0;
      w_strobe_q <= '0;
      ar_full_q <= 1'b0;
      ar_address_q <= '0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full_q <= 1'b1;
        aw_address_q <= s_axil_awaddr[15:2];
      end else if (write_done) begin
        aw_full_q <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_full_q   <= 1'b1;
        w_data_q   <= s_axil_wdata;
        w_strobe_q <= s_axil_wstrb;
      end else if (write_done) begin
        w_full_q <= 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        ar_full_q <= 1'b1;
        ar_address_q <= s_axil_araddr[15:2];
      end else if (read_done) begin
        ar_full_q <= 1'b0;
      end
    end
  end

  // Send the responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_resp_q  <= RespOkay;
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_resp_q  <= RespOkay;
    end else begin
      if (write_done) begin
        b_valid_q <= 1'b1;
        if (hist_write_done) begin
          b_resp_q <= hist_error_q ? RespSlverr : RespOkay;
        end else begin
          b_resp_q <= (reg_write_valid && reg_write_error) ? RespSlverr : RespOkay;
        end
      end else if (s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
      if (read_done) begin
        r_valid_q <= 1'b1;
        if (hist_read_done) begin
          r_data_q <= {16'd0, hist_count_q};
          r_resp_q <= hist_error_q ? RespSlverr : RespOkay;
        end else begin
          r_data_q <= reg_read_data;
          r_resp_q <= reg_read_error ? RespSlverr : RespOkay;
        end
      end else if (s_axil_rready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // Note a write passed over
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_write_passed_q <= 1'b0;
    end else if (hist_write_start) begin
      hist_write_passed_q <= 1'b0;
    end else if (hist_read_start && hist_write_waiting) begin
      hist_write_passed_q <= 1'b1;
    end
  end

  // Access histograms
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_state_q <= HistIdle;
      hist_owner_write_q <= 1'b0;
      hist_timer_q <= '0;
      hist_count_q <= '0;
      hist_error_q <= 1'b0;
      hist_owed_q <= 1'b0;
      hist_request_q <= '0;
    end else begin
      hist_request_q.valid <= 1'b0;
      unique case (hist_state_q)
        HistIdle: begin
          hist_timer_q <= '0;
          if (hist_read_start) begin
            hist_request_q <= '{
                valid: 1'b1,
                clear: 1'b0,
                pol: ar_address_q[13],
                bin: ar_address_q[11:2]
            };
            hist_owner_write_q <= 1'b0;
            hist_state_q <= HistWait;
          end else if (hist_write_start) begin
            hist_request_q <= '{
                valid: 1'b1,
                clear: 1'b1,
                pol: aw_address_q[13],
                bin: aw_address_q[11:2]
            };
            hist_owner_write_q <= 1'b1;
            hist_state_q <= HistWait;
          end
        end
        HistWait: begin
          if (mon_ctl_hist_response.valid) begin
            hist_count_q <= mon_ctl_hist_response.count;
            hist_error_q <= 1'b0;
            hist_state_q <= HistDone;
          end else if (hist_timer_q == TimerWidth'(HistTimeoutCycles - 1)) begin
            hist_count_q <= '0;
            hist_error_q <= 1'b1;
            hist_owed_q  <= 1'b1;
            hist_state_q <= HistDone;
          end else begin
            hist_timer_q <= hist_timer_q + 1'b1;
          end
        end
        HistDone: begin
          hist_timer_q <= '0;
          if (mon_ctl_hist_response.valid) begin
            hist_owed_q <= 1'b0;
          end
          if (hist_read_done || hist_write_done) begin
            hist_state_q <= (hist_owed_q && !mon_ctl_hist_response.valid) ? HistFlush : HistIdle;
          end
        end

        // A late answer to a timed-out access is absorbed here, so it cannot
        // be taken as the answer to the next access
        HistFlush: begin
          if (mon_ctl_hist_response.valid
              || (hist_timer_q == TimerWidth'(HistTimeoutCycles - 1))) begin
            hist_owed_q  <= 1'b0;
            hist_state_q <= HistIdle;
          end else begin
            hist_timer_q <= hist_timer_q + 1'b1;
          end
        end
        default: hist_state_q <= HistIdle;
      endcase
    end
  end

endmodule
