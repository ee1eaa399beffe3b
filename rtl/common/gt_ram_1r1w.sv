// One-read one-write RAM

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

  localparam int NUM_MACRO_KINDS = 2;

  // ASAP7 register-file macros: depth, width, footprint with a 2 um halo (0.001 um^2).
  // fakeregfile_128x64 is left out because its M4 supply stripes start 24 nm from
  // its pins, so the router leaves spacing faults at the via on each pin.
  function automatic int macro_depth(input int kind);
    case (kind)
      0: return 32;
      default: return 64;
    endcase
  endfunction

  function automatic int macro_width(input int kind);
    case (kind)
      0: return 46;
      default: return 64;
    endcase
  endfunction

  function automatic longint macro_footprint(input int kind);
    case (kind)
      0: return 209664;
      default: return 395520;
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

    logic [MACRO_ADDR_W-1:0]            macro_wr_addr;
    logic [MACRO_ADDR_W-1:0]            macro_rd_addr;
    logic [       ROW_W-1:0]            wr_row;
    logic [       ROW_W-1:0]            rd_row;
    logic [       ROW_W-1:0]            read_row;
    logic [       PAD_W-1:0]            wr_data_padded;
    logic [   ROW_SLOTS-1:0][PAD_W-1:0] row_rd_data;

    // Split the addresses into tile row and macro address
    assign macro_wr_addr = MACRO_ADDR_W'(wr_addr);
    assign macro_rd_addr = MACRO_ADDR_W'(rd_addr);
    if (ROWS > 1) begin : g_row
      assign wr_row = ROW_W'(wr_addr >> MACRO_ADDR_W);
      assign rd_row = ROW_W'(rd_addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end
    assign wr_data_padded = PAD_W'(wr_data);

    // Remember which row is read for the output mux
    always_ff @(posedge clk) begin
      if (rd_en) begin
        read_row <= rd_row;
      end
    end

    assign rd_data = row_rd_data[read_row][WIDTH-1:0];

    // Read unused row slots as zero, so a row index past the last row is defined
    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_unused_rows
      assign row_rd_data[r] = '0;
    end

    // Tile the macros
    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      logic row_wr_en;
      logic row_rd_en;
      assign row_wr_en = wr_en && (wr_row == ROW_W'(r));
      assign row_rd_en = rd_en && (rd_row == ROW_W'(r));
      for (genvar c = 0; c < COLS; c++) begin : g_cols
        logic [MACRO_WIDTH-1:0] tile_wr_data;
        logic [MACRO_WIDTH-1:0] tile_rd_data;
        assign tile_wr_data = wr_data_padded[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rd_data[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rd_data;
        case (KIND)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk(clk),
                .ren_in(row_rd_en),
                .raddr_in(macro_rd_addr),
                .rdata_out(tile_rd_data),
                .wclk(clk),
                .wen_in(row_wr_en),
                .waddr_in(macro_wr_addr),
                .wdata_in(tile_wr_data),
                .wmask_in({MACRO_WIDTH{1'b1}})
            );
          end
          default:
          begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk(clk),
                .ren_in(row_rd_en),
                .raddr_in(macro_rd_addr),
                .rdata_out(tile_rd_data),
                .wclk(clk),
                .wen_in(row_wr_en),
                .waddr_in(macro_wr_addr),
                .wdata_in(tile_wr_data),
                .wmask_in({MACRO_WIDTH{1'b1}})
            );
          end
        endcase
      end
    end
  end else begin : g_array
    logic [WIDTH-1:0] memory[DEPTH];

    // Write one word
    always_ff @(posedge clk) begin
      if (wr_en) begin
        memory[wr_addr] <= wr_data;
      end
    end

    // Read one word, which is the old word when it is written on the same clock
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= memory[rd_addr];
      end
    end
  end

endmodule
