// Timing gearbox

module chd_tr_gearbox
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16,
    localparam int Samples = 2 * SymbolsPerBeat,
    localparam int Residue = 2 * Samples,
    localparam int Combined = 3 * Samples + 1,
    localparam int WidthFill = $clog2(Combined + 1),
    localparam int Options = 4,
    localparam int OptionNone = 0,
    localparam int OptionShort = 1,
    localparam int OptionNominal = 2,
    localparam int OptionLong = 3
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 clear,
    input  logic                                 counter_clear,
    input  logic                                 block_valid,
    input  sample_t      [Pols-1:0][  Samples:0] block_sample,
    input  slip_t                                block_window,
    input  beat_number_t                         block_in_beat,
    output logic                                 beat_valid,
    output sample_t      [Pols-1:0][Samples-1:0] beat_sample,
    output beat_tag_t                            beat_tag,
    output logic                                 overflow,
    output counter_t                             overflow_count
);

  // Register and trim block
  logic valid_s1;
  sample_t [Pols-1:0][Samples:0] sample_s1;
  logic [Options-1:0] option_s1;
  beat_number_t in_beat_s1;
  logic [WidthFill-1:0] block_length;
  logic [Options-1:0] block_option;

  always_comb begin
    case (block_window)
      SlipAdvance: block_length = WidthFill'(Samples + 1);
      SlipRetard: block_length = WidthFill'(Samples - 1);
      default: block_length = WidthFill'(Samples);
    endcase
  end

  // Select one length option
  always_comb begin
    block_option = '0;
    if (!block_valid || clear) begin
      block_option[OptionNone] = 1'b1;
    end else begin
      case (block_window)
        SlipAdvance: block_option[OptionLong] = 1'b1;
        SlipRetard: block_option[OptionShort] = 1'b1;
        default: block_option[OptionNominal] = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      option_s1 <= Options'(1) << OptionNone;
    end else begin
      valid_s1  <= block_valid && !clear;
      option_s1 <= block_option;
    end
  end

  always_ff @(posedge clk) begin
    if (block_valid) begin
      for (int pol = 0; pol < Pols; pol++) begin
        for (int index = 0; index <= Samples; index++) begin
          sample_s1[pol][index] <= (WidthFill'(index) < block_length) ? block_sample[pol][index] : '0;
        end
      end
      in_beat_s1 <= block_in_beat;
    end
  end

  // Append block to residue
  sample_t [Pols-1:0][Residue-1:0] residue_q;
  logic [WidthFill-1:0] fill_q;
  sample_t [Pols-1:0][Combined-1:0] combined;
  logic fire;
  logic drop;
  logic [WidthFill-1:0] remaining;

  // Track tags and sample counts of the two newest blocks. The samples of older blocks are counted
  // in a register of their own, so the tag choice compares with a constant instead of subtracting.
  beat_number_t newest_tag_q;
  beat_number_t older_tag_q;
  logic [WidthFill-1:0] newest_count_q;
  logic [WidthFill-1:0] older_count_q;
  beat_number_t beat_in_beat;
  logic [WidthFill-1:0] newest_left;
  logic [WidthFill-1:0] older_left;

  // Evaluate all length options
  logic [Options-1:0] option_fire;
  logic [Options-1:0] option_drop;
  logic [Options-1:0][WidthFill-1:0] option_remaining;
  logic [Options-1:0][WidthFill-1:0] option_newest;
  logic [Options-1:0][WidthFill-1:0] option_older;

  for (genvar option = 0; option < Options; option++) begin : g_option
    localparam int Length = (option == OptionNone) ? 0 :
        (option == OptionShort) ? Samples - 1 : (option == OptionNominal) ? Samples : Samples + 1;
    logic [WidthFill-1:0] kept;
    logic [WidthFill-1:0] one_out;
    logic [WidthFill-1:0] two_out;
    logic [WidthFill-1:0] base;
    logic [WidthFill-1:0] base_one_out;
    logic [WidthFill-1:0] base_two_out;
    logic below_one;
    logic below_two;

    // Form fills per beat count
    assign kept = fill_q + WidthFill'(Length);
    assign one_out = fill_q + WidthFill'(Length - Samples);
    assign two_out = fill_q + WidthFill'(Length - 2 * Samples);

    // Compare fill with constants
    assign option_fire[option] = (Length >= Samples) || (fill_q >= WidthFill'(Samples - Length));
    assign option_drop[option] = fill_q > WidthFill'(3 * Samples - Length);

    // Count older samples
    assign base = (option == OptionNone) ? older_count_q : fill_q;
    assign base_one_out = base - WidthFill'(Samples);
    assign base_two_out = base - WidthFill'(2 * Samples);
    assign below_one = base < WidthFill'(Samples);
    assign below_two = base < WidthFill'(2 * Samples);

    always_comb begin
      if (option_drop[option]) begin
        option_remaining[option] = two_out;
        option_older[option] = below_two ? '0 : base_two_out;
      end else if (option_fire[option]) begin
        option_remaining[option] = one_out;
        option_older[option] = below_one ? '0 : base_one_out;
      end else begin
        option_remaining[option] = kept;
        option_older[option] = base;
      end
      // Trim the newest count
      if (option == OptionNone) begin
        option_newest[option] = newest_count_q;
      end else begin
        option_newest[option] = WidthFill'(Length);
      end
      if ((option_drop[option] && below_two) || (option_fire[option] && below_one)) begin
        option_newest[option] = option_remaining[option];
      end
    end
  end

  // Pick the block's option
  always_comb begin
    fire = 1'b0;
    drop = 1'b0;
    remaining = '0;
    newest_left = '0;
    older_left = '0;
    for (int option = 0; option < Options; option++) begin
      if (option_s1[option]) begin
        fire = fire | option_fire[option];
        drop = drop | option_drop[option];
        remaining = remaining | option_remaining[option];
        newest_left = newest_left | option_newest[option];
        older_left = older_left | option_older[option];
      end
    end
  end

  // Tag beat by newest block
  always_comb begin
    if (valid_s1 && fill_q < WidthFill'(Samples)) begin
      beat_in_beat = in_beat_s1;
    end else if (older_count_q < WidthFill'(Samples)) begin
      beat_in_beat = newest_tag_q;
    end else begin
      beat_in_beat = older_tag_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_tag_q <= '0;
      older_tag_q <= '0;
      newest_count_q <= '0;
      older_count_q <= '0;
    end else if (clear) begin
      newest_tag_q <= '0;
      older_tag_q <= '0;
      newest_count_q <= '0;
      older_count_q <= '0;
    end else begin
      if (valid_s1) begin
        newest_tag_q <= in_beat_s1;
        older_tag_q  <= newest_tag_q;
      end
      newest_count_q <= newest_left;
      older_count_q  <= older_left;
    end
  end

  for (genvar pol = 0; pol < Pols; pol++) begin : g_append
    sample_t [Combined-1:0] shifted;

    // Shift block by fill
    always_comb begin
      for (int index = 0; index < Combined; index++) begin
        shifted[index] = (index <= Samples) ? sample_s1[pol][index%(Samples+1)] : '0;
      end
      for (int bit_index = 0; bit_index < WidthFill; bit_index++) begin
        if (fill_q[bit_index]) begin
          shifted = shifted << ((2 ** bit_index) * $bits(sample_t));
        end
      end
      for (int index = 0; index < Combined; index++) begin
        combined[pol][index] = (index < Residue) ? residue_q[pol][index%Residue] : '0;
        if (valid_s1) begin
          combined[pol][index] = combined[pol][index] | shifted[index];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (clear) begin
      fill_q <= '0;
    end else begin
      fill_q <= remaining;
    end
  end

  // Keep the residue zero past the fill, so the append is an OR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int pol = 0; pol < Pols; pol++) begin
        for (int index = 0; index < Residue; index++) begin
          residue_q[pol][index] <= '0;
        end
      end
    end else if (clear) begin
      for (int pol = 0; pol < Pols; pol++) begin
        for (int index = 0; index < Residue; index++) begin
          residue_q[pol][index] <= '0;
        end
      end
    end else if (valid_s1 || fire) begin
      for (int pol = 0; pol < Pols; pol++) begin
        for (int index = 0; index < Residue; index++) begin
          if (drop) begin
            residue_q[pol][index] <= (index + 2 * Samples < Combined) ?
                combined[pol][(index+2*Samples)%Combined] : '0;
          end else if (fire) begin
            residue_q[pol][index] <= combined[pol][index+Samples];
          end else begin
            residue_q[pol][index] <= combined[pol][index];
          end
        end
      end
    end
  end

  // Register beat and number
  beat_number_t out_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      out_beat_q <= '0;
    end else if (clear) begin
      beat_valid <= 1'b0;
      out_beat_q <= '0;
    end else begin
      beat_valid <= fire;
      if (fire) begin
        out_beat_q <= out_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      for (int pol = 0; pol < Pols; pol++) begin
        beat_sample[pol] <= combined[pol][Samples-1:0];
      end
      beat_tag.in_beat  <= beat_in_beat;
      beat_tag.out_beat <= out_beat_q;
    end
  end

  // Flag overflow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow <= 1'b0;
      overflow_count <= '0;
    end else if (clear) begin
      overflow <= 1'b0;
      overflow_count <= '0;
    end else begin
      if (drop) begin
        overflow <= 1'b1;
      end
      if (counter_clear) begin
        overflow_count <= '0;
      end else if (drop && overflow_count != '1) begin
        overflow_count <= overflow_count + 1'b1;
      end
    end
  end

endmodule
