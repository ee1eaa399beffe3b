// SECDED decoder

module gt_secded_dec #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = gt_pkg::secded_check_w(DATA_W),
    localparam int CODE_W  = DATA_W + CHECK_W
) (
    input  logic [CODE_W-1:0] code,
    output logic [DATA_W-1:0] data,
    output logic              error_single,
    output logic              error_double
);

  logic [CHECK_W-1:0] syndrome;
  logic [ DATA_W-1:0] flip;
  logic               check_bit_error;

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

  // Recompute check bits into the syndrome
  for (genvar row = 0; row < CHECK_W; row++) begin : g_syndrome
    assign syndrome[row] = (^(code[DATA_W-1:0] & ROW_MASKS[row])) ^ code[DATA_W+row];
  end

  // Locate a data bit error
  for (genvar bit_index = 0; bit_index < DATA_W; bit_index++) begin : g_flip
    localparam logic [CHECK_W-1:0] COLUMN = CHECK_W'(gt_pkg::secded_column(DATA_W, bit_index));
    assign flip[bit_index] = (syndrome == COLUMN);
  end

  // A one-hot syndrome is an error in a check bit itself
  assign check_bit_error = $onehot(syndrome);

  // Correct and classify
  assign data = code[DATA_W-1:0] ^ flip;
  assign error_single = (|flip) | check_bit_error;
  assign error_double = (|syndrome) & ~error_single;

endmodule
