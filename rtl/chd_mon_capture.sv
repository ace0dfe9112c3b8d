// Snapshot capture and AXI4 drain

module chd_mon_capture
  import chd_pkg::*;
#(
    parameter int RowWidth = 1280,
    parameter int MaxBeats = 64,
    localparam int WordWidth = 128,
    localparam int RowWords = RowWidth / WordWidth,
    localparam int RowAddressWidth = $clog2(MaxBeats),
    localparam int WordIndexWidth = $clog2(RowWords + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_dp_reset,

    input logic                      capture_start,
    input logic [               6:0] capture_beats,
    input logic [              31:4] capture_address,
    input logic [WordIndexWidth-1:0] tap_words,
    input logic                      tap_valid,
    input logic [      RowWidth-1:0] tap_data,

    output logic        m_axi_awvalid,
    input  logic        m_axi_awready,
    output logic [31:0] m_axi_awaddr,
    output logic [ 7:0] m_axi_awlen,

    output logic                   m_axi_wvalid,
    input  logic                   m_axi_wready,
    output logic [  WordWidth-1:0] m_axi_wdata,
    output logic [WordWidth/8-1:0] m_axi_wstrb,
    output logic                   m_axi_wlast,

    input  logic       m_axi_bvalid,
    output logic       m_axi_bready,
    input  logic [1:0] m_axi_bresp,

    output logic capture_busy,
    output logic capture_done,
    output logic capture_error
);

  localparam int BurstMax = 16;
  localparam int PageBytes = 4096;
  localparam int WordBytes = WordWidth / 8;
  localparam int TotalWidth = $clog2(MaxBeats * RowWords + 1);
  localparam int BurstWidth = $clog2(BurstMax + 1);
  localparam int PageWordBits = $clog2(PageBytes / WordBytes);

  typedef enum logic [2:0] {
    StateIdle = 3'd0,
    StateCapture = 3'd1,
    StateAddress = 3'd2,
    StateData = 3'd3,
    StateResponse = 3'd4
  } state_t;

  state_t state_q;
  logic [RowAddressWidth:0] beats_q;
  logic [RowAddressWidth:0] row_count_q;
  logic [WordIndexWidth-1:0] words_q;
  logic [31:0] address_q;
  logic [TotalWidth-1:0] remaining_q;
  logic [BurstWidth-1:0] burst_left_q;
  logic [WordIndexWidth-1:0] word_q;
  logic [RowAddressWidth-1:0] read_row_q;
  logic row_loaded_q;
  logic row_requested_q;
  logic abort_q;

  // Size bursts inside pages
  logic [PageWordBits:0] page_words_left;
  logic [BurstWidth-1:0] burst_words;

  assign page_words_left = (PageWordBits + 1)'(PageBytes / WordBytes)
      - {1'b0, address_q[PageWordBits+3:4]};

  always_comb begin
    burst_words = BurstWidth'(BurstMax);
    if (remaining_q < TotalWidth'(burst_words)) begin
      burst_words = BurstWidth'(remaining_q);
    end
    if (page_words_left < (PageWordBits + 1)'(burst_words)) begin
      burst_words = BurstWidth'(page_words_left);
    end
  end

  logic beats_zero;
  logic capture_write;
  logic w_handshake;
  logic row_end;

  assign beats_zero = (capture_beats == '0) || (capture_beats > 7'(MaxBeats));
  assign capture_write = (state_q == StateCapture) && tap_valid && !ctl_dp_reset;
  assign w_handshake = m_axi_wvalid && m_axi_wready;
  assign row_end = (word_q == words_q - 1'b1);

  // Fetch next row when spent
  logic row_fetch;

  assign row_fetch = (state_q == StateAddress || state_q == StateData)
      && !row_loaded_q && !row_requested_q;

  // Step the capture state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StateIdle;
      beats_q <= '0;
      row_count_q <= '0;
      words_q <= '0;
      address_q <= '0;
      remaining_q <= '0;
      burst_left_q <= '0;
      word_q <= '0;
      read_row_q <= '0;
      row_loaded_q <= 1'b0;
      row_requested_q <= 1'b0;
      abort_q <= 1'b0;
      capture_done <= 1'b0;
      capture_error <= 1'b0;
    end else begin
      unique case (state_q)
        // Hold done and error
        StateIdle: begin
          abort_q <= 1'b0;
          if (capture_start && !ctl_dp_reset) begin
            state_q <= StateCapture;
            capture_done <= 1'b0;
            capture_error <= 1'b0;
            beats_q <= beats_zero ? (RowAddressWidth + 1)'(MaxBeats)
                : (RowAddressWidth + 1)'(capture_beats);
            words_q <= tap_words;
            address_q <= {capture_address, 4'b0};
            row_count_q <= '0;
          end
        end

        StateCapture: begin
          if (ctl_dp_reset) begin
            state_q <= StateIdle;
          end else if (capture_write) begin
            row_count_q <= row_count_q + 1'b1;
            if (row_count_q == beats_q - 1'b1) begin
              state_q <= StateAddress;
              remaining_q <= TotalWidth'(beats_q * words_q);
              word_q <= '0;
              read_row_q <= '0;
              row_loaded_q <= 1'b0;
              row_requested_q <= 1'b0;
            end
          end
        end

        // A soft reset lets the issued burst finish with empty strobes
        StateAddress: begin
          if (ctl_dp_reset) begin
            abort_q <= 1'b1;
          end
          if (m_axi_awready) begin
            state_q <= StateData;
            burst_left_q <= burst_words;
            remaining_q <= remaining_q - TotalWidth'(burst_words);
            address_q <= address_q + 32'(burst_words) * WordBytes;
          end
        end

        StateData: begin
          if (ctl_dp_reset) begin
            abort_q <= 1'b1;
          end
          if (w_handshake) begin
            burst_left_q <= burst_left_q - 1'b1;
            if (m_axi_wlast) begin
              state_q <= StateResponse;
            end
          end
        end

        StateResponse: begin
          if (ctl_dp_reset) begin
            abort_q <= 1'b1;
          end
          if (m_axi_bvalid) begin
            if (m_axi_bresp != 2'b00) begin
              state_q <= StateIdle;
              capture_error <= 1'b1;
            end else if (abort_q || ctl_dp_reset) begin
              state_q <= StateIdle;
            end else if (remaining_q == '0) begin
              state_q <= StateIdle;
              capture_done <= 1'b1;
            end else begin
              state_q <= StateAddress;
            end
          end
        end

        default: state_q <= StateIdle;
      endcase

      // Fetch rows ahead of data
      if (state_q == StateAddress || state_q == StateData) begin
        if (row_fetch) begin
          row_requested_q <= 1'b1;
        end else if (row_requested_q) begin
          row_requested_q <= 1'b0;
          row_loaded_q <= 1'b1;
        end
        if (w_handshake) begin
          if (row_end) begin
            word_q <= '0;
            read_row_q <= read_row_q + 1'b1;
            row_loaded_q <= 1'b0;
          end else begin
            word_q <= word_q + 1'b1;
          end
        end
      end
    end
  end

  // Store one row per beat
  logic ram_enable;
  logic [RowAddressWidth-1:0] ram_address;
  logic [RowWidth-1:0] ram_read_data;

  assign ram_enable  = capture_write || row_fetch;
  assign ram_address = capture_write ? row_count_q[RowAddressWidth-1:0] : read_row_q;

  chd_ram_sp #(
      .Depth(MaxBeats),
      .Width(RowWidth)
  ) u_ram (
      .clk       (clk),
      .enable    (ram_enable),
      .write     (capture_write),
      .address   (ram_address),
      .write_data(tap_data),
      .read_data (ram_read_data)
  );

  // Blank strobes after soft reset
  logic strobe_zero_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_zero_q <= 1'b0;
    end else if (!m_axi_wvalid || m_axi_wready) begin
      strobe_zero_q <= abort_q || ctl_dp_reset;
    end
  end

  // Pad row to index range
  logic [(2**WordIndexWidth)*WordWidth-1:0] row_padded;

  assign row_padded = ((2 ** WordIndexWidth) * WordWidth)'(ram_read_data);

  // Channel outputs
  assign m_axi_awvalid = (state_q == StateAddress);
  assign m_axi_awaddr = address_q;
  assign m_axi_awlen = 8'(burst_words - 1'b1);
  assign m_axi_wvalid = (state_q == StateData) && row_loaded_q;
  assign m_axi_wdata = row_padded[word_q*WordWidth+:WordWidth];
  assign m_axi_wstrb = strobe_zero_q ? '0 : '1;
  assign m_axi_wlast = (burst_left_q == BurstWidth'(1));
  // Accept write responses whenever out of reset, from the synchronizer's own flop
  assign m_axi_bready = rst_n;
  assign capture_busy = (state_q != StateIdle);

endmodule
