// Y tap re-seed

module chd_mimo_reseed
  import chd_pkg::*;
  import chd_mimo_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            clear,
    input  logic            start,
    input  tap_t [Taps-1:0] tap_xx,
    input  tap_t [Taps-1:0] tap_xy,
    output logic            busy,
    output logic            load,
    output tap_t [Taps-1:0] load_yx,
    output tap_t [Taps-1:0] load_yy
);

  localparam int IndexWidth = 4;
  localparam int ReducedWidth = TapWidth - 2;
  localparam int ReducedSquareWidth = 2 * ReducedWidth - 1;
  localparam int TapEnergyWidth = ReducedSquareWidth + 2;
  localparam int EnergyWidth = 30;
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
  logic [IndexWidth-1:0] index_q;
  logic [2:0] drain_q;
  logic [IndexWidth-1:0] count_q;
  logic [IndexWidth-1:0] centre;

  logic square_valid_q;
  logic [IndexWidth-1:0] square_index_q;
  logic [3:0][ReducedSquareWidth-1:0] square_q;
  logic tap_energy_valid_q;
  logic [IndexWidth-1:0] tap_energy_index_q;
  logic [TapEnergyWidth-1:0] tap_energy_q;
  logic weighted_valid_q;
  logic [TapEnergyWidth-1:0] tap_energy_s2;
  logic [EnergyWidth-1:0] weighted_term_q;
  logic [EnergyWidth-1:0] energy_q;
  logic [EnergyWidth-1:0] weighted_q;
  logic [EnergyWidth-1:0] threshold_q;
  logic [EnergyWidth-1:0] threshold;

  logic signed [ReducedWidth-1:0] reduced[4];

  function automatic logic signed [TapWidth-1:0] negate(logic signed [TapWidth-1:0] value);
    return (value == {1'b1, {(TapWidth - 1) {1'b0}}}) ? TapWidth'(TapMax) : -value;
  endfunction

  // Step the sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StateIdle;
      index_q <= '0;
      drain_q <= '0;
      count_q <= '0;
    end else if (clear) begin
      state_q <= StateIdle;
      index_q <= '0;
      drain_q <= '0;
      count_q <= '0;
    end else begin
      case (state_q)
        StateIdle: begin
          if (start) begin
            state_q <= StateEnergy;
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
          if ({weighted_q, 1'b0} >= {1'b0, threshold}) begin
            count_q <= count_q + 1'b1;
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
  assign load = state_q == StateLoad;

  // Square one index's X taps
  always_comb begin
    tap_t energy_xx;
    tap_t energy_xy;
    energy_xx = '0;
    energy_xy = '0;
    for (int index = 0; index < Taps; index++) begin
      if (index_q == IndexWidth'(index)) begin
        energy_xx = tap_xx[index];
        energy_xy = tap_xy[index];
      end
    end
    reduced[0] = ReducedWidth'(energy_xx.re >>> 2);
    reduced[1] = ReducedWidth'(energy_xx.im >>> 2);
    reduced[2] = ReducedWidth'(energy_xy.re >>> 2);
    reduced[3] = ReducedWidth'(energy_xy.im >>> 2);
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

  always_ff @(posedge clk) begin
    for (int part = 0; part < 4; part++) begin
      square_q[part] <= ReducedSquareWidth'(reduced[part]) * ReducedSquareWidth'(reduced[part]);
    end
    square_index_q <= index_q;
    tap_energy_q <= TapEnergyWidth'(square_q[0]) + TapEnergyWidth'(square_q[1])
        + TapEnergyWidth'(square_q[2]) + TapEnergyWidth'(square_q[3]);
    tap_energy_index_q <= square_index_q;
    weighted_term_q <= EnergyWidth'(tap_energy_q) * EnergyWidth'(tap_energy_index_q);
    tap_energy_s2 <= tap_energy_q;
  end

  // Accumulate E and W
  assign threshold = (index_q == IndexWidth'(1)) ? energy_q : threshold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_q <= '0;
      weighted_q <= '0;
      threshold_q <= '0;
    end else if (clear || (state_q == StateIdle)) begin
      energy_q <= '0;
      weighted_q <= '0;
      threshold_q <= '0;
    end else if (weighted_valid_q) begin
      energy_q   <= energy_q + EnergyWidth'(tap_energy_s2);
      weighted_q <= weighted_q + weighted_term_q;
    end else if (state_q == StateRound) begin
      threshold_q <= threshold + {energy_q[EnergyWidth-2:0], 1'b0};
    end
  end

  // Reflect X taps about centre
  assign centre = (energy_q == '0) ? IndexWidth'(CentreTap) : count_q;

  always_ff @(posedge clk) begin
    if (state_q == StateReflect) begin
      for (int index = 0; index < Taps; index++) begin
        load_yy[index] <= '0;
        load_yx[index] <= '0;
        for (int source = 0; source < Taps; source++) begin
          if (2 * int'(centre) - index == source) begin
            load_yy[index].re <= tap_xx[source].re;
            load_yy[index].im <= negate(tap_xx[source].im);
            load_yx[index].re <= negate(tap_xy[source].re);
            load_yx[index].im <= tap_xy[source].im;
          end
        end
      end
    end
  end

endmodule
