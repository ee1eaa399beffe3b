// Free-output stand-in for the one-port RAM

// The bank access proof needs no stored data, so every read returns any value. Anything the proof
// shows for every read value holds for the real contents too.
module gt_ram_sp #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  (* anyseq *) logic [WIDTH-1:0] any_data;

  assign rdata = any_data;

endmodule
