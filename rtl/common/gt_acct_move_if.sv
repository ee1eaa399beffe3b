// Account moves asked by the queue manager

// A demotion asks to move a detached list's cells from a port's reserve to the shared pool.
// grant or deny answers on the next clock. A list sent to reclaim moves without asking.
interface gt_acct_move_if (
    input logic clk,
    input logic rst_n
);
  import gt_pkg::*;

  logic                  req;
  logic                  to_reclaim;
  logic [PORT_W-1:0]     port;
  logic [BE_CLASS_W-1:0] cls;
  logic                  from_shared;
  logic [CELL_CNT_W-1:0] cells;
  logic                  grant;
  logic                  deny;

  modport queue(output req, output to_reclaim, output port, output cls, output from_shared, output cells,
                input grant, input deny);
  modport admission(input req, input to_reclaim, input port, input cls, input from_shared, input cells,
                    output grant, output deny);
  modport mon(input req, input to_reclaim, input port, input cls, input from_shared, input cells,
              input grant, input deny);
endinterface
