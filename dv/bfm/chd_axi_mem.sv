// AXI4 memory slave, write channels

module chd_axi_mem #(
    parameter int DataBytes = 16
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   awvalid,
    output logic                   awready,
    input  logic [            3:0] awid,
    input  logic [           31:0] awaddr,
    input  logic [            7:0] awlen,
    input  logic [            2:0] awsize,
    input  logic [            1:0] awburst,
    input  logic                   wvalid,
    output logic                   wready,
    input  logic [8*DataBytes-1:0] wdata,
    input  logic [  DataBytes-1:0] wstrb,
    input  logic                   wlast,
    output logic                   bvalid,
    input  logic                   bready,
    output logic [            3:0] bid,
    output logic [            1:0] bresp
);

  typedef struct {
    logic [3:0]  id;
    logic [31:0] address;
    int          beats;
  } burst_t;

  // Backpressure percent and response delay
  int aw_stall_percent = 30;
  int w_stall_percent = 30;
  int b_max_delay = 8;

  // Inject error at burst
  int error_burst = -1;

  logic [7:0] memory[longint unsigned];
  burst_t address_queue[$];
  burst_t response_queue[$];
  int beat_in_burst = 0;
  int bursts_done = 0;
  int beats_written = 0;
  int protocol_errors = 0;
  int response_delay = 0;

  initial begin
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
  end

  task automatic clear();
    memory.delete();
    bursts_done = 0;
    beats_written = 0;
  endtask

  function automatic logic [7:0] read_byte(input longint unsigned address);
    return memory.exists(address) ? memory[address] : 8'hxx;
  endfunction

  function automatic bit byte_written(input longint unsigned address);
    return memory.exists(address);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      address_queue.delete();
      response_queue.delete();
      beat_in_burst = 0;
    end else begin
      burst_t head;

      // Take an address
      if (awvalid && awready) begin
        burst_t burst;
        burst.id = awid;
        burst.address = awaddr;
        burst.beats = awlen + 1;
        if (awburst != 2'b01 || awsize != $clog2(DataBytes)) begin
          $error("axi mem: burst type %0d size %0d not supported", awburst, awsize);
          protocol_errors++;
        end
        address_queue.push_back(burst);
      end

      // Take oldest burst's data beat
      if (wvalid && wready) begin
        head = address_queue[0];
        for (int lane = 0; lane < DataBytes; lane++)
          if (wstrb[lane])
            memory[head.address + beat_in_burst * DataBytes + lane] = wdata[8*lane+:8];
        beats_written++;
        beat_in_burst++;
        if (wlast != (beat_in_burst == head.beats)) begin
          $error("axi mem: WLAST %0d on beat %0d of %0d", wlast, beat_in_burst, head.beats);
          protocol_errors++;
        end
        if (beat_in_burst == head.beats) begin
          response_queue.push_back(head);
          void'(address_queue.pop_front());
          beat_in_burst = 0;
        end
      end

      // Answer oldest burst after delay
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        bursts_done++;
      end else if (!bvalid && response_queue.size() > 0) begin
        if (response_delay == 0) response_delay = 1 + $urandom_range(b_max_delay);
        if (--response_delay == 0) begin
          head = response_queue.pop_front();
          bvalid <= 1'b1;
          bid <= head.id;
          bresp <= bursts_done == error_burst ? 2'b10 : 2'b00;
        end
      end

      // Draw the next cycle's backpressure
      awready <= $urandom_range(99) >= aw_stall_percent;
      wready <= address_queue.size() > 0 && $urandom_range(99) >= w_stall_percent;
    end
  end

endmodule
