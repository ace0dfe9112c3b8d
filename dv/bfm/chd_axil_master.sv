// AXI4-Lite master

module chd_axil_master (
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
