// AXI4-Lite master

module chd_axil_master
  import chd_tb_pkg::transfer_t;
(
    input  logic        clk,
    output logic        awvalid,
    input  logic        awready,
    output logic [15:0] awaddr,
    output logic [ 2:0] awprot,
    output logic        wvalid,
    input  logic        wready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    input  logic        bvalid,
    output logic        bready,
    input  logic [ 1:0] bresp,
    output logic        arvalid,
    input  logic        arready,
    output logic [15:0] araddr,
    output logic [ 2:0] arprot,
    input  logic        rvalid,
    output logic        rready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp
);

  localparam logic [1:0] RespOkay = 2'b00;

  int max_delay = 3;
  int timeout_cycles = 2000;
  longint unsigned cycle = 0;

  // Record handshake cycles
  longint unsigned aw_cycle = 0;
  longint unsigned w_cycle = 0;
  longint unsigned ar_cycle = 0;

  initial begin
    awvalid = 1'b0;
    awaddr = '0;
    awprot = '0;
    wvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    bready = 1'b0;
    arvalid = 1'b0;
    araddr = '0;
    arprot = '0;
    rready = 1'b0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic random_wait();
    int count = max_delay > 0 ? $urandom_range(max_delay) : 0;
    repeat (count) @(posedge clk);
  endtask

  typedef enum int {
    ChannelAw,
    ChannelW,
    ChannelB,
    ChannelAr,
    ChannelR
  } channel_t;

  function automatic logic handshake_ready(input channel_t channel);
    case (channel)
      ChannelAw: return awready;
      ChannelW: return wready;
      ChannelB: return bvalid;
      ChannelAr: return arready;
      default: return rvalid;
    endcase
  endfunction

  task automatic wait_handshake(input channel_t channel, output longint unsigned at);
    int waited = 0;
    do begin
      @(posedge clk);
      if (++waited > timeout_cycles)
        $fatal(1, "axil master: channel %s not ready in %0d cycles", channel.name(), timeout_cycles);
    end while (!handshake_ready(channel));
    at = cycle;
  endtask

  // Write one word, channels independent
  task automatic write(input logic [15:0] address, input logic [31:0] data, output logic [1:0] resp,
                       input logic [3:0] strobe = 4'hf, input bit first_cycle = 0);
    longint unsigned at;
    fork
      begin
        if (!first_cycle) random_wait();
        awvalid <= 1'b1;
        awaddr <= address;
        awprot <= 3'($urandom);
        wait_handshake(ChannelAw, aw_cycle);
        awvalid <= 1'b0;
        awaddr <= 16'($urandom);
      end
      begin
        if (!first_cycle) random_wait();
        wvalid <= 1'b1;
        wdata <= data;
        wstrb <= strobe;
        wait_handshake(ChannelW, w_cycle);
        wvalid <= 1'b0;
        wdata <= $urandom;
      end
    join
    random_wait();
    bready <= 1'b1;
    wait_handshake(ChannelB, at);
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic read(input logic [15:0] address, output logic [31:0] data, output logic [1:0] resp,
                      input bit first_cycle = 0);
    longint unsigned at;
    if (!first_cycle) random_wait();
    arvalid <= 1'b1;
    araddr <= address;
    arprot <= 3'($urandom);
    wait_handshake(ChannelAr, ar_cycle);
    arvalid <= 1'b0;
    araddr <= 16'($urandom);
    random_wait();
    rready <= 1'b1;
    wait_handshake(ChannelR, at);
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

  // Split transfers
  // With split set, the readies follow hold_rready and hold_bready, and issue_read and
  // issue_write return after their address handshakes. Do not call read or write then,
  // because they drive the same readies.
  bit split = 0;
  bit hold_rready = 0;
  bit hold_bready = 0;
  transfer_t reads[$];
  transfer_t writes[$];
  int reads_done = 0;
  int writes_done = 0;

  // Drive the readies and record the responses
  always @(posedge clk) begin
    if (split) begin
      if (rvalid) begin
        if (reads_done >= reads.size()) $error("axil master: R beat with no read outstanding");
        else begin
          if (reads[reads_done].valid < 0) reads[reads_done].valid = longint'(cycle);
          if (rready) begin
            reads[reads_done].data = rdata;
            reads[reads_done].resp = rresp;
            reads[reads_done].taken = longint'(cycle);
            reads_done++;
          end
        end
      end
      if (bvalid) begin
        if (writes_done >= writes.size()) $error("axil master: B beat with no write outstanding");
        else begin
          if (writes[writes_done].valid < 0) writes[writes_done].valid = longint'(cycle);
          if (bready) begin
            writes[writes_done].resp = bresp;
            writes[writes_done].taken = longint'(cycle);
            writes_done++;
          end
        end
      end
      rready <= !hold_rready;
      bready <= !hold_bready;
    end
  end

  // Start split transfers with empty records
  // Switch at the falling edge, so that a response taken by a blocking task at the last
  // rising edge is not recorded as well.
  task automatic begin_split();
    @(negedge clk);
    reads.delete();
    writes.delete();
    reads_done = 0;
    writes_done = 0;
    hold_rready = 0;
    hold_bready = 0;
    split = 1;
  endtask

  // Take every response, then return the readies to the blocking tasks
  task automatic end_split();
    hold_rready = 0;
    hold_bready = 0;
    wait_responses(reads.size(), writes.size());
    split = 0;
    rready <= 1'b0;
    bready <= 1'b0;
    @(posedge clk);
  endtask

  // Drive split requests in the low phase of the clock with blocking assignments, so that
  // a request that follows its predecessor in the same time step replaces that one's drop.
  // Under Verilator two nonblocking assignments of one variable in one time step took
  // effect in the order of their text, not of their execution, and a request was lost.
  task automatic wait_low_phase();
    if (clk !== 1'b0) @(negedge clk);
  endtask

  task automatic issue_read(input logic [15:0] address);
    transfer_t read = '{address: address, data: 'x, resp: 'x, handshake: -1, valid: -1, taken: -1};
    wait_low_phase();
    arvalid = 1'b1;
    araddr = address;
    arprot = 3'($urandom);
    wait_handshake(ChannelAr, ar_cycle);
    wait_low_phase();
    arvalid = 1'b0;
    araddr = 16'($urandom);
    read.handshake = longint'(ar_cycle);
    reads.push_back(read);
  endtask

  // Present address and data together, handshake at the later of the two
  task automatic issue_write(input logic [15:0] address, input logic [31:0] data,
                             input logic [3:0] strobe = 4'hf);
    transfer_t write = '{address: address, data: data, resp: 'x, handshake: -1, valid: -1,
                         taken: -1};
    wait_low_phase();
    fork
      begin
        awvalid = 1'b1;
        awaddr = address;
        awprot = 3'($urandom);
        wait_handshake(ChannelAw, aw_cycle);
        wait_low_phase();
        awvalid = 1'b0;
        awaddr = 16'($urandom);
      end
      begin
        wvalid = 1'b1;
        wdata = data;
        wstrb = strobe;
        wait_handshake(ChannelW, w_cycle);
        wait_low_phase();
        wvalid = 1'b0;
        wdata = $urandom;
      end
    join
    write.handshake = longint'(aw_cycle > w_cycle ? aw_cycle : w_cycle);
    writes.push_back(write);
  endtask

  // Wait for the responses of the first reads and writes issued
  task automatic wait_responses(input int read_count, input int write_count);
    int waited = 0;
    while (reads_done < read_count || writes_done < write_count) begin
      @(posedge clk);
      if (++waited > timeout_cycles)
        $fatal(1, "axil master: %0d of %0d reads and %0d of %0d writes answered in %0d cycles",
               reads_done, read_count, writes_done, write_count, timeout_cycles);
    end
  endtask

  // Stop on error responses
  task automatic write_ok(input logic [15:0] address, input logic [31:0] data);
    logic [1:0] resp;
    write(address, data, resp);
    if (resp != RespOkay) $error("axil master: write %h to %h answered %0d", data, address, resp);
  endtask

  task automatic read_ok(input logic [15:0] address, output logic [31:0] data);
    logic [1:0] resp;
    read(address, data, resp);
    if (resp != RespOkay) $error("axil master: read of %h answered %0d", address, resp);
  endtask

endmodule
