// chd_fft unit testbench

module tb #(
    parameter int SymbolsPerBeat = 16
);

  localparam int Points = 4 * SymbolsPerBeat;
  localparam int Stages = $clog2(Points);
  localparam int Width = 14;
  localparam int TagWidth = 16;
  localparam int Transforms = 4;
  localparam bit InverseOf[Transforms] = '{1'b0, 1'b0, 1'b1, 1'b1};
  localparam logic [31:0] ScheduleOf[Transforms] = '{
      32'hFFFF_FFFF,
      32'h5555_5555,
      32'hAAAA_AAAA,
      32'h0000_0000
  };
  localparam int DrainLimit = 1000;

  typedef logic signed [Points-1:0][Width-1:0] beat_t;

  logic clk;
  logic rst_n;
  logic clear;
  logic in_valid;
  logic [TagWidth-1:0] in_tag;
  logic sat_clear;
  beat_t in_re[Transforms];
  beat_t in_im[Transforms];
  logic out_valid[Transforms];
  logic [TagWidth-1:0] out_tag[Transforms];
  beat_t out_re[Transforms];
  beat_t out_im[Transforms];
  logic [Stages-1:0] sat_flag[Transforms];

  string vector_dir;
  int vector_count;
  int plan_count;
  real bound[Transforms];
  real worst[Transforms];
  real reference_re[Transforms][];
  real reference_im[Transforms][];
  bit checked[Transforms][];
  int input_file[Transforms];
  int next_vector;
  int in_flight[Transforms][$];
  int compared[Transforms];
  int dropped;
  int failures;
  int checks;
  logic [Stages-1:0] seen_flag[Transforms];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Transforms under test
  for (genvar which = 0; which < Transforms; which++) begin : g_dut
    chd_fft #(
        .Points(Points),
        .Inverse(InverseOf[which]),
        .Width(Width),
        .ScaleSchedule(ScheduleOf[which]),
        .TagWidth(TagWidth)
    ) u_dut (
        .clk(clk),
        .rst_n(rst_n),
        .clear(clear),
        .in_valid(in_valid),
        .in_tag(in_tag),
        .in_re(in_re[which]),
        .in_im(in_im[which]),
        .out_valid(out_valid[which]),
        .out_tag(out_tag[which]),
        .out_re(out_re[which]),
        .out_im(out_im[which]),
        .sat_clear(sat_clear),
        .sat_flag(sat_flag[which])
    );
  end

  task automatic fail(string message);
    failures++;
    $error("%s", message);
  endtask

  // Read plan and references
  task automatic load_vectors();
    int file;
    int points;
    int inverse;
    logic [31:0] schedule;
    int code;
    real value_re;
    real value_im;
    file = $fopen({vector_dir, "/meta.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s/meta.txt", vector_dir);
    end
    code = $fscanf(file, "%d %d %d", points, vector_count, plan_count);
    if (code != 3 || points != Points) begin
      $fatal(1, "vectors are for %0d points, testbench has %0d", points, Points);
    end
    for (int which = 0; which < Transforms; which++) begin
      code = $fscanf(file, "%d %h %f", inverse, schedule, bound[which]);
      if (code != 3 || inverse != int'(InverseOf[which]) || schedule != ScheduleOf[which]) begin
        $fatal(1, "vectors describe another transform %0d", which);
      end
    end
    $fclose(file);

    for (int which = 0; which < Transforms; which++) begin
      reference_re[which] = new[vector_count * Points];
      reference_im[which] = new[vector_count * Points];
      checked[which] = new[vector_count];
      file = $fopen($sformatf("%s/ref_%0d.txt", vector_dir, which), "r");
      for (int index = 0; index < vector_count * Points; index++) begin
        code = $fscanf(file, "%f %f", value_re, value_im);
        if (code != 2) begin
          $fatal(1, "reference %0d of transform %0d is short", index, which);
        end
        reference_re[which][index] = value_re;
        reference_im[which][index] = value_im;
      end
      $fclose(file);
      input_file[which] = $fopen($sformatf("%s/in_%0d.txt", vector_dir, which), "r");
    end
    $display("chd_fft_tb: N = %0d, %0d vectors", Points, vector_count);
  endtask

  // Drive the next vectors
  task automatic drive_vector();
    int code;
    int check;
    int value_re;
    int value_im;
    for (int which = 0; which < Transforms; which++) begin
      code = $fscanf(input_file[which], "%d", check);
      if (code != 1) begin
        $fatal(1, "input vector %0d of transform %0d is missing", next_vector, which);
      end
      checked[which][next_vector] = check != 0;
      for (int position = 0; position < Points; position++) begin
        code = $fscanf(input_file[which], "%d %d", value_re, value_im);
        if (code != 2) begin
          $fatal(1, "input vector %0d of transform %0d is short", next_vector, which);
        end
        in_re[which][position] = Width'(value_re);
        in_im[which][position] = Width'(value_im);
      end
    end
    in_tag = TagWidth'(next_vector);
    next_vector++;
  endtask

  // Compare one output beat
  task automatic check_beat(int which);
    int  vector;
    real error;
    if (in_flight[which].size() == 0) begin
      fail($sformatf("transform %0d: output beat with nothing in flight", which));
      return;
    end
    vector = in_flight[which].pop_front();
    if (out_tag[which] != TagWidth'(vector)) begin
      fail($sformatf("transform %0d: tag %0d, expected %0d", which, out_tag[which], vector));
      return;
    end
    if (!checked[which][vector]) begin
      return;
    end
    compared[which]++;
    for (int bin = 0; bin < Points; bin++) begin
      error = $signed(out_re[which][bin]) - reference_re[which][vector*Points+bin];
      error = error < 0.0 ? -error : error;
      worst[which] = error > worst[which] ? error : worst[which];
      if (error > bound[which] + 1.0e-5) begin
        fail($sformatf(
             "transform %0d vector %0d bin %0d: re %0d, reference %f",
             which,
             vector,
             bin,
             $signed(
                 out_re[which][bin]
             ),
             reference_re[which][vector*Points+bin]
             ));
      end
      error = $signed(out_im[which][bin]) - reference_im[which][vector*Points+bin];
      error = error < 0.0 ? -error : error;
      worst[which] = error > worst[which] ? error : worst[which];
      if (error > bound[which] + 1.0e-5) begin
        fail($sformatf(
             "transform %0d vector %0d bin %0d: im %0d, reference %f",
             which,
             vector,
             bin,
             $signed(
                 out_im[which][bin]
             ),
             reference_im[which][vector*Points+bin]
             ));
      end
    end
  endtask

  // Score outputs before new beats
  always @(posedge clk) begin
    if (rst_n) begin
      for (int which = 0; which < Transforms; which++) begin
        if (sat_clear) begin
          seen_flag[which] |= sat_flag[which];
        end
      end
      for (int which = 0; which < Transforms; which++) begin
        if ($isunknown(out_valid[which])) begin
          fail($sformatf("transform %0d: out_valid unknown", which));
        end else if (out_valid[which]) begin
          check_beat(which);
        end
      end
      if (clear) begin
        dropped += in_flight[0].size() + int'(in_valid);
        for (int which = 0; which < Transforms; which++) begin
          in_flight[which].delete();
        end
      end else if (in_valid) begin
        for (int which = 0; which < Transforms; which++) begin
          in_flight[which].push_back(int'(in_tag));
        end
      end
    end
  end

  // Play the plan
  task automatic run_plan();
    int file;
    int code;
    string kind;
    int field[Transforms];
    string flags;
    file = $fopen({vector_dir, "/plan.txt"}, "r");
    for (int line = 0; line < plan_count; line++) begin
      code = $fscanf(file, "%s", kind);
      for (int index = 0; index < (kind == "C" ? 3 : Transforms); index++) begin
        code += $fscanf(file, "%d", field[index]);
      end
      if (code != (kind == "C" ? 4 : Transforms + 1)) begin
        $fatal(1, "plan line %0d is malformed", line);
      end
      if (kind == "F" || kind == "S") begin
        flags = "";
        for (int which = 0; which < Transforms; which++) begin
          checks++;
          if (kind == "S") begin
            if (int'(seen_flag[which]) != field[which]) begin
              fail($sformatf(
                   "transform %0d: flags seen under sat_clear %b, expected %b",
                   which,
                   seen_flag[which],
                   Stages'(field[which])
                   ));
            end
            flags = {flags, $sformatf(" %b", seen_flag[which])};
            seen_flag[which] = '0;
            continue;
          end
          seen_flag[which] = '0;
          if (int'(sat_flag[which]) != field[which]) begin
            fail($sformatf(
                 "transform %0d: sat_flag %b, expected %b",
                 which,
                 sat_flag[which],
                 Stages'(field[which])
                 ));
          end
          flags = {flags, $sformatf(" %b", sat_flag[which])};
        end
        $display("chd_fft_tb: flags%s %s at vector %0d", flags,
                 kind == "S" ? "seen under sat_clear" : "checked", next_vector);
        continue;
      end
      @(negedge clk);
      in_valid = field[0] != 0;
      clear = field[1] != 0;
      sat_clear = field[2] != 0;
      if (in_valid) begin
        drive_vector();
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    clear = 1'b0;
    sat_clear = 1'b0;
    $fclose(file);
  endtask

  initial begin
    rst_n = 1'b0;
    clear = 1'b0;
    in_valid = 1'b0;
    sat_clear = 1'b0;
    in_tag = '0;
    next_vector = 0;
    failures = 0;
    checks = 0;
    dropped = 0;
    for (int which = 0; which < Transforms; which++) begin
      in_re[which] = '0;
      in_im[which] = '0;
      worst[which] = 0.0;
      compared[which] = 0;
      seen_flag[which] = '0;
    end
    if (!$value$plusargs("data_dir=%s", vector_dir)) begin
      $fatal(1, "give the vector folder with +data_dir=DIR");
    end
    load_vectors();

    // Release the reset
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    run_plan();
    repeat (DrainLimit) begin
      @(negedge clk);
      if (in_flight[0].size() == 0) begin
        break;
      end
    end

    // Report the summary
    for (int which = 0; which < Transforms; which++) begin
      checks += compared[which];
      if (in_flight[which].size() != 0) begin
        fail($sformatf("transform %0d: %0d beats never came out", which, in_flight[which].size()));
      end
      if (compared[which] == 0) begin
        fail($sformatf("transform %0d: no beat compared", which));
      end
      $display("chd_fft_tb: transform %0d compared %0d beats, worst error %0.3f of %0.3f LSB",
               which, compared[which], worst[which], bound[which]);
    end
    $display("chd_fft_tb: %0d beats issued, %0d dropped by clear", next_vector, dropped);
    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) begin
      $error("chd_fft_tb: TEST FAILED");
    end else begin
      $display("chd_fft_tb: TEST PASSED");
    end
    $finish;
  end

endmodule
