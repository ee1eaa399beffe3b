// Round-robin arbiter

module gt_qm_rr_arbiter #(
    parameter  int NUM   = 4,
    localparam int IDX_W = (NUM > 1) ? $clog2(NUM) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [  NUM-1:0] req,
    input  logic             advance,
    output logic             grant_valid,
    output logic [  NUM-1:0] grant,
    output logic [IDX_W-1:0] grant_index
);

  logic [IDX_W-1:0] next_q;
  logic [  NUM-1:0] upper;
  logic [  NUM-1:0] upper_req;

  // Prefer requests at or above the pointer
  always_comb begin
    for (int i = 0; i < NUM; i++) begin
      upper[i] = (IDX_W'(i) >= next_q);
    end
  end
  assign upper_req = req & upper;

  // Take the lowest request of the preferred half
  always_comb begin
    grant_index = '0;
    grant_valid = 1'b0;
    for (int i = NUM - 1; i >= 0; i--) begin
      if (req[i]) begin
        grant_index = IDX_W'(i);
        grant_valid = 1'b1;
      end
    end
    for (int i = NUM - 1; i >= 0; i--) begin
      if (upper_req[i]) begin
        grant_index = IDX_W'(i);
      end
    end
  end

  always_comb begin
    grant = '0;
    grant[grant_index] = grant_valid;
  end

  // Move the pointer past the grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_q <= '0;
    end else if (advance && grant_valid) begin
      next_q <= (grant_index == IDX_W'(NUM - 1)) ? '0 : grant_index + 1'b1;
    end
  end

endmodule
