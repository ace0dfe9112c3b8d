// Testbench types

package chd_tb_pkg;

  // ADC player pacing
  typedef enum int {
    PaceEvery,
    PaceDuty,
    PaceGaps
  } pace_t;

  // AXI4-Lite split transfer, cycles -1 until seen
  typedef struct {
    logic [15:0] address;
    logic [31:0] data;
    logic [1:0] resp;
    longint handshake;
    longint valid;
    longint taken;
  } transfer_t;

endpackage
