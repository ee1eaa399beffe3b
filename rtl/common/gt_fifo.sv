// Synchronous FIFO

module gt_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    output logic               push_ready,
    input  logic [  WIDTH-1:0] push_data,
    output logic               pop_valid,
    input  logic               pop_ready,
    output logic [  WIDTH-1:0] pop_data,
    output logic [COUNT_W-1:0] count
);

  localparam longint FLOP_MAX_BITS = 4096;
  localparam bit USE_RAM = (longint'(DEPTH) * longint'(WIDTH)) > FLOP_MAX_BITS;
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic push_fire;
  logic pop_fire;

  // Accept nothing in reset
  assign push_ready = rst_n && (count != FULL_COUNT);
  assign push_fire  = push_valid && push_ready;
  assign pop_fire   = pop_valid && pop_ready;

  // Count every entry held
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else if (push_fire != pop_fire) begin
      count <= push_fire ? count + 1'b1 : count - 1'b1;
    end
  end

  if (!USE_RAM) begin : g_flop
    logic [WIDTH-1:0] memory   [DEPTH];
    logic [PTR_W-1:0] write_ptr;
    logic [PTR_W-1:0] read_ptr;

    // Advance pointers
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_ptr <= '0;
        read_ptr  <= '0;
      end else begin
        if (push_fire) begin
          write_ptr <= (write_ptr == LAST_PTR) ? '0 : write_ptr + 1'b1;
        end
        if (pop_fire) begin
          read_ptr <= (read_ptr == LAST_PTR) ? '0 : read_ptr + 1'b1;
        end
      end
    end

    // Store entries
    always_ff @(posedge clk) begin
      if (push_fire) begin
        memory[write_ptr] <= push_data;
      end
    end

    assign pop_valid = rst_n && (count != '0);
    assign pop_data  = memory[read_ptr];
  end else begin : g_ram
    localparam int STAGE_DEPTH = 3;
    localparam logic [1:0] STAGE_FULL = 2'(STAGE_DEPTH);

    logic [  PTR_W-1:0] write_ptr;
    logic [  PTR_W-1:0] read_ptr;
    logic [COUNT_W-1:0] ram_count;
    logic               read_pending;
    logic [        1:0] stage_count;
    logic [  WIDTH-1:0] stage_data      [STAGE_DEPTH];
    logic [  WIDTH-1:0] ram_rd_data;
    logic               bypass;
    logic               ram_write;
    logic               ram_read;
    logic               ram_read_enable;
    logic [        1:0] stage_used;
    logic [        1:0] stage_kept;
    logic [        1:0] bypass_slot;

    // Send a push straight to the output stage while the RAM holds nothing older
    // Stage room is judged without this clock's pop, so pop_ready never reaches the RAM enable.
    assign stage_used = stage_count + {1'b0, read_pending};
    assign bypass = push_fire && (ram_count == '0) && (stage_used < STAGE_FULL);
    assign ram_write = push_fire && !bypass;

    // Read ahead while the stage has room for the word in flight
    assign ram_read = (ram_count != '0) && (stage_used < STAGE_FULL);

    // Keep the RAM idle in reset, whatever the state before the first reset edge
    assign ram_read_enable = rst_n && ram_read;
    assign stage_kept = stage_count - {1'b0, pop_fire};
    assign bypass_slot = stage_kept + {1'b0, read_pending};

    gt_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk(clk),
        .wr_en(ram_write),
        .wr_addr(write_ptr),
        .wr_data(push_data),
        .rd_en(ram_read_enable),
        .rd_addr(read_ptr),
        .rd_data(ram_rd_data)
    );

    // Advance RAM pointers and counts
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_ptr    <= '0;
        read_ptr     <= '0;
        ram_count    <= '0;
        read_pending <= 1'b0;
        stage_count  <= '0;
      end else begin
        if (ram_write) begin
          write_ptr <= (write_ptr == LAST_PTR) ? '0 : write_ptr + 1'b1;
        end
        if (ram_read) begin
          read_ptr <= (read_ptr == LAST_PTR) ? '0 : read_ptr + 1'b1;
        end
        if (ram_write != ram_read) begin
          ram_count <= ram_write ? ram_count + 1'b1 : ram_count - 1'b1;
        end
        read_pending <= ram_read;
        stage_count  <= bypass_slot + {1'b0, bypass};
      end
    end

    // Shift the output stage on a pop, then fill behind the kept entries, oldest first
    always_ff @(posedge clk) begin
      if (pop_fire) begin
        stage_data[0] <= stage_data[1];
        stage_data[1] <= stage_data[2];
      end
      if (read_pending) begin
        stage_data[stage_kept] <= ram_rd_data;
      end
      if (bypass) begin
        stage_data[bypass_slot] <= push_data;
      end
    end

    assign pop_valid = rst_n && (stage_count != '0);
    assign pop_data  = stage_data[0];
  end

endmodule
