// SECDED harness for one data width

module tb_secded_harness #(
    parameter int DATA_W = 64,
    parameter int WORDS  = 40
) (
    input  logic clk,
    output logic done,
    output int   checks,
    output int   errors
);

  localparam int CHECK_W = gt_pkg::secded_check_w(DATA_W);
  localparam int CODE_W = DATA_W + CHECK_W;
  localparam int CHUNKS = (DATA_W + 31) / 32;

  logic [DATA_W-1:0] data;
  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] received;
  logic [DATA_W-1:0] decoded;
  logic              error_single;
  logic              error_double;

  gt_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(data),
      .code(code)
  );

  gt_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code        (received),
      .data        (decoded),
      .error_single(error_single),
      .error_double(error_double)
  );

  function automatic logic [DATA_W-1:0] random_word();
    logic [CHUNKS*32-1:0] wide;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      wide[chunk*32+:32] = $urandom;
    end
    return wide[DATA_W-1:0];
  endfunction

  // Compare the decoder with the word sent and the expected flags
  task automatic expect_result(input string what, input bit single, input bit double,
                               input bit data_intact);
    #1;
    checks++;
    if (error_single !== single || error_double !== double ||
        (data_intact && decoded !== data)) begin
      errors++;
      $error("secded %0d: %s: data %h decoded %h single %b double %b", DATA_W, what, data, decoded,
             error_single, error_double);
    end
  endtask

  initial begin
    logic [DATA_W-1:0] parity_sum;
    done = 1'b0;
    checks = 0;
    errors = 0;
    data = '0;
    received = '0;
    @(posedge clk);

    for (int word = 0; word < WORDS; word++) begin
      // Walk corner words first, then random ones
      case (word)
        0: data = '0;
        1: data = '1;
        default: data = random_word();
      endcase
      #1;

      // Check that the code keeps the data bits as they are
      checks++;
      if (code[DATA_W-1:0] !== data) begin
        errors++;
        $error("secded %0d: code does not carry the data bits", DATA_W);
      end

      // Pass a clean word
      received = code;
      expect_result("clean", 1'b0, 1'b0, 1'b1);

      // Flip every single bit
      for (int first = 0; first < CODE_W; first++) begin
        received = code;
        received[first] = ~received[first];
        expect_result($sformatf("bit %0d", first), 1'b1, 1'b0, 1'b1);
      end

      // Flip every pair of bits
      for (int first = 0; first < CODE_W; first++) begin
        for (int second = first + 1; second < CODE_W; second++) begin
          received = code;
          received[first] = ~received[first];
          received[second] = ~received[second];
          expect_result($sformatf("bits %0d and %0d", first, second), 1'b0, 1'b1, 1'b0);
        end
      end
      @(posedge clk);
    end

    // Check the code is linear: the sum of two codes is the code of the sum
    for (int pair = 0; pair < WORDS; pair++) begin
      logic [CODE_W-1:0] first_code;
      data = random_word();
      parity_sum = data;
      #1;
      first_code = code;
      data = random_word();
      #1;
      received = first_code ^ code;
      data = parity_sum ^ data;
      expect_result("sum of two codes", 1'b0, 1'b0, 1'b1);
      @(posedge clk);
    end

    $display("tb_secded: %0d data bits in %0d code bits done, checks=%0d errors=%0d", DATA_W,
             CODE_W, checks, errors);
    done = 1'b1;
  end

endmodule
