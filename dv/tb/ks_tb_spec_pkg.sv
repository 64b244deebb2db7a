// Register map figures for testbenches

package ks_tb_spec_pkg;

  // Release read from VERSION
  localparam logic [31:0] SpecVersion = 32'h0001_0003;

endpackage
