// Adaptation proof environment types

package ks_adapt_env_pkg;

  // Soft decoder as the adaptation taps see it
  typedef enum logic [1:0] {
    DecIdle = 2'd0,
    DecLoad = 2'd1,
    DecWait = 2'd2,
    DecPay  = 2'd3
  } dec_state_e;

endpackage
