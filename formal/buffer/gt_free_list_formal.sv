// Free list proof harness

module gt_free_list_formal
  import gt_pkg::*;
#(
    parameter int NUM_SRC   = 3,
    parameter int OUT_DEPTH = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [NUM_SRC-1:0]            push_valid,
    input logic [NUM_SRC-1:0][ROW_W-1:0] push_row,
    input logic                          pop_ready
);

  localparam int COUNT_W = ROW_W + 1;

  logic [NUM_SRC-1:0] push_ready;
  logic               pop_valid;
  logic [  ROW_W-1:0] pop_row;
  logic               ram_write;
  logic [COUNT_W-1:0] free_count;
  logic               ecc_corrected;
  logic               ecc_fatal;

  gt_free_list #(
      .NUM_SRC  (NUM_SRC),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (push_valid),
      .push_row     (push_row),
      .push_ready   (push_ready),
      .pop_valid    (pop_valid),
      .pop_row      (pop_row),
      .pop_ready    (pop_ready),
      .ram_write    (ram_write),
      .inject_flip  (2'b00),
      .free_count   (free_count),
      .ecc_corrected(ecc_corrected),
      .ecc_fatal    (ecc_fatal)
  );

`ifdef FORMAL
  logic                  started = 1'b0;
  logic [GROUP_ROWS-1:0] outside;
  logic [GROUP_ROWS-1:0] freed;
  logic [   COUNT_W-1:0] outside_count;
  logic                  pop_fire;

  assign pop_fire = pop_valid && pop_ready;

  // Start in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Free only rows that were handed out, each by one source
  always_comb begin
    freed = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      if (push_valid[s]) begin
        assume (outside[push_row[s]]);
      end
      if (push_valid[s] && push_ready[s]) begin
        freed[push_row[s]] = 1'b1;
      end
      for (int k = 0; k < s; k++) begin
        if (push_valid[s] && push_valid[k]) begin
          assume (push_row[s] != push_row[k]);
        end
      end
    end
  end

  // Keep the rows handed out and not yet freed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outside <= '0;
    end else begin
      outside <= (outside & ~freed) | ((pop_fire ? GROUP_ROWS'(1) : '0) << pop_row);
    end
  end

  always_comb begin
    outside_count = '0;
    for (int r = 0; r < GROUP_ROWS; r++) begin
      outside_count = outside_count + COUNT_W'(outside[r]);
    end
  end

  // Hand out only a row that is free, and count exactly the free rows
  always_comb begin
    if (rst_n && started) begin
      if (pop_valid) begin
        assert (!outside[pop_row]);
      end
      assert (free_count + outside_count == COUNT_W'(GROUP_ROWS));
      assert (!ecc_fatal);
    end
  end
`endif

endmodule
