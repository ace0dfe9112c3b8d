// Gearbox from variable blocks to S-sample beats

module chd_tr_gearbox
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16,
    localparam int Samples = 2 * SymbolsPerBeat,
    localparam int Residue = 2 * Samples,
    localparam int Combined = 3 * Samples + 1,
    localparam int WidthFill = $clog2(Combined + 1)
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

  // Register the block and clear entries past its window
  logic valid_s1;
  sample_t [Pols-1:0][Samples:0] sample_s1;
  logic [WidthFill-1:0] length_s1;
  beat_number_t in_beat_s1;
  logic [WidthFill-1:0] block_length;

  always_comb begin
    case (block_window)
      SlipAdvance: block_length = WidthFill'(Samples + 1);
      SlipRetard: block_length = WidthFill'(Samples - 1);
      default: block_length = WidthFill'(Samples);
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= block_valid && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (block_valid) begin
      for (int pol = 0; pol < Pols; pol++) begin
        for (int index = 0; index <= Samples; index++) begin
          sample_s1[pol][index] <= (WidthFill'(index) < block_length) ? block_sample[pol][index] : '0;
        end
      end
      length_s1  <= block_length;
      in_beat_s1 <= block_in_beat;
    end
  end

  // Append the block behind the residue
  sample_t [Pols-1:0][Residue-1:0] residue_q;
  logic [WidthFill-1:0] fill_q;
  sample_t [Pols-1:0][Combined-1:0] combined;
  logic [WidthFill-1:0] total;
  logic fire;
  logic drop;
  logic [WidthFill-1:0] remaining;

  for (genvar pol = 0; pol < Pols; pol++) begin : g_append
    sample_t [Combined-1:0] shifted;

    // Shift the block by the fill, one fill bit per level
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

  always_comb begin
    total = fill_q + (valid_s1 ? length_s1 : '0);
    fire = total >= WidthFill'(Samples);
    drop = fire && (total - WidthFill'(Samples) > WidthFill'(Residue));
    remaining = total;
    if (drop) begin
      remaining = total - WidthFill'(2 * Samples);
    end else if (fire) begin
      remaining = total - WidthFill'(Samples);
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

  // Track tags of the two newest blocks
  beat_number_t newest_tag_q;
  beat_number_t older_tag_q;
  logic [WidthFill-1:0] newest_count_q;
  beat_number_t beat_in_beat;
  logic [WidthFill-1:0] newest_left;

  always_comb begin
    if (valid_s1 && fill_q < WidthFill'(Samples)) begin
      beat_in_beat = in_beat_s1;
    end else if (fill_q - newest_count_q < WidthFill'(Samples)) begin
      beat_in_beat = newest_tag_q;
    end else begin
      beat_in_beat = older_tag_q;
    end
    newest_left = valid_s1 ? length_s1 : newest_count_q;
    if (remaining < newest_left) begin
      newest_left = remaining;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_tag_q <= '0;
      older_tag_q <= '0;
      newest_count_q <= '0;
    end else if (clear) begin
      newest_tag_q <= '0;
      older_tag_q <= '0;
      newest_count_q <= '0;
    end else begin
      if (valid_s1) begin
        newest_tag_q <= in_beat_s1;
        older_tag_q  <= newest_tag_q;
      end
      newest_count_q <= newest_left;
    end
  end

  // Register the beat and its number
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
