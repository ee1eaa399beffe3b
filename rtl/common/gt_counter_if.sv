// Counter reads and interrupt events between the statistics unit and the register block

// One read at a time: req and addr (a word address) are held until ack, which comes with data
// and hit. hit is low for an address that names no counter. A write only asks for hit,
// and a read of a low word clears a peak.
interface gt_counter_if (
    input logic clk,
    input logic rst_n
);
  import gt_pkg::*;

  logic                   req;
  logic                   write;
  logic [AXIL_ADDR_W-1:2] addr;
  logic                   ack;
  logic                   hit;
  logic [  COUNTER_W-1:0] data;

  // Memory errors that set interrupt status bits, one clock each
  logic                   ecc_corrected;
  logic                   ecc_data;
  logic                   ecc_fatal;

  // Error causes, one clock each, and sticky health, from the statistics unit. error_test
  // raises the three unit error events once from the register block.
  logic [            3:0] error_event;
  logic [            2:0] health;
  logic                   error_test;

  modport regs(
      output req,
      output write,
      output addr,
      input ack,
      input hit,
      input data,
      input ecc_corrected,
      input ecc_data,
      input ecc_fatal,
      input error_event,
      input health,
      output error_test
  );
  modport stats(
      input req,
      input write,
      input addr,
      output ack,
      output hit,
      output data,
      output ecc_corrected,
      output ecc_data,
      output ecc_fatal,
      output error_event,
      output health,
      input error_test
  );
endinterface
