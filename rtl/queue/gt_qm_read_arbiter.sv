// Block read arbiter

module gt_qm_read_arbiter
  import gt_pkg::*;
  import gt_qm_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [NUM_QUEUES-1:0]                  want,
    input  logic [NUM_QUEUES-1:0][PROMISE_W-1:0]   promise,
    input  logic [NUM_READERS-1:0]                 reader_req,
    output logic [NUM_QUEUES-1:0]                  queue_grant,
    output logic [NUM_READERS-1:0]                 reader_grant,
    output logic                                   grant_valid,
    output logic                                   grant_queue,
    output logic [$clog2(NUM_QUEUES)-1:0]          grant_index
);

  localparam int QUEUE_INDEX_W = $clog2(NUM_QUEUES);
  localparam int LOCAL_W = $clog2(QUEUES_PER_PORT);

  logic [     NUM_PORTS-1:0] turn_hot_q;
  logic [        PORT_W-1:0] turn;
  logic [QUEUES_PER_PORT-1:0] port_want;
  logic                       port_any;
  logic [       LOCAL_W-1:0] port_pick;
  logic [QUEUES_PER_PORT-1:0] port_hot;
  logic                       reader_any;
  logic [NUM_READERS-1:0]     reader_onehot;
  logic [$clog2(NUM_READERS)-1:0] reader_pick;

  // Give each port every fourth clock, by a one-hot turn that the selects use as it is
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_hot_q <= NUM_PORTS'(1);
    end else begin
      turn_hot_q <= {turn_hot_q[NUM_PORTS-2:0], turn_hot_q[NUM_PORTS-1]};
    end
  end

  always_comb begin
    turn = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (turn_hot_q[p]) begin
        turn = turn | PORT_W'(p);
      end
    end
  end

  // Take the asking queue of the port with the fewest promised descriptors, lowest queue on a tie,
  // by a tree of pairwise compares
  always_comb begin
    logic [QUEUES_PER_PORT-1:0]                valid;
    logic [QUEUES_PER_PORT-1:0][PROMISE_W-1:0] value;
    logic [QUEUES_PER_PORT-1:0][LOCAL_W-1:0]   index;
    logic [QUEUES_PER_PORT-1:0][QUEUES_PER_PORT-1:0] hot;
    for (int i = 0; i < QUEUES_PER_PORT; i++) begin
      port_want[i] = 1'b0;
      value[i] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (turn_hot_q[p]) begin
          port_want[i] = port_want[i] | want[p*QUEUES_PER_PORT+i];
          value[i] = value[i] | promise[p*QUEUES_PER_PORT+i];
        end
      end
      valid[i] = port_want[i];
      index[i] = LOCAL_W'(i);
      hot[i] = QUEUES_PER_PORT'(1) << i;
    end
    for (int step = 1; step < QUEUES_PER_PORT; step = step * 2) begin
      for (int i = 0; i + step < QUEUES_PER_PORT; i = i + 2 * step) begin
        if (valid[i+step] && (!valid[i] || (value[i+step] < value[i]))) begin
          valid[i] = 1'b1;
          value[i] = value[i+step];
          index[i] = index[i+step];
          hot[i] = hot[i+step];
        end
      end
    end
    port_any = valid[0];
    port_pick = index[0];
    port_hot = hot[0];
  end

  // Leave a turn that no queue takes to the merge and reclaim readers
  gt_qm_rr_arbiter #(
      .NUM(NUM_READERS)
  ) u_reader_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .req(reader_req),
      .advance(!port_any),
      .grant_valid(reader_any),
      .grant(reader_onehot),
      .grant_index(reader_pick)
  );

  always_comb begin
    queue_grant = '0;
    reader_grant = '0;
    if (port_any) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        queue_grant[p*QUEUES_PER_PORT+:QUEUES_PER_PORT] = turn_hot_q[p] ? port_hot : '0;
      end
    end else begin
      reader_grant = reader_onehot;
    end
  end

  assign grant_valid = port_any || reader_any;
  assign grant_queue = port_any;
  assign grant_index = port_any ? {turn, port_pick} : QUEUE_INDEX_W'(reader_pick);

endmodule
