// Egress scheduler types

package gt_egress_pkg;

  // Clocks the limit is given to settle after the time left jumps
  localparam int SETTLE_CLOCKS = 8;
  localparam int SETTLE_W = $clog2(SETTLE_CLOCKS + 1);

  // Commit buffer and log depths
  localparam int COMMIT_DEPTH = 4;
  localparam int LOG_DEPTH = 64;
  localparam int COMMIT_CNT_W = $clog2(COMMIT_DEPTH + 1);
  localparam int LOG_CNT_W = $clog2(LOG_DEPTH + 1);

  typedef enum logic [2:0] {
    ST_STOP   = 3'd0,
    ST_RUN    = 3'd1,
    ST_FLUSH  = 3'd2,
    ST_WAIT   = 3'd3,
    ST_RESUME = 3'd4
  } state_e;

  typedef enum logic [1:0] {
    BE_NONE      = 2'd0,
    BE_SEND_TURN = 2'd1,
    BE_SEND_NEW  = 2'd2,
    BE_NEW_EMPTY = 2'd3
  } be_action_e;

endpackage
