// SECDED encoder

module gt_secded_enc #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = gt_pkg::secded_check_w(DATA_W),
    localparam int CODE_W  = DATA_W + CHECK_W
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] code
);

  // Return the data bits covered by each check bit
  function automatic logic [CHECK_W-1:0][DATA_W-1:0] row_masks();
    logic [gt_pkg::SECDED_MAX_CHECK_W-1:0] column;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      column = gt_pkg::secded_column(DATA_W, bit_index);
      for (int row = 0; row < CHECK_W; row++) begin
        row_masks[row][bit_index] = column[row];
      end
    end
  endfunction

  localparam logic [CHECK_W-1:0][DATA_W-1:0] ROW_MASKS = row_masks();

  logic [CHECK_W-1:0] check;

  // Compute check bits
  for (genvar row = 0; row < CHECK_W; row++) begin : g_check
    assign check[row] = ^(data & ROW_MASKS[row]);
  end

  assign code = {check, data};

endmodule
