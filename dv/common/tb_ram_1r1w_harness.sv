// One-read one-write RAM harness

module tb_ram_1r1w_harness #(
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

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  gt_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // Reference contents
  logic [WIDTH-1:0] model        [DEPTH];
  bit               written      [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expect_valid;
  int               collisions;

  function automatic logic [WIDTH-1:0] random_word();
    logic [CHUNKS*32-1:0] wide;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      wide[chunk*32+:32] = $urandom;
    end
    return wide[WIDTH-1:0];
  endfunction

  // Check the word read on the last clock, or still held since
  task automatic check_read();
    if (expect_valid) begin
      checks++;
      if (rd_data !== expected) begin
        errors++;
        $error("ram_1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rd_data, expected);
      end
    end
  endtask

  // Drive one clock of both ports; a read sees the word before this clock's write
  task automatic access (input bit write, input int write_address, input bit read,
                         input int read_address);
    @(negedge clk);
    check_read();
    wr_en   = write;
    wr_addr = ADDR_W'(write_address);
    wr_data = random_word();
    rd_en   = read;
    rd_addr = ADDR_W'(read_address);
    if (read) begin
      expect_valid = written[read_address];
      expected = model[read_address];
      if (write && write_address == read_address && written[read_address]) begin
        collisions++;
      end
    end
    if (write) begin
      model[write_address]   = wr_data;
      written[write_address] = 1'b1;
    end
  endtask

  initial begin
    int write_address;
    int read_address;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    rd_en = 1'b0;
    rd_addr = '0;
    done = 1'b0;
    checks = 0;
    errors = 0;
    collisions = 0;
    expect_valid = 1'b0;
    repeat (3) @(posedge clk);

    // Fill every word while reading the word written the clock before
    for (int index = 0; index < DEPTH; index++) begin
      access (1'b1, index, index > 0, (index > 0) ? index - 1 : 0);
    end
    access (1'b0, 0, 1'b1, DEPTH - 1);

    // Random traffic with many reads of the word being written
    write_address = 0;
    for (int op = 0; op < RANDOM_OPS; op++) begin
      write_address = $urandom_range(DEPTH - 1);
      case ($urandom_range(
          3
      ))
        0: read_address = write_address;
        1: read_address = $urandom_range(DEPTH - 1);
        default: read_address = read_address;
      endcase
      access ($urandom_range(99) < 60, write_address, $urandom_range(99) < 70, read_address);
    end
    access (1'b0, 0, 1'b0, 0);
    access (1'b0, 0, 1'b0, 0);
    $display("tb_ram: 1R1W %0dx%0d done, checks=%0d errors=%0d read-during-write=%0d", DEPTH,
             WIDTH, checks, errors, collisions);
    if (collisions == 0) begin
      errors++;
      $error("ram_1r1w %0dx%0d: no read of the word being written was made", DEPTH, WIDTH);
    end
    done = 1'b1;
  end

endmodule
