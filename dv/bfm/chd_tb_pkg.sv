// Testbench types

package chd_tb_pkg;

  // Beat pacing of the ADC player
  typedef enum int {
    PaceEvery,
    PaceDuty,
    PaceGaps
  } pace_t;

endpackage
