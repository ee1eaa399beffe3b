// One-port RAM harness

module tb_ram_sp_harness #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int RANDOM_OPS = 20000
) (
    input  logic clk,
    output logic done,
    output int   checks,
    output int   errors
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int CHUNKS = (WIDTH + 31) / 32;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  gt_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // Reference contents
  logic [WIDTH-1:0] model        [DEPTH];
  bit               written      [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expect_valid;

  function automatic logic [WIDTH-1:0] random_word();
    logic [CHUNKS*32-1:0] wide;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      wide[chunk*32+:32] = $urandom;
    end
    return wide[WIDTH-1:0];
  endfunction

  // Check the word read on the last clock, or still held after idle clocks
  task automatic check_read();
    if (expect_valid) begin
      checks++;
      if (rdata !== expected) begin
        errors++;
        $error("ram_sp %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end
  endtask

  // Drive one access, or none, and update the reference
  task automatic access (input bit enable, input bit write, input int address);
    @(negedge clk);
    check_read();
    en = enable;
    we = write;
    addr = ADDR_W'(address);
    wdata = random_word();
    if (enable && write) begin
      model[address] = wdata;
      written[address] = 1'b1;
      expect_valid = 1'b0;
    end else if (enable) begin
      expect_valid = written[address];
      expected = model[address];
    end
  endtask

  initial begin
    int address;
    int choice;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    done = 1'b0;
    checks = 0;
    errors = 0;
    expect_valid = 1'b0;
    repeat (3) @(posedge clk);

    // Fill every word, then read every word
    for (int index = 0; index < DEPTH; index++) begin
      access (1'b1, 1'b1, index);
    end
    for (int index = 0; index < DEPTH; index++) begin
      access (1'b1, 1'b0, index);
    end

    // Mix reads, writes and idle clocks, often on the last address
    address = 0;
    for (int op = 0; op < RANDOM_OPS; op++) begin
      if ($urandom_range(99) >= 40) begin
        address = $urandom_range(DEPTH - 1);
      end
      choice = $urandom_range(99);
      access (choice >= 15, choice >= 60, address);
    end
    access (1'b0, 1'b0, 0);
    access (1'b0, 1'b0, 0);
    $display("tb_ram: one-port %0dx%0d done, checks=%0d errors=%0d", DEPTH, WIDTH, checks, errors);
    done = 1'b1;
  end

endmodule
