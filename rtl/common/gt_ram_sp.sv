// One-port RAM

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

  localparam int NUM_MACRO_KINDS = 9;

  // ASAP7 one-port macros: depth, width, footprint with a 2 um halo (0.001 um^2)
  function automatic int macro_depth(input int kind);
    case (kind)
      0, 1, 2, 6: return 64;
      3: return 128;
      4, 5, 7: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int macro_width(input int kind);
    case (kind)
      0: return 21;
      1: return 25;
      2: return 28;
      3: return 64;
      4: return 32;
      5: return 34;
      6, 7: return 256;
      default: return 39;
    endcase
  endfunction

  function automatic longint macro_footprint(input int kind);
    case (kind)
      0: return 144552;
      1: return 171100;
      2: return 186300;
      3: return 530432;
      4: return 568560;
      5: return 594780;
      6: return 1892300;
      7: return 3278000;
      default: return 4150698;
    endcase
  endfunction

  // Pick the macro whose tiling of DEPTH x WIDTH takes the least area
  function automatic int pick_macro();
    longint best_area;
    longint area;
    int     rows;
    int     cols;
    int     best_kind;
    best_kind = 0;
    best_area = 0;
    for (int kind = 0; kind < NUM_MACRO_KINDS; kind++) begin
      rows = (DEPTH + macro_depth(kind) - 1) / macro_depth(kind);
      cols = (WIDTH + macro_width(kind) - 1) / macro_width(kind);
      area = longint'(rows) * longint'(cols) * macro_footprint(kind);
      if (kind == 0 || area < best_area) begin
        best_kind = kind;
        best_area = area;
      end
    end
    return best_kind;
  endfunction

  // Map arrays above 4,096 bits to macros in synthesis
`ifdef SYNTHESIS
  localparam longint FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = (longint'(DEPTH) * longint'(WIDTH)) > FLOP_MAX_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    localparam int KIND = pick_macro();
    localparam int MACRO_DEPTH = macro_depth(KIND);
    localparam int MACRO_WIDTH = macro_width(KIND);
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int ROW_SLOTS = 1 << ROW_W;
    localparam int PAD_W = COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0]            macro_addr;
    logic [       ROW_W-1:0]            row;
    logic [       ROW_W-1:0]            read_row;
    logic [       PAD_W-1:0]            wdata_padded;
    logic [   ROW_SLOTS-1:0][PAD_W-1:0] row_rdata;

    // Split the address into tile row and macro address
    assign macro_addr = MACRO_ADDR_W'(addr);
    if (ROWS > 1) begin : g_row
      assign row = ROW_W'(addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign row = '0;
    end
    assign wdata_padded = PAD_W'(wdata);

    // Remember which row is read for the output mux
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row <= row;
      end
    end

    assign rdata = row_rdata[read_row][WIDTH-1:0];

    // Read unused row slots as zero, so a row index past the last row is defined
    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_unused_rows
      assign row_rdata[r] = '0;
    end

    // Tile the macros
    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      logic row_en;
      assign row_en = en && (row == ROW_W'(r));
      for (genvar c = 0; c < COLS; c++) begin : g_cols
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;
        assign tile_wdata = wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;
        case (KIND)
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          3: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          4: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          5: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          6: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
        endcase
      end
    end
  end else begin : g_array
    logic [WIDTH-1:0] memory[DEPTH];

    // Write or read one word
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          memory[addr] <= wdata;
        end else begin
          rdata <= memory[addr];
        end
      end
    end
  end

endmodule
