// Free-output stand-in for the two-port RAM

// The bank access proof needs no stored data, so every read returns any value. Anything the proof
// shows for every read value holds for the real contents too.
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

  (* anyseq *) logic [WIDTH-1:0] any_data;

  assign rd_data = any_data;

endmodule
