// Read-modify-write pipeline harness for one size

module tb_rmw_pipe_harness #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 32,
    parameter int STEAL_AFTER = 7,
    parameter int CLOCKS = 20000
) (
    input  logic clk,
    output logic done,
    output int   checks,
    output int   errors
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int CHUNKS = (WIDTH + 31) / 32;
  localparam int LATENCY = 2;

  logic              rst_n;
  logic              req_valid;
  logic              req_ready;
  logic [ADDR_W-1:0] req_addr;
  logic              rsp_valid;
  logic [ADDR_W-1:0] rsp_addr;
  logic [ WIDTH-1:0] rsp_data;
  logic              wr_valid;
  logic [ WIDTH-1:0] wr_data;
  logic              cfg_req;
  logic              cfg_we;
  logic [ADDR_W-1:0] cfg_addr;
  logic [ WIDTH-1:0] cfg_wdata;
  logic              cfg_ack;
  logic [ WIDTH-1:0] cfg_rdata;

  gt_rmw_pipe #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .STEAL_AFTER(STEAL_AFTER)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_addr (req_addr),
      .rsp_valid(rsp_valid),
      .rsp_addr (rsp_addr),
      .rsp_data (rsp_data),
      .wr_valid (wr_valid),
      .wr_data  (wr_data),
      .cfg_req  (cfg_req),
      .cfg_we   (cfg_we),
      .cfg_addr (cfg_addr),
      .cfg_wdata(cfg_wdata),
      .cfg_ack  (cfg_ack),
      .cfg_rdata(cfg_rdata)
  );

  // Operations in the order they take a slot
  typedef struct {
    bit               table_access;
    bit               write;
    int               address;
    logic [WIDTH-1:0] data;
    longint           clock;
  } op_t;

  op_t                order       [    $];
  logic   [WIDTH-1:0] model       [DEPTH];
  bit                 known       [DEPTH];
  longint             clock;
  int                 last_address[    3];

  // Table access requester state
  bit                 cfg_issued;
  bit                 cfg_release;
  int                 cfg_waited;
  int                 max_waited;
  int                 steals;
  int                 forwards;
  int                 recent_write[    2];

  function automatic logic [WIDTH-1:0] random_word();
    logic [CHUNKS*32-1:0] wide;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      wide[chunk*32+:32] = $urandom;
    end
    return wide[WIDTH-1:0];
  endfunction

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("rmw %0dx%0d clock %0d: %s", DEPTH, WIDTH, clock, what);
    end
  endtask

  // Pick an address, often one of the last three requested
  function automatic int pick_address();
    int choice;
    choice = $urandom_range(9);
    if (choice < 3) begin
      return last_address[choice];
    end
    return $urandom_range(DEPTH - 1);
  endfunction

  // Retire the operation now at the read stage and give the update
  task automatic retire();
    op_t op;
    wr_valid = 1'b0;
    wr_data  = random_word();
    check(!(rsp_valid && cfg_ack), "read data and table acknowledge on one clock");
    if (!rsp_valid && !cfg_ack) begin
      return;
    end
    if (order.size() == 0) begin
      check(1'b0, "output with no operation in flight");
      return;
    end
    op = order.pop_front();
    if (op.address == recent_write[0] || op.address == recent_write[1]) begin
      forwards++;
    end
    recent_write[1] = recent_write[0];
    recent_write[0] = -1;
    check(clock - op.clock == longint'(LATENCY), $sformatf("latency %0d", clock - op.clock));
    if (rsp_valid) begin
      check(!op.table_access, "read data for a table access");
      check(32'(rsp_addr) == op.address, $sformatf(
            "rsp_addr %0d, expected %0d", rsp_addr, op.address));
      if (known[op.address]) begin
        check(rsp_data === model[op.address], $sformatf(
              "address %0d read %h, expected %h", op.address, rsp_data, model[op.address]));
      end

      // Update most reads, from the value read
      if ($urandom_range(99) < 75) begin
        wr_valid = 1'b1;
        wr_data  = rsp_data + WIDTH'($urandom_range(1000) + 1);
        if (!known[op.address]) begin
          wr_data = random_word();
        end
        model[op.address] = wr_data;
        known[op.address] = 1'b1;
        recent_write[0]   = op.address;
      end
    end else begin
      check(op.table_access, "table acknowledge for a request");
      if (op.write) begin
        model[op.address] = op.data;
        known[op.address] = 1'b1;
        recent_write[0]   = op.address;
      end else if (known[op.address]) begin
        check(cfg_rdata === model[op.address], $sformatf(
              "table read of %0d gave %h, expected %h", op.address, cfg_rdata, model[op.address]));
      end
      cfg_release = 1'b1;
    end
  endtask

  // Drive one clock of traffic at the falling edge
  task automatic step(input int request_percent, input int cfg_percent,
                      input int cfg_write_percent);
    @(negedge clk);
    clock++;
    drive(request_percent, cfg_percent, cfg_write_percent);
  endtask

  task automatic drive(input int request_percent, input int cfg_percent,
                       input int cfg_write_percent);
    op_t op;
    retire();

    // Drop a finished table access one clock after its acknowledge, or start one
    if (cfg_req && cfg_release && !cfg_ack) begin
      cfg_req = 1'b0;
      cfg_release = 1'b0;
    end
    if (!cfg_req && $urandom_range(99) < cfg_percent) begin
      cfg_req = 1'b1;
      cfg_we = ($urandom_range(99) < cfg_write_percent);
      cfg_addr = ADDR_W'(pick_address());
      cfg_wdata = random_word();
      cfg_issued = 1'b0;
      cfg_waited = 0;
    end

    req_valid = ($urandom_range(99) < request_percent);
    req_addr  = ADDR_W'(pick_address());
    #1;
    check(req_ready == !(cfg_req && !cfg_issued && cfg_waited == STEAL_AFTER),
          "req_ready differs from the steal rule");

    // Work out which operation takes the slot
    if (rst_n && cfg_req && !cfg_issued && (!req_valid || !req_ready)) begin
      op.table_access = 1'b1;
      op.write = cfg_we;
      op.address = int'(cfg_addr);
      op.data = cfg_wdata;
      op.clock = clock;
      order.push_back(op);
      cfg_issued = 1'b1;
      if (req_valid) begin
        steals++;
      end
    end else if (rst_n && req_valid && req_ready) begin
      op.table_access = 1'b0;
      op.write = 1'b0;
      op.address = int'(req_addr);
      op.data = '0;
      op.clock = clock;
      order.push_back(op);
      last_address[2] = last_address[1];
      last_address[1] = last_address[0];
      last_address[0] = int'(req_addr);
    end
    if (rst_n && cfg_req && !cfg_issued) begin
      cfg_waited++;
      if (cfg_waited > max_waited) begin
        max_waited = cfg_waited;
      end
      check(cfg_waited <= STEAL_AFTER, $sformatf("table access waited %0d clocks", cfg_waited));
    end
  endtask

  // Reset in the middle of traffic; operations in flight are lost, held requests stay
  task automatic reset_now();
    @(negedge clk);
    clock++;
    rst_n = 1'b0;
    wr_valid = 1'b1;
    req_valid = 1'b1;
    #1;
    check(!req_ready && !rsp_valid && !cfg_ack, "ports open in reset");
    repeat (3) begin
      @(negedge clk);
      clock++;
      check(!req_ready && !rsp_valid && !cfg_ack, "ports open in reset");
    end
    order.delete();
    if (cfg_req) begin
      cfg_issued  = 1'b0;
      cfg_release = 1'b0;
      cfg_waited  = 0;
    end
    wr_valid = 1'b0;
    rst_n = 1'b1;
    #1;
    drive(100, 0, 0);
  endtask

  initial begin
    done = 1'b0;
    checks = 0;
    errors = 0;
    clock = 0;
    steals = 0;
    forwards = 0;
    recent_write[0] = -1;
    recent_write[1] = -1;
    max_waited = 0;
    cfg_issued = 1'b0;
    cfg_release = 1'b0;
    cfg_waited = 0;
    rst_n = 1'b0;
    req_valid = 1'b0;
    req_addr = '0;
    wr_valid = 1'b0;
    wr_data = '0;
    cfg_req = 1'b0;
    cfg_we = 1'b0;
    cfg_addr = '0;
    cfg_wdata = '0;
    for (int index = 0; index < 3; index++) begin
      last_address[index] = 0;
    end
    for (int index = 0; index < DEPTH; index++) begin
      known[index] = 1'b0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Random traffic of every mix, with resets in the middle
    step(100, 0, 0);
    for (int phase = 0; phase < 8; phase++) begin
      case (phase % 4)
        0: repeat (CLOCKS / 8) step(60, 10, 50);
        1: repeat (CLOCKS / 8) step(100, 20, 50);
        2: repeat (CLOCKS / 8) step(95, 50, 30);
        default: repeat (CLOCKS / 8) step(30, 80, 50);
      endcase
      if (phase == 3 || phase == 6) begin
        reset_now();
      end
    end
    repeat (LATENCY + 2) step(0, 0, 0);
    check(order.size() == 0, "operations left in flight");

    $display(
        "tb_rmw_pipe: %0dx%0d done, checks=%0d errors=%0d steals=%0d longest wait=%0d forwarded=%0d",
        DEPTH, WIDTH, checks, errors, steals, max_waited, forwards);
    if (steals == 0 || forwards == 0) begin
      errors++;
      $error("rmw %0dx%0d: no stolen slot or no forwarding case", DEPTH, WIDTH);
    end
    done = 1'b1;
  end

endmodule
