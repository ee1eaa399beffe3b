// Queues of one port seen by its scheduler

// deq_valid, deq_queue and deq_op come from registers of the scheduler. A dequeue changes head
// and nonempty from the clock after it.
// A flush detaches every queue in flush_mask, flush_done pulses once when all are detached.
interface gt_queue_port_if (
    input logic clk,
    input logic rst_n
);
  import gt_pkg::*;

  logic  [QUEUES_PER_PORT-1:0] nonempty;
  desc_t [QUEUES_PER_PORT-1:0] head;

  logic                        deq_valid;
  logic [QIDX_W-1:0]           deq_queue;
  deq_op_e                     deq_op;

  logic                        flush_valid;
  logic [MAX_N-1:0]            flush_mask;
  logic                        flush_demote;
  logic [BE_CLASS_W-1:0]       flush_class;
  logic                        flush_done;

  modport queue(
      output nonempty, output head, input deq_valid, input deq_queue, input deq_op,
      input flush_valid, input flush_mask, input flush_demote, input flush_class, output flush_done
  );
  modport sched(
      input nonempty, input head, output deq_valid, output deq_queue, output deq_op,
      output flush_valid, output flush_mask, output flush_demote, output flush_class, input flush_done
  );
  modport mon(
      input nonempty, input head, input deq_valid, input deq_queue, input deq_op,
      input flush_valid, input flush_mask, input flush_demote, input flush_class, input flush_done
  );
endinterface
