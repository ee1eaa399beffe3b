// Interrupts, error causes and occupancy of the register block

module gt_reg_interrupts
  import gt_pkg::*;
  import gt_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Events
    input logic [NUM_PORTS-1:0] swap_event,
    input logic [NUM_PORTS-1:0] swap_break,
    input logic [NUM_PORTS-1:0] resync_event,
    input logic                 ecc_corrected,
    input logic                 ecc_data,
    input logic                 ecc_fatal,
    input logic [  ERROR_W-1:0] error_event,
    input logic [ HEALTH_W-1:0] health,

    // Register writes, as the register block applies them
    input logic                   apply_write,
    input logic [AXIL_ADDR_W-1:0] aw_addr,
    input logic [      IRQ_W-1:0] apply_data,
    input logic [      IRQ_W-1:0] w_data,
    input logic [      IRQ_W-1:0] strobe_mask,

    gt_occupancy_if.regs occupancy,

    // State shown in registers
    output logic       [   IRQ_W-1:0] irq_status,
    output logic       [   IRQ_W-1:0] irq_mask,
    output logic       [ ERROR_W-1:0] error_status,
    output logic       [ ERROR_W-1:0] error_mask,
    output logic       [HEALTH_W-1:0] health_q,
    output occupancy_t                occupancy_q,
    output logic                      irq
);

  logic [  IRQ_W-1:0] irq_set;
  logic [  IRQ_W-1:0] irq_clear;
  logic [ERROR_W-1:0] error_clear;
  logic               init_seen;

  // Write the masks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_mask   <= '1;
      error_mask <= '1;
    end else if (apply_write) begin
      if (aw_addr == AXIL_ADDR_W'(REG_IRQ_MASK)) begin
        irq_mask <= apply_data[IRQ_W-1:0];
      end
      if (aw_addr == 20'h00200 + 20'(OCC_ERROR_MASK)) begin
        error_mask <= apply_data[ERROR_W-1:0];
      end
    end
  end

  // Sample the units' occupancy once a clock, so reads see flops only
  always_ff @(posedge clk) begin
    occupancy_q.group_free   <= occupancy.group_free;
    occupancy_q.reserve_used <= occupancy.reserve_used;
    occupancy_q.reclaim_used <= occupancy.reclaim_used;
    occupancy_q.shared_used  <= occupancy.shared_used;
    occupancy_q.inflight     <= occupancy.inflight;
    occupancy_q.blocks_used  <= occupancy.blocks_used;
    occupancy_q.group_floor  <= occupancy.group_floor;
    occupancy_q.class_used   <= occupancy.class_used;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      health_q <= '0;
    end else begin
      health_q <= health;
    end
  end

  // Collect interrupt events; an event wins over a clear on the same clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_seen <= 1'b0;
    end else begin
      init_seen <= init_done;
    end
  end

  always_comb begin
    irq_set = '0;
    irq_set[NUM_PORTS-1:0] = resync_event | swap_break;
    irq_set[IRQ_SWAP+:NUM_PORTS] = swap_event;
    irq_set[IRQ_ECC_CORRECTED] = ecc_corrected;
    irq_set[IRQ_ECC_DATA] = ecc_data;
    irq_set[IRQ_ECC_FATAL] = ecc_fatal;
    irq_set[IRQ_INIT_DONE] = init_done && !init_seen;
  end

  assign irq_clear = (apply_write && (aw_addr == AXIL_ADDR_W'(REG_IRQ_STATUS)))
                   ? (w_data[IRQ_W-1:0] & strobe_mask[IRQ_W-1:0]) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
    end
  end

  // Collect error causes like interrupt events
  assign error_clear = (apply_write && (aw_addr == 20'h00200 + 20'(OCC_ERROR_STATUS)))
                     ? (w_data[ERROR_W-1:0] & strobe_mask[ERROR_W-1:0]) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_status <= '0;
    end else begin
      error_status <= (error_status & ~error_clear) | error_event;
    end
  end

  // Register the interrupt output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(irq_status & ~irq_mask) || |(error_status & ~error_mask);
    end
  end

endmodule
