// Admission account types

package gt_admission_pkg;
  import gt_pkg::*;

  localparam int ACCT_W = CELL_CNT_W + 2;

  typedef logic signed [ACCT_W-1:0] acct_value_t;

endpackage
