// Constellation histograms

module chd_mon_hist
  import chd_pkg::*;
#(
    parameter int SymbolsPerBeat = 16
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_dp_reset,

    input logic hist_enable,
    input logic hist_freeze,
    input logic [1:0] hist_source,

    input logic                                   mimo_mon_valid,
    input symbol_t [Pols-1:0][SymbolsPerBeat-1:0] mimo_mon_symbol,
    input logic                                   cpr_mon_valid,
    input symbol_t [Pols-1:0][SymbolsPerBeat-1:0] cpr_mon_symbol,

    input  hist_request_t  ctl_mon_hist_request,
    output hist_response_t mon_ctl_hist_response
);

  localparam int BinBits = 5;
  localparam int BinsPerWord = 4;
  localparam int CountWidth = 16;
  localparam int WordWidth = BinsPerWord * CountWidth;
  localparam int Words = 1024 / BinsPerWord;
  localparam int WordAddressWidth = $clog2(Words);
  localparam int LaneWidth = $clog2(BinsPerWord);
  localparam int IndexWidth = $clog2(SymbolsPerBeat);
  localparam logic [1:0] SourceMimo = 2'd1;
  localparam logic [CountWidth-1:0] CountMax = '1;

  typedef logic [2*BinBits-1:0] bin_t;

  // Source select
  logic source_valid;
  symbol_t [Pols-1:0][SymbolsPerBeat-1:0] source_symbol;

  assign source_valid  = (hist_source == SourceMimo) ? mimo_mon_valid : cpr_mon_valid;
  assign source_symbol = (hist_source == SourceMimo) ? mimo_mon_symbol : cpr_mon_symbol;

  // Quantize component to bin
  function automatic logic [BinBits-1:0] component_bin(logic signed [EqWidth-1:0] value);
    return {!value[EqWidth-1], value[EqWidth-2-:BinBits-1]};
  endfunction

  // Sample one symbol per beat
  logic [IndexWidth-1:0] sample_index_q;
  logic sample_pending_q;
  bin_t [Pols-1:0] sample_bin_q;
  logic sample_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_index_q <= '0;
      sample_pending_q <= 1'b0;
      sample_bin_q <= '0;
    end else if (ctl_dp_reset) begin
      sample_index_q <= '0;
      sample_pending_q <= 1'b0;
      sample_bin_q <= '0;
    end else begin
      if (source_valid && hist_enable && !hist_freeze) begin
        sample_index_q   <= sample_index_q + 1'b1;
        sample_pending_q <= 1'b1;
        for (int pol = 0; pol < Pols; pol++) begin
          sample_bin_q[pol] <= {
            component_bin(source_symbol[pol][sample_index_q].re),
            component_bin(source_symbol[pol][sample_index_q].im)
          };
        end
      end else if (sample_take) begin
        sample_pending_q <= 1'b0;
      end
    end
  end

  // Read, then write back
  typedef enum logic [1:0] {
    SlotIdle   = 2'd0,
    SlotSample = 2'd1,
    SlotRead   = 2'd2,
    SlotClear  = 2'd3
  } slot_kind_t;

  logic phase_q;
  logic request_pending_q;
  logic request_clear_q;
  logic request_pol_q;
  bin_t request_bin_q;
  slot_kind_t slot_kind_q;
  bin_t [Pols-1:0] slot_bin_q;
  logic software_slot;
  logic active_clear;
  logic active_pol;
  bin_t active_bin;

  assign software_slot = request_pending_q || ctl_mon_hist_request.valid;
  assign active_clear = ctl_mon_hist_request.valid ? ctl_mon_hist_request.clear : request_clear_q;
  assign active_pol = ctl_mon_hist_request.valid ? ctl_mon_hist_request.pol : request_pol_q;
  assign active_bin = ctl_mon_hist_request.valid ? ctl_mon_hist_request.bin : request_bin_q;
  assign sample_take = !phase_q && !software_slot && sample_pending_q && !ctl_dp_reset;

  // Software access path stays out of the datapath soft reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
      request_pending_q <= 1'b0;
      request_clear_q <= 1'b0;
      request_pol_q <= 1'b0;
      request_bin_q <= '0;
      slot_kind_q <= SlotIdle;
      slot_bin_q <= '0;
    end else begin
      phase_q <= !phase_q;
      if (ctl_mon_hist_request.valid) begin
        request_clear_q <= ctl_mon_hist_request.clear;
        request_pol_q   <= ctl_mon_hist_request.pol;
        request_bin_q   <= ctl_mon_hist_request.bin;
      end
      if (!phase_q) begin
        request_pending_q <= 1'b0;
        if (software_slot) begin
          slot_kind_q <= active_clear ? SlotClear : SlotRead;
          for (int pol = 0; pol < Pols; pol++) begin
            slot_bin_q[pol] <= active_bin;
          end
        end else if (sample_take) begin
          slot_kind_q <= SlotSample;
          slot_bin_q  <= sample_bin_q;
        end else begin
          slot_kind_q <= SlotIdle;
        end
      end else if (ctl_mon_hist_request.valid) begin
        request_pending_q <= 1'b1;
      end
    end
  end

  // Read-modify-write per polarization
  logic slot_pol_q;
  logic [Pols-1:0][WordWidth-1:0] read_word;
  logic [Pols-1:0][WordWidth-1:0] write_word;
  logic [Pols-1:0] ram_enable;
  logic [Pols-1:0][WordAddressWidth-1:0] ram_address;
  logic [CountWidth-1:0] response_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_pol_q <= 1'b0;
    end else if (!phase_q && software_slot) begin
      slot_pol_q <= active_pol;
    end
  end

  for (genvar pol = 0; pol < Pols; pol++) begin : g_pol
    logic [LaneWidth-1:0] lane;
    logic [CountWidth-1:0] count;
    logic this_pol;

    assign lane = slot_bin_q[pol][LaneWidth-1:0];
    assign count = read_word[pol][lane*CountWidth+:CountWidth];
    assign this_pol = (slot_pol_q == pol[0]);

    // Update one count field
    always_comb begin
      write_word[pol] = read_word[pol];
      unique case (slot_kind_q)
        SlotSample: begin
          if (count != CountMax) begin
            write_word[pol][lane*CountWidth+:CountWidth] = count + 1'b1;
          end
        end
        SlotClear: begin
          if (this_pol) begin
            write_word[pol][lane*CountWidth+:CountWidth] = '0;
          end
        end
        default: ;
      endcase
    end

    assign ram_enable[pol] = phase_q ? (slot_kind_q == SlotSample || slot_kind_q == SlotClear)
        : (software_slot || sample_take);
    always_comb begin
      if (phase_q) begin
        ram_address[pol] = slot_bin_q[pol][2*BinBits-1:LaneWidth];
      end else if (software_slot) begin
        ram_address[pol] = active_bin[2*BinBits-1:LaneWidth];
      end else begin
        ram_address[pol] = sample_bin_q[pol][2*BinBits-1:LaneWidth];
      end
    end

    chd_ram_sp #(
        .Depth(Words),
        .Width(WordWidth)
    ) u_ram (
        .clk       (clk),
        .enable    (ram_enable[pol]),
        .write     (phase_q),
        .address   (ram_address[pol]),
        .write_data(write_word[pol]),
        .read_data (read_word[pol])
    );
  end

  assign response_count = read_word[slot_pol_q][slot_bin_q[0][LaneWidth-1:0]*CountWidth+:CountWidth];

  // Answer software in write-back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_ctl_hist_response <= '0;
    end else begin
      mon_ctl_hist_response.valid <= phase_q && (slot_kind_q == SlotRead || slot_kind_q == SlotClear);
      mon_ctl_hist_response.count <= response_count;
    end
  end

endmodule
