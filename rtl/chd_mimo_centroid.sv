// Tap centroid reader

module chd_mimo_centroid
  import chd_pkg::*;
  import chd_mimo_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   clear,
    input  logic                                   reseed_request,
    input  logic                                   recentre_request,
    input  tap_t   [Filters-1:0][        Taps-1:0] tap,
    output logic                                   reseed_load,
    output logic                                   recentre_move,
    output tap_t   [   Taps-1:0]                   load_yx,
    output tap_t   [   Taps-1:0]                   load_yy,
    output logic   [   Pols-1:0][ShiftChoices-1:0] move_select,
    output shift_t [   Pols-1:0]                   shift
);

  localparam int IndexWidth = 4;
  localparam int Parts = 2 * Filters;
  localparam int ReducedWidth = TapWidth - 2;
  localparam int ReducedSquareWidth = 2 * ReducedWidth - 1;
  localparam int TapEnergyWidth = ReducedSquareWidth + 2;
  localparam int EnergyWidth = 30;
  localparam int OffsetWidth = EnergyWidth + 2;
  localparam int TapMax = (1 << (TapWidth - 1)) - 1;
  localparam int RoundSteps = Taps - 1;

  typedef enum logic [2:0] {
    StateIdle = 3'd0,
    StateEnergy = 3'd1,
    StateDrain = 3'd2,
    StateRound = 3'd3,
    StateReflect = 3'd4,
    StateLoad = 3'd5
  } state_t;

  state_t state_q;
  logic busy;
  logic recentre_q;
  logic pending_q;
  logic start_recentre;
  logic start_reseed;
  logic [IndexWidth-1:0] index_q;
  logic [2:0] drain_q;
  logic [Pols-1:0][IndexWidth-1:0] count_q;
  logic [IndexWidth-1:0] centre;

  logic square_valid_q;
  logic [IndexWidth-1:0] square_index_q;
  logic [Parts-1:0][ReducedSquareWidth-1:0] square_q;
  logic tap_energy_valid_q;
  logic [IndexWidth-1:0] tap_energy_index_q;
  logic [Pols-1:0][TapEnergyWidth-1:0] tap_energy_q;
  logic weighted_valid_q;
  logic [Pols-1:0][TapEnergyWidth-1:0] tap_energy_s2;
  logic [Pols-1:0][EnergyWidth-1:0] weighted_term_q;
  logic [Pols-1:0][EnergyWidth-1:0] energy_q;
  logic [Pols-1:0][EnergyWidth-1:0] weighted_q;
  logic [Pols-1:0][EnergyWidth-1:0] threshold_q;
  logic [Pols-1:0][EnergyWidth-1:0] threshold;
  logic [Pols-1:0][EnergyWidth-1:0] distance_q;
  logic [Pols-1:0] late_q;
  logic [Pols-1:0] passed;

  logic signed [ReducedWidth-1:0] reduced[Parts];

  function automatic logic signed [TapWidth-1:0] negate(logic signed [TapWidth-1:0] value);
    return (value == {1'b1, {(TapWidth - 1) {1'b0}}}) ? TapWidth'(TapMax) : -value;
  endfunction

  // Pick the sequence to start
  assign start_recentre = (state_q == StateIdle) && (recentre_request || pending_q);
  assign start_reseed   = (state_q == StateIdle) && reseed_request && !start_recentre;

  // A re-centre that arrives during a re-seed runs right after it. One that arrives during
  // another re-centre is dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (clear || start_recentre) begin
      pending_q <= 1'b0;
    end else if (recentre_request && busy && !recentre_q) begin
      pending_q <= 1'b1;
    end
  end

  // Step the sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StateIdle;
      recentre_q <= 1'b0;
      index_q <= '0;
      drain_q <= '0;
      count_q <= '0;
    end else if (clear) begin
      state_q <= StateIdle;
      recentre_q <= 1'b0;
      index_q <= '0;
      drain_q <= '0;
      count_q <= '0;
    end else begin
      case (state_q)
        StateIdle: begin
          if (start_recentre || start_reseed) begin
            state_q <= StateEnergy;
            recentre_q <= start_recentre;
            index_q <= '0;
          end
        end
        StateEnergy: begin
          if (index_q == IndexWidth'(Taps - 1)) begin
            state_q <= StateDrain;
            drain_q <= '0;
          end else begin
            index_q <= index_q + 1'b1;
          end
        end
        StateDrain: begin
          drain_q <= drain_q + 1'b1;
          if (drain_q == 3'd3) begin
            state_q <= StateRound;
            index_q <= IndexWidth'(1);
            count_q <= '0;
          end
        end
        StateRound: begin
          for (int pol = 0; pol < Pols; pol++) begin
            if (passed[pol]) begin
              count_q[pol] <= count_q[pol] + 1'b1;
            end
          end
          if (index_q == IndexWidth'(RoundSteps)) begin
            state_q <= StateReflect;
          end else begin
            index_q <= index_q + 1'b1;
          end
        end
        StateReflect: begin
          state_q <= StateLoad;
        end
        default: begin
          state_q <= StateIdle;
        end
      endcase
    end
  end

  assign busy = state_q != StateIdle;
  assign reseed_load = (state_q == StateLoad) && !recentre_q;
  assign recentre_move = (state_q == StateLoad) && recentre_q;

  // Square one index of every filter
  always_comb begin
    tap_t [Filters-1:0] selected;
    selected = '0;
    for (int index = 0; index < Taps; index++) begin
      if (index_q == IndexWidth'(index)) begin
        for (int filter = 0; filter < Filters; filter++) begin
          selected[filter] = tap[filter][index];
        end
      end
    end
    for (int filter = 0; filter < Filters; filter++) begin
      reduced[2*filter]   = ReducedWidth'(selected[filter].re >>> 2);
      reduced[2*filter+1] = ReducedWidth'(selected[filter].im >>> 2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid_q <= 1'b0;
      tap_energy_valid_q <= 1'b0;
      weighted_valid_q <= 1'b0;
    end else begin
      square_valid_q <= (state_q == StateEnergy) && !clear;
      tap_energy_valid_q <= square_valid_q && !clear;
      weighted_valid_q <= tap_energy_valid_q && !clear;
    end
  end

  // Sum each output's two filters
  always_ff @(posedge clk) begin
    for (int part = 0; part < Parts; part++) begin
      square_q[part] <= ReducedSquareWidth'(reduced[part]) * ReducedSquareWidth'(reduced[part]);
    end
    square_index_q <= index_q;
    for (int pol = 0; pol < Pols; pol++) begin
      tap_energy_q[pol] <= TapEnergyWidth'(square_q[4*pol]) + TapEnergyWidth'(square_q[4*pol+1])
          + TapEnergyWidth'(square_q[4*pol+2]) + TapEnergyWidth'(square_q[4*pol+3]);
      weighted_term_q[pol] <= EnergyWidth'(tap_energy_q[pol]) * EnergyWidth'(tap_energy_index_q);
      tap_energy_s2[pol] <= tap_energy_q[pol];
    end
    tap_energy_index_q <= square_index_q;
  end

  // Accumulate E and W
  for (genvar pol = 0; pol < Pols; pol++) begin : g_sum
    logic signed [OffsetWidth-1:0] distance;
    logic [EnergyWidth:0] measure;

    assign threshold[pol] = (index_q == IndexWidth'(1)) ? energy_q[pol] : threshold_q[pol];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        energy_q[pol] <= '0;
        weighted_q[pol] <= '0;
        threshold_q[pol] <= '0;
      end else if (clear || (state_q == StateIdle)) begin
        energy_q[pol] <= '0;
        weighted_q[pol] <= '0;
        threshold_q[pol] <= '0;
      end else if (weighted_valid_q) begin
        energy_q[pol]   <= energy_q[pol] + EnergyWidth'(tap_energy_s2[pol]);
        weighted_q[pol] <= weighted_q[pol] + weighted_term_q[pol];
      end else if (state_q == StateRound) begin
        threshold_q[pol] <= threshold[pol] + {energy_q[pol][EnergyWidth-2:0], 1'b0};
      end
    end

    // Keep 7E - W as sign and magnitude
    assign distance = (OffsetWidth'(energy_q[pol]) <<< 3) - OffsetWidth'(energy_q[pol])
        - OffsetWidth'(weighted_q[pol]);

    always_ff @(posedge clk) begin
      if ((state_q == StateDrain) && (drain_q == 3'd3)) begin
        late_q[pol] <= distance < 0;
        distance_q[pol] <= EnergyWidth'((distance < 0) ? -distance : distance);
      end
    end

    // Compare 2W for the re-seed, |7E - W| for the first three steps of a re-centre
    assign measure = recentre_q ? {1'b0, distance_q[pol]} : {weighted_q[pol], 1'b0};
    assign passed[pol] = (measure >= {1'b0, threshold[pol]})
        && (!recentre_q || (index_q <= IndexWidth'(ShiftLimit)));
  end

  // Reflect X taps about centre
  assign centre = (energy_q[PolX] == '0) ? IndexWidth'(CentreTap) : count_q[PolX];

  always_ff @(posedge clk) begin
    if ((state_q == StateReflect) && !recentre_q) begin
      for (int index = 0; index < Taps; index++) begin
        load_yy[index] <= '0;
        load_yx[index] <= '0;
        for (int source = 0; source < Taps; source++) begin
          if (2 * int'(centre) - index == source) begin
            load_yy[index].re <= tap[FilterXx][source].re;
            load_yy[index].im <= negate(tap[FilterXx][source].im);
            load_yx[index].re <= negate(tap[FilterXy][source].re);
            load_yx[index].im <= tap[FilterXy][source].im;
          end
        end
      end
    end
  end

  // Settle each output's shift before the move
  always_ff @(posedge clk) begin
    if ((state_q == StateReflect) && recentre_q) begin
      for (int pol = 0; pol < Pols; pol++) begin
        shift_t value;
        if (energy_q[pol] == '0) begin
          value = '0;
        end else if (late_q[pol]) begin
          value = -shift_t'(count_q[pol]);
        end else begin
          value = shift_t'(count_q[pol]);
        end
        shift[pol] <= value;
        move_select[pol] <= '0;
        move_select[pol][int'(value)+ShiftLimit] <= 1'b1;
      end
    end
  end

endmodule
