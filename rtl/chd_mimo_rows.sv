// Equalizer rows at zero frequency

module chd_mimo_rows
  import chd_pkg::*;
  import chd_mimo_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic [        7:0]           threshold,
    input  tap_t [Filters-1:0][Taps-1:0] tap,
    output logic                         rows_parallel
);

  localparam int RowSumWidth = TapWidth + $clog2(Taps);
  localparam int HalfWidth = 2 * RowSumWidth;
  localparam int RowWidth = HalfWidth + 1;
  localparam int Parts = 2 * Filters;
  localparam int ProductDigits = booth_digits(RowSumWidth);
  localparam int ProductOperands = 2 * (ProductDigits + 1) + 1;
  localparam int Quantities = 4;
  localparam int Halves = 2 * Quantities;
  localparam int CrossRe = 0;
  localparam int CrossIm = 1;
  localparam int EnergyX = 2;
  localparam int EnergyY = 3;
  localparam int SumStage = 0;
  localparam int ResolveStage = 1;
  localparam int ProductStage = 2;
  localparam int HalfStage = 3;
  localparam int TotalStage = 4;

  // Cancel the Booth row offsets of both products of a half
  localparam logic [HalfWidth-1:0] ProductOffset = HalfWidth'(-2 * booth_offset(
      RowSumWidth, RowSumWidth
  ));

  // Keep each tree to one stage, which the row test delay counts on
  if (csa_stages(
          Taps, SumLevelsPerStage
      ) != 1 || csa_stages(
          ProductOperands, SumLevelsPerStage
      ) != 1 || HalfWidth > WordWidth || ProductDigits > BoothMaxDigits) begin : g_stages
    $error("chd_mimo_rows: the row sums or products do not fit one stage each");
  end

  logic [TotalStage:0] valid_q;
  logic [7:0] threshold_q[TotalStage+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[TotalStage-1:0], 1'b1};
    end
  end

  // Take the threshold with the taps
  always_ff @(posedge clk) begin
    threshold_q[0] <= threshold;
    for (int stage = 1; stage <= TotalStage; stage++) begin
      if (valid_q[stage-1]) begin
        threshold_q[stage] <= threshold_q[stage-1];
      end
    end
  end

  // Sum each filter's taps, part by part
  logic [Parts-1:0][RowSumWidth-1:0] part_sum;
  logic [Parts-1:0][RowSumWidth-1:0] part_carry;
  logic signed [RowSumWidth-1:0] row_sum_q[Parts];

  for (genvar part = 0; part < Parts; part++) begin : g_part
    logic [Taps-1:0][RowSumWidth-1:0] operand;

    always_comb begin
      for (int index = 0; index < Taps; index++) begin
        if (part % 2 == 0) begin
          operand[index] = RowSumWidth'(tap[part/2][index].re);
        end else begin
          operand[index] = RowSumWidth'(tap[part/2][index].im);
        end
      end
    end

    chd_mimo_csa_tree #(
        .Operands      (Taps),
        .Width         (RowSumWidth),
        .LevelsPerStage(SumLevelsPerStage)
    ) u_tree (
        .clk         (clk),
        .level_enable(1'b1),
        .operand     (operand),
        .sum_vector  (part_sum[part]),
        .carry_vector(part_carry[part])
    );
  end

  // Resolve the sums
  always_ff @(posedge clk) begin
    if (valid_q[SumStage]) begin
      for (int part = 0; part < Parts; part++) begin
        row_sum_q[part] <= part_sum[part] + part_carry[part];
      end
    end
  end

  // Multiply the sums as Booth rows and compress them in the same stage
  function automatic int part_of(int filter, int imaginary);
    return 2 * filter + imaginary;
  endfunction

  logic signed [HalfWidth-1:0] half_q[Halves];
  logic signed [RowWidth-1:0] total_q[Quantities];
  logic [Halves-1:0][HalfWidth-1:0] half_sum;
  logic [Halves-1:0][HalfWidth-1:0] half_carry;

  for (genvar half = 0; half < Halves; half++) begin : g_half
    localparam bit Energy = (half >= 2 * EnergyX);
    localparam int First = Energy ? half - 2 * EnergyX : FilterXx + (half % 2);
    localparam int Second = Energy ? First : FilterYx + (half % 2);
    localparam bit Imaginary = (half / 2 == CrossIm);

    logic [1:0][RowSumWidth-1:0] multiplier;
    logic [1:0][RowSumWidth-1:0] multiplicand;
    logic [1:0] negate;
    logic [1:0][BoothMaxDigits:0][WordWidth-1:0] rows;
    logic [ProductOperands-1:0][HalfWidth-1:0] operand;

    // Real part and energies a_r b_r + a_i b_i, imaginary part a_i b_r - a_r b_i
    always_comb begin
      if (Imaginary) begin
        multiplier[0]   = row_sum_q[part_of(Second, 0)];
        multiplicand[0] = row_sum_q[part_of(First, 1)];
        multiplier[1]   = row_sum_q[part_of(Second, 1)];
        multiplicand[1] = row_sum_q[part_of(First, 0)];
        negate          = 2'b10;
      end else begin
        multiplier[0]   = row_sum_q[part_of(Second, 0)];
        multiplicand[0] = row_sum_q[part_of(First, 0)];
        multiplier[1]   = row_sum_q[part_of(Second, 1)];
        multiplicand[1] = row_sum_q[part_of(First, 1)];
        negate          = 2'b00;
      end
    end

    for (genvar product = 0; product < 2; product++) begin : g_product
      assign rows[product] = booth_rows(
          WordWidth'($signed(
              multiplier[product]
          )),
          RowSumWidth,
          WordWidth'($signed(
              multiplicand[product]
          )),
          RowSumWidth,
          negate[product]
      );

      for (genvar digit = 0; digit <= ProductDigits; digit++) begin : g_digit
        localparam int Row = (digit < ProductDigits) ? digit : BoothMaxDigits;

        assign operand[product*(ProductDigits+1)+digit] = HalfWidth'(rows[product][Row]);
      end
    end

    assign operand[ProductOperands-1] = ProductOffset;

    chd_mimo_csa_tree #(
        .Operands      (ProductOperands),
        .Width         (HalfWidth),
        .LevelsPerStage(SumLevelsPerStage)
    ) u_tree (
        .clk         (clk),
        .level_enable(valid_q[ResolveStage]),
        .operand     (operand),
        .sum_vector  (half_sum[half]),
        .carry_vector(half_carry[half])
    );
  end

  // Resolve each half. A quantity is summed in two halves of two products each, because a
  // half fits the compressor words and a whole quantity needs one bit more.
  always_ff @(posedge clk) begin
    if (valid_q[ProductStage]) begin
      for (int half = 0; half < Halves; half++) begin
        half_q[half] <= half_sum[half] + half_carry[half];
      end
    end
  end

  // Add the two halves of each quantity
  always_ff @(posedge clk) begin
    if (valid_q[HalfStage]) begin
      for (int quantity = 0; quantity < Quantities; quantity++) begin
        total_q[quantity] <= RowWidth'(half_q[2*quantity]) + RowWidth'(half_q[2*quantity+1]);
      end
    end
  end

  // Normalize and compare as the correlation does
  chd_mimo_normalized_compare #(
      .ValueWidth(RowWidth)
  ) u_compare (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .value_valid(valid_q[TotalStage]),
      .threshold  (threshold_q[TotalStage]),
      .cross_re   (total_q[CrossRe]),
      .cross_im   (total_q[CrossIm]),
      .energy_x   (total_q[EnergyX]),
      .energy_y   (total_q[EnergyY]),
      .above      (rows_parallel)
  );

endmodule
