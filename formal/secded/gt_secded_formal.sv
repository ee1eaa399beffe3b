// SECDED proof harness

module gt_secded_formal #(
    parameter  int DATA_W  = 64,
    localparam int CODE_W  = gt_pkg::secded_code_w(DATA_W),
    localparam int INDEX_W = $clog2(CODE_W)
) (
    input logic [ DATA_W-1:0] data,
    input logic [INDEX_W-1:0] first_bit,
    input logic [INDEX_W-1:0] second_bit
);

  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] first_flip;
  logic [CODE_W-1:0] second_flip;
  logic [DATA_W-1:0] clean_data;
  logic              clean_single;
  logic              clean_double;
  logic [DATA_W-1:0] single_data;
  logic              single_single;
  logic              single_double;
  logic [DATA_W-1:0] double_data;
  logic              double_single;
  logic              double_double;

  gt_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(data),
      .code(code)
  );

  // Flip one bit, and a second different one
  assign first_flip  = CODE_W'(1) << first_bit;
  assign second_flip = CODE_W'(1) << second_bit;

  gt_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec_clean (
      .code        (code),
      .data        (clean_data),
      .error_single(clean_single),
      .error_double(clean_double)
  );

  gt_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec_single (
      .code        (code ^ first_flip),
      .data        (single_data),
      .error_single(single_single),
      .error_double(single_double)
  );

  gt_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec_double (
      .code        (code ^ first_flip ^ second_flip),
      .data        (double_data),
      .error_single(double_single),
      .error_double(double_double)
  );

`ifdef FORMAL
  always_comb begin
    assume (32'(first_bit) < CODE_W);
    assume (32'(second_bit) < CODE_W);
    assume (first_bit != second_bit);
  end

  // Pass a clean word unflagged
  always_comb begin
    assert (clean_data == data);
    assert (!clean_single && !clean_double);
  end

  // Correct and flag every single-bit error
  always_comb begin
    assert (single_data == data);
    assert (single_single && !single_double);
  end

  // Flag every double-bit error as uncorrectable
  always_comb begin
    assert (double_double && !double_single);
  end
`endif

endmodule
