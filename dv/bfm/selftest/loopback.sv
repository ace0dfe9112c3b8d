// Peers for the testbench self-test

// Eight-word register slave. The last word is read-only, and addresses past it answer SLVERR.
module selftest_axil_slave (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        awvalid,
    output logic        awready,
    input  logic [15:0] awaddr,
    input  logic        wvalid,
    output logic        wready,
    input  logic [31:0] wdata,
    input  logic [ 3:0] wstrb,
    output logic        bvalid,
    input  logic        bready,
    output logic [ 1:0] bresp,
    input  logic        arvalid,
    output logic        arready,
    input  logic [15:0] araddr,
    output logic        rvalid,
    input  logic        rready,
    output logic [31:0] rdata,
    output logic [ 1:0] rresp
);

  logic [31:0] words[8];
  logic        have_address;
  logic        have_data;
  logic [15:0] address;
  logic [31:0] data;
  logic [ 3:0] strobe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bresp <= '0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      rdata <= '0;
      rresp <= '0;
      have_address <= 1'b0;
      have_data <= 1'b0;
      for (int index = 0; index < 8; index++) words[index] <= 32'hA000_0000 + index;
    end else begin
      // Accept with random stalls
      awready <= !have_address && !awready && $urandom_range(3) != 0;
      wready <= !have_data && !wready && $urandom_range(3) != 0;
      if (awvalid && awready) begin
        have_address <= 1'b1;
        address <= awaddr;
        awready <= 1'b0;
      end
      if (wvalid && wready) begin
        have_data <= 1'b1;
        data <= wdata;
        strobe <= wstrb;
        wready <= 1'b0;
      end

      // Write and answer
      if (have_address && have_data && !bvalid) begin
        if (address[15:2] < 7 && address[1:0] == 0) begin
          for (int lane = 0; lane < 4; lane++)
            if (strobe[lane]) words[address[4:2]][8*lane+:8] <= data[8*lane+:8];
          bresp <= 2'b00;
        end else begin
          bresp <= 2'b10;
        end
        bvalid <= 1'b1;
      end
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        have_address <= 1'b0;
        have_data <= 1'b0;
      end

      // Answer reads
      arready <= !rvalid && !arready && !(arvalid && arready) && $urandom_range(3) != 0;
      if (arvalid && arready) begin
        arready <= 1'b0;
        rvalid <= 1'b1;
        rdata <= araddr[15:2] < 8 ? words[araddr[4:2]] : 32'h0;
        rresp <= araddr[15:2] < 8 && araddr[1:0] == 0 ? 2'b00 : 2'b10;
      end
      if (rvalid && rready) rvalid <= 1'b0;
    end
  end

endmodule

// Counting burst writer
module selftest_axi_writer (
    input  logic         clk,
    input  logic         rst_n,
    output logic         awvalid,
    input  logic         awready,
    output logic [  3:0] awid,
    output logic [ 31:0] awaddr,
    output logic [  7:0] awlen,
    output logic [  2:0] awsize,
    output logic [  1:0] awburst,
    output logic [  3:0] awcache,
    output logic [  2:0] awprot,
    output logic         wvalid,
    input  logic         wready,
    output logic [127:0] wdata,
    output logic [ 15:0] wstrb,
    output logic         wlast,
    input  logic         bvalid,
    output logic         bready,
    input  logic [  1:0] bresp
);

  int responses = 0;
  int error_responses = 0;

  initial begin
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    awid = '0;
    awaddr = '0;
    awlen = '0;
    awsize = 3'd4;
    awburst = 2'b01;
    awcache = '0;
    awprot = '0;
    wdata = '0;
    wstrb = '1;
    wlast = 1'b0;
  end

  function automatic logic [127:0] pattern(input logic [31:0] address);
    return {4{address ^ 32'h5A5A_0000}};
  endfunction

  always @(posedge clk) begin
    if (bvalid && bready) begin
      responses++;
      if (bresp != 2'b00) error_responses++;
    end
    bready <= rst_n && $urandom_range(3) != 0;
  end

  // Write one burst
  task automatic burst(input logic [31:0] address, input int beats);
    fork
      begin
        @(posedge clk);
        awvalid <= 1'b1;
        awaddr <= address;
        awlen <= 8'(beats - 1);
        do @(posedge clk); while (!awready);
        awvalid <= 1'b0;
      end
      begin
        @(posedge clk);
        for (int beat = 0; beat < beats; beat++) begin
          @(posedge clk);
          wvalid <= 1'b1;
          wdata <= pattern(address + 16 * beat);
          wlast <= beat == beats - 1;
          do @(posedge clk); while (!wready);
          wvalid <= 1'b0;
          wlast <= 1'b0;
        end
      end
    join
  endtask

endmodule
