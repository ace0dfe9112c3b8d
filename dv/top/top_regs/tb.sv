// Register access test

module tb
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
);

  chd_top_harness #(.SymbolsPerBeat(SymbolsPerBeat)) h ();

  initial begin
    int file;
    int count;
    automatic int accesses = 0;
    string kind;
    string note;
    logic [15:0] address;
    logic [31:0] first;
    logic [31:0] second;
    int expected_resp;
    logic [31:0] data;
    logic [1:0] resp;

    h.watchdog_limit = 200000;
    file = $fopen(h.data_path("regs.txt"), "r");
    if (file == 0) $fatal(1, "cannot open regs.txt");

    $display("[%0d] reset", h.cycle);
    h.hard_reset();

    // Run the register map accesses
    while (!$feof(file)) begin
      count = $fscanf(file, "%s %h %h %h %d %s\n", kind, address, first, second, expected_resp, note);
      if (count != 6) begin
        if (!$feof(file)) $fatal(1, "regs.txt: cannot parse line %0d", accesses + 1);
        break;
      end
      accesses++;
      if (kind == "R") begin
        h.u_axil.read(address, data, resp);
        h.check(resp == 2'(expected_resp) && (resp != 2'b00 || (data & first) == (second & first)),
                $sformatf("%s: read %h gave %h response %0d, expected %h under mask %h, response %0d",
                          note, address, data, resp, second, first, expected_resp));
        if (resp != 2'b00)
          h.check(data == 32'h0, $sformatf("%s: error read returned %h, not 0", note, data));
      end else begin
        h.u_axil.write(address, first, resp, second[3:0]);
        h.check(resp == 2'(expected_resp),
                $sformatf("%s: write %h to %h with strobes %h gave response %0d, expected %0d", note,
                          first, address, second[3:0], resp, expected_resp));
      end
      if (accesses % 100 == 0) $display("[%0d] %0d accesses", h.cycle, accesses);
    end
    $fclose(file);
    $display("[%0d] %0d accesses from the register map", h.cycle, accesses);
    h.check(accesses > 100, "too few register accesses");
    h.finish();
  end

endmodule
