// FIFO checks

module gt_fifo_checker #(
    parameter int DEPTH   = 4,
    parameter int WIDTH   = 32,
    parameter int COUNT_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_valid,
    input logic               push_ready,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop_valid,
    input logic               pop_ready,
    input logic [  WIDTH-1:0] pop_data,
    input logic [COUNT_W-1:0] count
);

  logic push_fire;
  logic pop_fire;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !push_ready && !pop_valid)
  else $error("FIFO handshake open in reset");

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_fire |-> (32'(count) < DEPTH))
  else $error("FIFO accepted a push while full");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_fire |-> (count != '0))
  else $error("FIFO gave a pop while empty");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH)
  else $error("FIFO count %0d above depth %0d", count, DEPTH);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {push_fire, pop_fire, count}
  ) |=> 32'(count) == 32'($past(
      count
  )) + 32'($past(
      push_fire
  )) - 32'($past(
      pop_fire
  )))
  else $error("FIFO count does not follow pushes and pops");

  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (32'(count) < DEPTH) |-> push_ready)
  else $error("FIFO refused a push with room");

  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !pop_ready |=> pop_valid && $stable(
      pop_data
  ))
  else $error("FIFO output changed before it was popped");

  // Order, loss and duplication against a queue of the words taken, also proved formally
  logic [WIDTH-1:0] model       [$];
  logic [WIDTH-1:0] model_head;
  int               model_size;
  bit               model_reset;

  // Follow the transfers of each clock, and empty on reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
      model_reset <= 1'b1;
    end else begin
      if (pop_fire && model.size() != 0) begin
        void'(model.pop_front());
      end
      if (push_fire) begin
        model.push_back(push_data);
      end
    end
  end

  always_comb begin
    model_size = model.size();
    model_head = (model.size() != 0) ? model[0] : '0;
  end

  a_count_model :
  assert property (@(posedge clk) disable iff (!rst_n || !model_reset) rst_n |-> 32'(count) == model_size)
  else $error("FIFO count %0d, %0d words taken and not popped", count, model_size);

  a_pop_order :
  assert property (@(posedge clk) disable iff (!rst_n || !model_reset)
      rst_n && pop_valid |-> pop_data === model_head)
  else $error("FIFO offers %h, oldest word held is %h", pop_data, model_head);

  a_ready_exact :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> push_ready == (32'(count) < DEPTH))
  else $error("FIFO push_ready does not follow count");

  a_valid_exact :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> pop_valid == (count != '0))
  else $error("FIFO pop_valid does not follow count");

endmodule

bind gt_fifo gt_fifo_checker #(
    .DEPTH  (DEPTH),
    .WIDTH  (WIDTH),
    .COUNT_W(COUNT_W)
) u_fifo_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count)
);
