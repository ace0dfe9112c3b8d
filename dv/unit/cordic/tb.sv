// CORDIC unit testbench

module tb_cordic_case #(
    parameter string Name = "foe_polar",
    parameter bit Vectoring = 1'b1,
    parameter int Width = 13,
    parameter int Stages = 14,
    parameter int PhaseWidth = 12,
    parameter int Guard = 5,
    parameter int AngleGuard = 4,
    parameter bit Compensate = 1'b1,
    parameter int AngleBound = 1,
    parameter int CoordBound = 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   checks,
    output int   failures
);

  localparam int Vectors = 2000;
  localparam int Latency = Stages + (Compensate ? 3 : 2);

  typedef struct {
    longint x, y, z, exact_x, exact_y, exact_z, ideal_x, ideal_y, ideal_z, checked;
  } vector_t;

  vector_t vectors[Vectors];
  logic in_valid;
  logic signed [Width-1:0] in_x;
  logic signed [Width-1:0] in_y;
  logic [PhaseWidth-1:0] in_z;
  logic [15:0] in_side;
  logic out_valid;
  logic signed [Width-1:0] out_x;
  logic signed [Width-1:0] out_y;
  logic [PhaseWidth-1:0] out_z;
  logic [15:0] out_side;
  int sent;
  int received;
  int cycle;
  int sent_cycle[Vectors];

  chd_cordic #(
      .Vectoring (Vectoring),
      .Width     (Width),
      .Stages    (Stages),
      .PhaseWidth(PhaseWidth),
      .Guard     (Guard),
      .AngleGuard(AngleGuard),
      .Compensate(Compensate),
      .SideWidth (16)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (in_valid),
      .in_x     (in_x),
      .in_y     (in_y),
      .in_z     (in_z),
      .in_side  (in_side),
      .out_valid(out_valid),
      .out_x    (out_x),
      .out_y    (out_y),
      .out_z    (out_z),
      .out_side (out_side)
  );

  // Load the vectors
  initial begin
    string data_dir;
    int handle;
    if (!$value$plusargs("data_dir=%s", data_dir)) $fatal(1, "no +data_dir");
    handle = $fopen({data_dir, "/", Name, ".txt"}, "r");
    if (handle == 0) $fatal(1, "%s: cannot open vectors", Name);
    for (int i = 0; i < Vectors; i++) begin
      if ($fscanf(
              handle,
              "%d %d %d %d %d %d %d %d %d %d",
              vectors[i].x,
              vectors[i].y,
              vectors[i].z,
              vectors[i].exact_x,
              vectors[i].exact_y,
              vectors[i].exact_z,
              vectors[i].ideal_x,
              vectors[i].ideal_y,
              vectors[i].ideal_z,
              vectors[i].checked
          ) != 10)
        $fatal(1, "%s: short vector file at line %0d", Name, i);
    end
    $fclose(handle);
  end

  // Drive with random gaps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      sent <= 0;
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      in_valid <= 1'b0;
      if (sent < Vectors && ($urandom_range(3) != 0)) begin
        in_valid <= 1'b1;
        in_x <= Width'(vectors[sent].x);
        in_y <= Width'(vectors[sent].y);
        in_z <= PhaseWidth'(vectors[sent].z);
        in_side <= 16'(sent);
        sent_cycle[sent] <= cycle + 1;
        sent <= sent + 1;
      end
    end
  end

  function automatic longint wrapped(longint value, int bits);
    longint full = longint'(1) << bits;
    value = value % full;
    if (value >= full / 2) value -= full;
    if (value < -full / 2) value += full;
    return value;
  endfunction

  // Check every result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      received <= 0;
      checks   <= 0;
      failures <= 0;
    end else if (out_valid) begin
      automatic vector_t v = vectors[received];
      automatic int errors = 0;
      if (out_side != 16'(received)) errors++;
      if (cycle - sent_cycle[received] != Latency) errors++;
      if (out_x != v.exact_x || out_y != v.exact_y || out_z != v.exact_z) errors++;
      if (v.checked != 0) begin
        if (Vectoring) begin
          if (wrapped(
                  longint'(out_z) - v.ideal_z, PhaseWidth
              ) > AngleBound || wrapped(
                  longint'(out_z) - v.ideal_z, PhaseWidth
              ) < -AngleBound)
            errors++;
          if (CoordBound > 0 && v.ideal_x < (1 << (Width - 1)) - 1
              && (out_x - v.ideal_x > CoordBound || v.ideal_x - out_x > CoordBound))
            errors++;
        end else begin
          if (out_x - v.ideal_x > CoordBound || v.ideal_x - out_x > CoordBound) errors++;
          if (out_y - v.ideal_y > CoordBound || v.ideal_y - out_y > CoordBound) errors++;
        end
      end
      if (errors != 0) begin
        failures <= failures + 1;
        $error(
            "%s vector %0d: in (%0d, %0d, %0d) out (%0d, %0d, %0d) exact (%0d, %0d, %0d) ideal (%0d, %0d, %0d) side %0d latency %0d",
            Name, received, int'(v.x), int'(v.y), int'(v.z), out_x, out_y, out_z, int'(v.exact_x),
            int'(v.exact_y), int'(v.exact_z), int'(v.ideal_x), int'(v.ideal_y), int'(v.ideal_z),
            out_side, cycle - sent_cycle[received]);
      end
      checks   <= checks + 1;
      received <= received + 1;
    end
  end

  assign done = (received == Vectors);

endmodule

module tb #(
    parameter int SymbolsPerBeat = 16
);

  localparam int Cases = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Cases-1:0] done;
  int checks[Cases];
  int failures[Cases];

  always #1 clk = ~clk;

  // Rounding of the ideal values adds half an LSB to each bound
  tb_cordic_case #("foe_polar", 1'b1, 13, 14, 12, 5, 4, 1'b1, 2, 2) u_foe_polar (
      .clk     (clk),
      .rst_n   (rst_n),
      .done    (done[0]),
      .checks  (checks[0]),
      .failures(failures[0])
  );
  tb_cordic_case #("foe_coarse", 1'b1, 14, 20, 20, 8, 4, 1'b0, 4, 0) u_foe_coarse (
      .clk     (clk),
      .rst_n   (rst_n),
      .done    (done[1]),
      .checks  (checks[1]),
      .failures(failures[1])
  );
  tb_cordic_case #("cpr_phasor", 1'b0, 10, 10, 12, 2, 3, 1'b0, 0, 4) u_cpr_phasor (
      .clk     (clk),
      .rst_n   (rst_n),
      .done    (done[2]),
      .checks  (checks[2]),
      .failures(failures[2])
  );
  tb_cordic_case #("cpr_angle", 1'b1, 15, 14, 16, 4, 2, 1'b0, 5, 0) u_cpr_angle (
      .clk     (clk),
      .rst_n   (rst_n),
      .done    (done[3]),
      .checks  (checks[3]),
      .failures(failures[3])
  );
  tb_cordic_case #("cpr_output", 1'b0, 13, 14, 12, 5, 4, 1'b1, 0, 3) u_cpr_output (
      .clk     (clk),
      .rst_n   (rst_n),
      .done    (done[4]),
      .checks  (checks[4]),
      .failures(failures[4])
  );

  // Run and report
  initial begin
    int total_checks;
    int total_failures;
    $display("cordic: %0d instances, P = %0d", Cases, SymbolsPerBeat);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    fork
      begin
        wait (&done);
      end
      begin
        repeat (20000) @(posedge clk);
        $fatal(1, "cordic: watchdog expired");
      end
    join_any
    disable fork;
    repeat (2) @(posedge clk);
    total_checks   = 0;
    total_failures = 0;
    for (int i = 0; i < Cases; i++) begin
      $display("cordic: instance %0d, %0d vectors checked, %0d failed", i, checks[i], failures[i]);
      total_checks += checks[i];
      total_failures += failures[i];
    end
    if (total_failures == 0 && total_checks == Cases * 2000) $display("TEST PASSED");
    else $error("cordic: %0d failures in %0d checks", total_failures, total_checks);
    $finish;
  end

endmodule
