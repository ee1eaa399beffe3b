// Serial divider of a constant by the byte time

module gt_egress_divider #(
    parameter int          DIVIDEND_W = 32,
    parameter logic [63:0] DIVIDEND   = 64'd0,
    parameter int          DIVISOR_W  = 20
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start,
    input  logic [ DIVISOR_W-1:0] divisor,
    output logic                  busy,
    output logic [DIVIDEND_W-1:0] quotient,
    output logic [ DIVISOR_W-1:0] remainder
);

  localparam int COUNT_W = $clog2(DIVIDEND_W + 1);

  logic [ DIVISOR_W-1:0] divisor_q;
  logic [DIVIDEND_W-1:0] dividend_q;
  logic [ DIVISOR_W-1:0] partial;
  logic [   DIVISOR_W:0] shifted;
  logic [   COUNT_W-1:0] count;

  assign shifted   = {partial, dividend_q[DIVIDEND_W-1]};
  assign remainder = partial;

  // Take one quotient bit a clock, most significant first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy       <= 1'b0;
      divisor_q  <= '0;
      dividend_q <= '0;
      partial    <= '0;
      quotient   <= '0;
      count      <= '0;
    end else if (start) begin
      busy       <= 1'b1;
      divisor_q  <= divisor;
      dividend_q <= DIVIDEND[DIVIDEND_W-1:0];
      partial    <= '0;
      quotient   <= '0;
      count      <= '0;
    end else if (busy) begin
      if (shifted >= {1'b0, divisor_q}) begin
        partial  <= DIVISOR_W'(shifted - {1'b0, divisor_q});
        quotient <= {quotient[DIVIDEND_W-2:0], 1'b1};
      end else begin
        partial  <= DIVISOR_W'(shifted);
        quotient <= {quotient[DIVIDEND_W-2:0], 1'b0};
      end
      dividend_q <= {dividend_q[DIVIDEND_W-2:0], 1'b0};
      count      <= count + 1'b1;
      busy       <= (count != COUNT_W'(DIVIDEND_W - 1));
    end
  end

endmodule
