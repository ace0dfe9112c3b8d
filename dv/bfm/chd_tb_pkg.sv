// Testbench types

package chd_tb_pkg;

  // ADC player pacing
  typedef enum int {
    PaceEvery,
    PaceDuty,
    PaceGaps
  } pace_t;

endpackage
