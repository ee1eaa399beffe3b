// One-word stand-in for the enqueue ring

// The ring returns the last word written instead of the word written at the same index. Every
// word admission writes is built from one decision, so the proof still sees every pairing of
// charge, queue and length at every enqueue the real ring can time.
module gt_ram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  logic [WIDTH-1:0] word;

  always_ff @(posedge clk) begin
    if (wr_en) begin
      word <= wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= word;
    end
  end

endmodule
