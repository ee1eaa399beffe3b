// Block read arbiter

module gt_qm_read_arbiter
  import gt_qm_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [NUM_LISTS-1:0] req,
    input  logic [NUM_LISTS-1:0] visible,
    input  logic [NUM_LISTS-1:0] short_head,
    output logic                 grant_valid,
    output logic [NUM_LISTS-1:0] grant,
    output logic [   LIST_W-1:0] grant_index
);

  localparam int NUM_TIERS = 3;
  localparam int SHORT_TIER = 0;
  localparam int VISIBLE_TIER = 1;
  localparam int OTHER_TIER = 2;

  logic [NUM_TIERS-1:0][NUM_LISTS-1:0] tier_req;
  logic [NUM_TIERS-1:0]                tier_valid;
  logic [NUM_TIERS-1:0][NUM_LISTS-1:0] tier_grant;
  logic [NUM_TIERS-1:0][   LIST_W-1:0] tier_index;
  logic [NUM_TIERS-1:0]                tier_used;

  // Sort requests: visible queues with a short head block, other visible queues, internal lists
  assign tier_req[SHORT_TIER]   = req & visible & short_head;
  assign tier_req[VISIBLE_TIER] = req & visible;
  assign tier_req[OTHER_TIER]   = req & ~visible;

  // Serve each tier in turn
  for (genvar t = 0; t < NUM_TIERS; t++) begin : g_tier
    gt_qm_rr_arbiter #(
        .NUM(NUM_LISTS)
    ) u_tier (
        .clk(clk),
        .rst_n(rst_n),
        .req(tier_req[t]),
        .advance(tier_used[t]),
        .grant_valid(tier_valid[t]),
        .grant(tier_grant[t]),
        .grant_index(tier_index[t])
    );
  end

  // Take the first tier with a request
  always_comb begin
    tier_used = '0;
    if (tier_valid[SHORT_TIER]) begin
      tier_used[SHORT_TIER] = 1'b1;
    end else if (tier_valid[VISIBLE_TIER]) begin
      tier_used[VISIBLE_TIER] = 1'b1;
    end else if (tier_valid[OTHER_TIER]) begin
      tier_used[OTHER_TIER] = 1'b1;
    end
  end

  always_comb begin
    grant = '0;
    grant_index = '0;
    for (int t = 0; t < NUM_TIERS; t++) begin
      grant = grant | (tier_used[t] ? tier_grant[t] : '0);
      grant_index = grant_index | (tier_used[t] ? tier_index[t] : '0);
    end
  end
  assign grant_valid = |tier_valid;

endmodule
