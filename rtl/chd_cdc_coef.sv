// Dispersion phase engine and coefficient banks

module chd_cdc_coef
  import chd_pkg::*;
  import chd_cdc_table_pkg::*;
#(
    parameter  int Points  = 64,
    localparam int Entries = Points / 2 + 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input cd_t         cd_ps_nm,
    input logic [15:0] wavelength_pm,
    input logic [17:0] sample_rate_mhz,

    output logic [Entries-1:0][15:0] coef_phase,
    output cd_t                      cd_active,
    output logic                     coef_busy
);

  localparam int PointsLog2 = $clog2(Points);
  localparam int EngineLanes = 32;
  localparam int Runs = (Entries + EngineLanes - 1) / EngineLanes;
  localparam int McandWidth = 32;
  localparam int MplierWidth = 40;
  localparam int ScaleShift = 16 + 2 * PointsLog2;
  localparam logic [20:0] WavelengthBase = 21'd1500000;

  typedef enum logic [2:0] {
    StateIdle = 3'd0,
    StateMulU = 3'd1,
    StateMulV = 3'd2,
    StateMulW = 3'd3,
    StateMulA = 3'd4,
    StateSeed = 3'd5,
    StateRun  = 3'd6,
    StateSwap = 3'd7
  } state_t;

  state_t state_q;
  logic start_q;
  logic [2:0] seed_step_q;
  logic [$clog2(Runs+1)-1:0] run_q;

  cd_t cd_used_q;
  logic [15:0] wavelength_used_q;
  logic [17:0] rate_used_q;
  cd_t cd_active_q;

  logic [31:0] u_high_q;
  logic [39:0] v_high_q;
  logic [35:0] scale_q;
  logic [31:0] step_q;

  // Share one serial multiplier
  logic [McandWidth-1:0] mcand;
  logic [MplierWidth-1:0] mplier;
  logic product_done;
  logic [15:0] cd_magnitude;

  // Slice the product per step
  /* verilator lint_off UNUSEDSIGNAL */
  logic [McandWidth+MplierWidth-1:0] product;
  logic [39:0] step_magnitude;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cd_magnitude = cd_used_q[CdWidth-1] ? 16'(-cd_used_q) : 16'(cd_used_q);

  always_comb begin
    mcand  = '0;
    mplier = '0;
    case (state_q)
      StateMulU: begin
        mcand  = McandWidth'(rate_used_q);
        mplier = MplierWidth'(WavelengthBase + 21'(wavelength_used_q));
      end
      StateMulV: begin
        mcand  = u_high_q;
        mplier = MplierWidth'(u_high_q);
      end
      StateMulW: begin
        mcand  = McandWidth'(CdcScaleConstant);
        mplier = v_high_q;
      end
      StateMulA: begin
        mcand  = McandWidth'(cd_magnitude);
        mplier = MplierWidth'(scale_q);
      end
      default: ;
    endcase
  end

  chd_cdc_serial_mult #(
      .McandWidth (McandWidth),
      .MplierWidth(MplierWidth)
  ) u_mult (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .start  (start_q),
      .mcand  (mcand),
      .mplier (mplier),
      .done   (product_done),
      .product(product)
  );

  assign step_magnitude = product[55:16];

  // Sequence scale and recurrences
  logic change;
  logic optics_change;

  assign optics_change = wavelength_pm != wavelength_used_q || sample_rate_mhz != rate_used_q;
  assign change = cd_ps_nm != cd_used_q || optics_change;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q           <= StateIdle;
      start_q           <= 1'b0;
      seed_step_q       <= '0;
      run_q             <= '0;
      cd_used_q         <= '0;
      wavelength_used_q <= '0;
      rate_used_q       <= '0;
      cd_active_q       <= '0;
      u_high_q          <= '0;
      v_high_q          <= '0;
      scale_q           <= '0;
      step_q            <= '0;
    end else if (clear) begin
      state_q           <= StateIdle;
      start_q           <= 1'b0;
      seed_step_q       <= '0;
      run_q             <= '0;
      cd_used_q         <= '0;
      wavelength_used_q <= '0;
      rate_used_q       <= '0;
      cd_active_q       <= '0;
      u_high_q          <= '0;
      v_high_q          <= '0;
      scale_q           <= '0;
      step_q            <= '0;
    end else begin
      start_q <= 1'b0;
      case (state_q)
        StateIdle: begin
          if (change) begin
            cd_used_q <= cd_ps_nm;
            start_q   <= 1'b1;
            if (optics_change) begin
              wavelength_used_q <= wavelength_pm;
              rate_used_q       <= sample_rate_mhz;
              state_q           <= StateMulU;
            end else begin
              state_q <= StateMulA;
            end
          end
        end
        StateMulU: begin
          if (product_done) begin
            u_high_q <= product[38:7];
            start_q  <= 1'b1;
            state_q  <= StateMulV;
          end
        end
        StateMulV: begin
          if (product_done) begin
            v_high_q <= product[63:24];
            start_q  <= 1'b1;
            state_q  <= StateMulW;
          end
        end
        StateMulW: begin
          if (product_done) begin
            scale_q <= product[ScaleShift+:36];
            start_q <= 1'b1;
            state_q <= StateMulA;
          end
        end
        StateMulA: begin
          if (product_done) begin
            step_q      <= cd_used_q[CdWidth-1] ? -step_magnitude[31:0] : step_magnitude[31:0];
            seed_step_q <= '0;
            state_q     <= StateSeed;
          end
        end
        StateSeed: begin
          seed_step_q <= seed_step_q + 1'b1;
          if (seed_step_q == 3'd5) begin
            run_q   <= '0;
            state_q <= StateRun;
          end
        end
        StateRun: begin
          run_q <= run_q + 1'b1;
          if (run_q == ($clog2(Runs + 1))'(Runs - 1)) begin
            state_q <= StateSwap;
          end
        end
        StateSwap: begin
          cd_active_q <= cd_used_q;
          state_q     <= StateIdle;
        end
        default: state_q <= StateIdle;
      endcase
    end
  end

  // Run second-difference recurrences
  logic [EngineLanes-1:0][31:0] phase_q;
  logic [EngineLanes-1:0][31:0] linear_q;
  logic [EngineLanes-1:0][31:0] delta_q;
  logic entering_seed;

  assign entering_seed = state_q == StateMulA && product_done;

  for (genvar lane = 0; lane < EngineLanes; lane++) begin : g_lane
    localparam int Step = lane == 0 ? 0 : $clog2(lane + 1) - 1;
    localparam int Source = lane == 0 ? 0 : lane - (1 << Step);

    always_ff @(posedge clk) begin
      if (lane == 0 && entering_seed) begin
        phase_q[lane]  <= '0;
        linear_q[lane] <= '0;
      end else if (lane != 0 && state_q == StateSeed && seed_step_q == 3'(Step)) begin
        phase_q[lane] <= phase_q[Source] + (linear_q[Source] << (Step + 1)) + (step_q << (2 * Step));
        linear_q[lane] <= linear_q[Source] + (step_q << Step);
      end else if (state_q == StateRun) begin
        phase_q[lane] <= phase_q[lane] + delta_q[lane];
      end

      if (state_q == StateSeed && seed_step_q == 3'd5) begin
        delta_q[lane] <= (linear_q[lane] << 6) + (step_q << 10);
      end else if (state_q == StateRun) begin
        delta_q[lane] <= delta_q[lane] + (step_q << 11);
      end
    end
  end

  // Write the idle bank
  logic [Entries-1:0][15:0] bank_q;
  logic [Entries-1:0][15:0] applied_q;

  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    localparam int Lane = entry % EngineLanes;
    localparam int Run = entry / EngineLanes;
    logic write;

    assign write = state_q == StateRun && run_q == ($clog2(Runs + 1))'(Run);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_q[entry] <= '0;
      end else if (clear) begin
        bank_q[entry] <= '0;
      end else if (write) begin
        bank_q[entry] <= phase_q[Lane][31:16];
      end
    end

    // Swap the written bank in
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        applied_q[entry] <= '0;
      end else if (clear) begin
        applied_q[entry] <= '0;
      end else if (state_q == StateSwap) begin
        applied_q[entry] <= bank_q[entry];
      end
    end
  end

  assign coef_phase = applied_q;
  assign cd_active  = cd_active_q;
  assign coef_busy  = state_q != StateIdle;

endmodule
