// Port checks for chd_top

module chd_top_chk
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 128,
    parameter int ResponseBound = 256,
    parameter int BurstBound = 1024,
    parameter bit CheckResetRelease = 1
) (
    input logic clk,
    input logic rst_n,

    input logic adc_valid,

    input logic                                      fec_valid,
    input llr_t  [SymbolsPerBeat-1:0][Pols-1:0][3:0] fec_llr,
    input logic  [SymbolsPerBeat-1:0]                fec_data_mask,
    input logic                                      fec_sf_start,
    input mode_t                                     fec_mode,

    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [15:0] s_axil_awaddr,
    input logic [ 2:0] s_axil_awprot,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [15:0] s_axil_araddr,
    input logic [ 2:0] s_axil_arprot,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,

    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [  3:0] m_axi_awid,
    input logic [ 31:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic [  3:0] m_axi_awcache,
    input logic [  2:0] m_axi_awprot,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [127:0] m_axi_wdata,
    input logic [ 15:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  3:0] m_axi_bid,
    input logic [  1:0] m_axi_bresp,

    input logic irq
);

  localparam int BeatsPerSuperframe = SuperframeSymbols / SymbolsPerBeat;
  localparam logic [2:0] BeatSize = 3'd4;
  localparam logic [1:0] BurstIncr = 2'b01;

  // Handshake rules
  property held(logic valid, logic ready);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid;
  endproperty

  property steady(logic valid, logic ready, logic [255:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(payload);
  endproperty

  // AXI4-Lite handshakes
  assert property (held(s_axil_awvalid, s_axil_awready))
  else $error("axil: AWVALID dropped before AWREADY");
  assert property (held(s_axil_wvalid, s_axil_wready))
  else $error("axil: WVALID dropped before WREADY");
  assert property (held(s_axil_arvalid, s_axil_arready))
  else $error("axil: ARVALID dropped before ARREADY");
  assert property (held(s_axil_bvalid, s_axil_bready))
  else $error("axil: BVALID dropped before BREADY");
  assert property (held(s_axil_rvalid, s_axil_rready))
  else $error("axil: RVALID dropped before RREADY");
  assert property (steady(s_axil_awvalid, s_axil_awready, {s_axil_awaddr, s_axil_awprot}))
  else $error("axil: AW payload changed while waiting");
  assert property (steady(s_axil_wvalid, s_axil_wready, {s_axil_wdata, s_axil_wstrb}))
  else $error("axil: W payload changed while waiting");
  assert property (steady(s_axil_arvalid, s_axil_arready, {s_axil_araddr, s_axil_arprot}))
  else $error("axil: AR payload changed while waiting");
  assert property (steady(s_axil_bvalid, s_axil_bready, s_axil_bresp))
  else $error("axil: BRESP changed while waiting");
  assert property (steady(s_axil_rvalid, s_axil_rready, {s_axil_rdata, s_axil_rresp}))
  else $error("axil: R payload changed while waiting");

  // AXI4-Lite request and response accounting
  int axil_aw_count;
  int axil_w_count;
  int axil_b_count;
  int axil_ar_count;
  int axil_r_count;
  int axil_write_age;
  int axil_read_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axil_aw_count <= 0;
      axil_w_count <= 0;
      axil_b_count <= 0;
      axil_ar_count <= 0;
      axil_r_count <= 0;
      axil_write_age <= 0;
      axil_read_age <= 0;
    end else begin
      axil_aw_count <= axil_aw_count + int'(s_axil_awvalid && s_axil_awready);
      axil_w_count <= axil_w_count + int'(s_axil_wvalid && s_axil_wready);
      axil_b_count <= axil_b_count + int'(s_axil_bvalid && s_axil_bready);
      axil_ar_count <= axil_ar_count + int'(s_axil_arvalid && s_axil_arready);
      axil_r_count <= axil_r_count + int'(s_axil_rvalid && s_axil_rready);
      axil_write_age <= (axil_aw_count > axil_b_count && axil_w_count > axil_b_count &&
                         !s_axil_bvalid) ? axil_write_age + 1 : 0;
      axil_read_age <= (axil_ar_count > axil_r_count && !s_axil_rvalid) ? axil_read_age + 1 : 0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid |-> axil_aw_count > axil_b_count && axil_w_count > axil_b_count)
  else $error("axil: write response without a write");
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid |-> axil_ar_count > axil_r_count)
  else $error("axil: read response without a read");
  assert property (@(posedge clk) disable iff (!rst_n) axil_write_age < ResponseBound)
  else $error("axil: no write response within %0d cycles", ResponseBound);
  assert property (@(posedge clk) disable iff (!rst_n) axil_read_age < ResponseBound)
  else $error("axil: no read response within %0d cycles", ResponseBound);

  // AXI4 handshakes
  assert property (held(m_axi_awvalid, m_axi_awready))
  else $error("axi: AWVALID dropped before AWREADY");
  assert property (held(m_axi_wvalid, m_axi_wready))
  else $error("axi: WVALID dropped before WREADY");
  assert property (held(m_axi_bvalid, m_axi_bready))
  else $error("axi: BVALID dropped before BREADY");
  assert property (steady(m_axi_awvalid, m_axi_awready, {
    m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot
  }))
  else $error("axi: AW payload changed while waiting");
  assert property (steady(m_axi_wvalid, m_axi_wready, {m_axi_wdata, m_axi_wstrb, m_axi_wlast}))
  else $error("axi: W payload changed while waiting");

  // AXI4 burst shape
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid |-> m_axi_awburst == BurstIncr && m_axi_awsize == BeatSize)
  else $error("axi: burst type %0d size %0d", m_axi_awburst, m_axi_awsize);
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awlen < 16)
  else $error("axi: burst of %0d beats", m_axi_awlen + 1);
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid |-> {1'b0, m_axi_awaddr[11:0]} + 13'((m_axi_awlen + 1) << m_axi_awsize) <= 13'd4096)
  else $error("axi: burst at %h of %0d beats crosses 4 KB", m_axi_awaddr, m_axi_awlen + 1);

  // Match data beats to bursts
  int burst_lengths[$];
  int burst_beat;
  int bursts_accepted;
  int bursts_written;
  int responses;
  int burst_age;
  int response_age;
  logic wlast_wrong;
  logic data_early;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_lengths.delete();
      burst_beat <= 0;
      bursts_accepted <= 0;
      bursts_written <= 0;
      responses <= 0;
      burst_age <= 0;
      response_age <= 0;
      wlast_wrong <= 1'b0;
      data_early <= 1'b0;
    end else begin
      int length;
      if (m_axi_awvalid && m_axi_awready) begin
        burst_lengths.push_back(m_axi_awlen + 1);
        bursts_accepted <= bursts_accepted + 1;
      end
      wlast_wrong <= 1'b0;
      data_early <= 1'b0;
      if (m_axi_wvalid && m_axi_wready) begin
        // Data before its address is legal AXI4 but this master never needs it
        if (burst_lengths.size() == 0 && !(m_axi_awvalid && m_axi_awready)) data_early <= 1'b1;
        length = burst_lengths.size() > 0 ? burst_lengths[0] : m_axi_awlen + 1;
        wlast_wrong <= m_axi_wlast != (burst_beat + 1 == length);
        if (burst_beat + 1 == length) begin
          burst_beat <= 0;
          bursts_written <= bursts_written + 1;
          void'(burst_lengths.pop_front());
        end else begin
          burst_beat <= burst_beat + 1;
        end
      end
      if (m_axi_bvalid && m_axi_bready) responses <= responses + 1;
      burst_age <= burst_lengths.size() > 0 && !(m_axi_wvalid && m_axi_wready) ? burst_age + 1 : 0;
      response_age <= m_axi_bvalid && !m_axi_bready ? response_age + 1 : 0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !wlast_wrong)
  else $error("axi: WLAST not on the last beat of its burst");
  assert property (@(posedge clk) disable iff (!rst_n) !data_early)
  else $error("axi: write data ahead of its address");
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_bvalid |-> bursts_written > responses && bursts_accepted > responses)
  else $error("axi: write response for no complete burst");
  assert property (@(posedge clk) disable iff (!rst_n) burst_age < BurstBound)
  else $error("axi: burst data stalled for %0d cycles", BurstBound);
  assert property (@(posedge clk) disable iff (!rst_n) response_age < BurstBound)
  else $error("axi: BREADY held low for %0d cycles", BurstBound);

  // Count edges since release
  int released_edges;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) released_edges <= 0;
    else if (released_edges < 3) released_edges <= released_edges + 1;
  end

  // Check idle through edge 2
  logic in_reset;
  assign in_reset = !rst_n || (CheckResetRelease && released_edges < 2);

  property quiet_in_reset(logic signal);
    @(posedge clk) in_reset |-> !signal;
  endproperty

  assert property (quiet_in_reset(s_axil_awready)) else $error("axil: AWREADY in reset");
  assert property (quiet_in_reset(s_axil_wready)) else $error("axil: WREADY in reset");
  assert property (quiet_in_reset(s_axil_arready)) else $error("axil: ARREADY in reset");
  assert property (quiet_in_reset(s_axil_bvalid)) else $error("axil: BVALID in reset");
  assert property (quiet_in_reset(s_axil_rvalid)) else $error("axil: RVALID in reset");
  assert property (quiet_in_reset(m_axi_awvalid)) else $error("axi: AWVALID in reset");
  assert property (quiet_in_reset(m_axi_wvalid)) else $error("axi: WVALID in reset");
  assert property (quiet_in_reset(m_axi_bready)) else $error("axi: BREADY in reset");
  assert property (quiet_in_reset(fec_valid)) else $error("llr: valid in reset");
  assert property (quiet_in_reset(irq)) else $error("irq in reset");

  // Check ready after edge 2
  assert property (@(posedge clk) CheckResetRelease && rst_n && released_edges == 2 |->
                   s_axil_awready && s_axil_wready && s_axil_arready)
  else $error("axil: not ready in the first cycle after reset");
  assert property (@(posedge clk) CheckResetRelease && rst_n && released_edges >= 2 |-> m_axi_bready)
  else $error("axi: BREADY low out of reset");

  // Track CONTROL soft resets
  localparam logic [15:0] ControlAddress = 16'h0008;

  logic [15:0] pending_address[$];
  logic [31:0] pending_data[$];
  logic [3:0] pending_strobe[$];
  logic [15:0] write_addresses[$];
  logic [31:0] write_data[$];
  logic [3:0] write_strobes[$];
  logic response_held;
  logic soft_reset;
  int soft_reset_edges;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_address.delete();
      pending_data.delete();
      pending_strobe.delete();
      write_addresses.delete();
      write_data.delete();
      write_strobes.delete();
      response_held <= 1'b0;
      soft_reset <= 1'b0;
      soft_reset_edges <= 0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) pending_address.push_back(s_axil_awaddr);
      if (s_axil_wvalid && s_axil_wready) begin
        pending_data.push_back(s_axil_wdata);
        pending_strobe.push_back(s_axil_wstrb);
      end
      while (pending_address.size() > 0 && pending_data.size() > 0) begin
        write_addresses.push_back(pending_address.pop_front());
        write_data.push_back(pending_data.pop_front());
        write_strobes.push_back(pending_strobe.pop_front());
      end

      // A response seen for the first time was performed at the edge before
      if (s_axil_bvalid && !response_held && write_addresses.size() > 0) begin
        logic [15:0] address;
        logic [31:0] data;
        logic [3:0] strobe;
        address = write_addresses.pop_front();
        data = write_data.pop_front();
        strobe = write_strobes.pop_front();
        if (s_axil_bresp == 2'b00 && {address[15:2], 2'b00} == ControlAddress && strobe[0]) begin
          soft_reset <= data[0];
          soft_reset_edges <= 0;
        end
      end else if (soft_reset_edges < 2) begin
        soft_reset_edges <= soft_reset_edges + 1;
      end
      response_held <= s_axil_bvalid && !s_axil_bready;
    end
  end

  // Check idle after soft reset
  assert property (@(posedge clk) disable iff (!rst_n) soft_reset && soft_reset_edges >= 1 |-> !fec_valid)
  else $error("llr: valid during the datapath soft reset");

  // LLR beat content
  logic [SymbolsPerBeat-1:0] masked_nonzero;
  logic [SymbolsPerBeat-1:0] upper_nonzero;
  logic [SymbolsPerBeat-1:0] data_zero;
  logic [SymbolsPerBeat-1:0] below_range;

  always_comb begin
    for (int symbol = 0; symbol < SymbolsPerBeat; symbol++) begin
      masked_nonzero[symbol] = 1'b0;
      upper_nonzero[symbol] = 1'b0;
      data_zero[symbol] = 1'b0;
      below_range[symbol] = 1'b0;
      for (int pol = 0; pol < Pols; pol++) begin
        for (int position = 0; position < 4; position++) begin
          if (fec_llr[symbol][pol][position] == -llr_t'(32)) below_range[symbol] = 1'b1;
          if (!fec_data_mask[symbol] && fec_llr[symbol][pol][position] != '0)
            masked_nonzero[symbol] = 1'b1;
          if (fec_mode == ModeQpsk && position >= 2 && fec_llr[symbol][pol][position] != '0)
            upper_nonzero[symbol] = 1'b1;
          if (fec_data_mask[symbol] && (fec_mode == Mode16qam || position < 2) &&
              fec_llr[symbol][pol][position] == '0)
            data_zero[symbol] = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) fec_valid |-> masked_nonzero == '0)
  else $error("llr: nonzero LLR on masked symbols %h", masked_nonzero);
  assert property (@(posedge clk) disable iff (!rst_n) fec_valid |-> upper_nonzero == '0)
  else $error("llr: QPSK positions 2 and 3 nonzero on symbols %h", upper_nonzero);
  assert property (@(posedge clk) disable iff (!rst_n) fec_valid |-> data_zero == '0)
  else $error("llr: zero LLR on data symbols %h, its sign cannot follow the decision", data_zero);
  assert property (@(posedge clk) disable iff (!rst_n) fec_valid |-> below_range == '0)
  else $error("llr: LLR of -32 on symbols %h, saturation must be symmetric", below_range);

  // Superframe starts one superframe of valid beats apart. A run of idle
  // cycles longer than any pacing gap is taken as a loss of lock, after which
  // the period is counted from the next start.
  localparam int RelockIdleCycles = 64;

  int beats_since_start;
  int idle_cycles;
  logic start_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_since_start <= 0;
      idle_cycles <= 0;
      start_seen <= 1'b0;
    end else if (soft_reset) begin
      start_seen <= 1'b0;
      idle_cycles <= 0;
    end else if (fec_valid) begin
      idle_cycles <= 0;
      if (fec_sf_start) begin
        beats_since_start <= 1;
        start_seen <= 1'b1;
      end else begin
        beats_since_start <= beats_since_start + 1;
      end
    end else if (idle_cycles < RelockIdleCycles) begin
      idle_cycles <= idle_cycles + 1;
    end else begin
      start_seen <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   fec_valid && start_seen |-> fec_sf_start == (beats_since_start == BeatsPerSuperframe))
  else $error("llr: superframe start %0d valid beats after the last", beats_since_start);

endmodule

bind chd_top chd_top_chk #(.SymbolsPerBeat(SymbolsPerBeat)) u_chd_top_chk (.*);
