// Cycle timer arithmetic

package gt_timer_pkg;
  import gt_pkg::*;

  // Fixed-point time in units of 2^-16 ns
  localparam int FULL_W = TIME_W + FRAC_W;
  localparam int LOW_W = 32 + FRAC_W;
  localparam int REM_W = 40;
  localparam int REM_LOW_W = REM_W / 2;
  localparam int REM_HIGH_W = REM_W - REM_LOW_W;
  localparam int ACC_W = 50;
  localparam int SKIP_W = 5;
  localparam int CARRY_W = 3;
  localparam int SMALL_W = CARRY_W + 2;
  localparam int SUM_W = REM_LOW_W + CARRY_W;
  localparam int ACC_SLICE_W = 17;
  localparam int ACC_TOP_W = ACC_W - 2 * ACC_SLICE_W;

  // Time kept in halves, with the carry out of the lower half not yet added to the upper
  typedef struct packed {
    logic signed [CARRY_W-1:0] carry;
    logic [REM_HIGH_W-1:0]     high;
    logic [REM_LOW_W-1:0]      low;
  } split_t;

  typedef enum logic [1:0] {
    DIV_ENABLE = 2'd0,
    DIV_STEP   = 2'd1,
    DIV_SWAP   = 2'd2
  } div_kind_e;

  typedef enum logic [3:0] {
    DS_IDLE      = 4'd0,
    DS_FORM_LOW  = 4'd1,
    DS_FORM_MID  = 4'd2,
    DS_FORM_HIGH = 4'd3,
    DS_DIV_START = 4'd4,
    DS_DIVIDE    = 4'd5,
    DS_TO_NEXT   = 4'd6,
    DS_RESULT    = 4'd7,
    DS_GAP       = 4'd8,
    DS_SUM_LOW   = 4'd9,
    DS_SUM_HIGH  = 4'd10,
    DS_CLASSIFY  = 4'd11,
    DS_APPLY     = 4'd12
  } div_state_e;

  // Add in three slices at once, each without the carry of the slice below, then add those
  // carries. A carry passes a slice only when the slice is all ones, so an AND of the slice
  // stands in for its chain.
  function automatic logic [ACC_W-1:0] add_acc(input logic [ACC_W-1:0] left,
                                               input logic [ACC_W-1:0] right, input logic carry);
    logic [ACC_SLICE_W:0] low;
    logic [ACC_SLICE_W:0] mid;
    logic [ACC_TOP_W-1:0] high;
    logic                 high_carry;
    low = {1'b0, left[ACC_SLICE_W-1:0]} + {1'b0, right[ACC_SLICE_W-1:0]} +
        (ACC_SLICE_W + 1)'(carry);
    mid = {1'b0, left[2*ACC_SLICE_W-1:ACC_SLICE_W]} + {1'b0, right[2*ACC_SLICE_W-1:ACC_SLICE_W]};
    high = left[ACC_W-1:2*ACC_SLICE_W] + right[ACC_W-1:2*ACC_SLICE_W];
    high_carry = mid[ACC_SLICE_W] || (low[ACC_SLICE_W] && (&mid[ACC_SLICE_W-1:0]));
    return {
      high + ACC_TOP_W'(high_carry),
      mid[ACC_SLICE_W-1:0] + ACC_SLICE_W'(low[ACC_SLICE_W]),
      low[ACC_SLICE_W-1:0]
    };
  endfunction

  function automatic logic [ACC_W-1:0] add3_acc(
      input logic [ACC_W-1:0] first, input logic [ACC_W-1:0] second, input logic [ACC_W-1:0] third,
      input logic [1:0] ones);
    logic [ACC_W-1:0] sum_bits;
    logic [ACC_W-2:0] majority;
    sum_bits = first ^ second ^ third;
    majority = (first[ACC_W-2:0] & second[ACC_W-2:0]) | (first[ACC_W-2:0] & third[ACC_W-2:0]) |
        (second[ACC_W-2:0] & third[ACC_W-2:0]);
    return add_acc(sum_bits, {majority, ones[1]}, ones[0]);
  endfunction

  // Add three terms of one half through a carry-save layer. The ones of negated terms enter as
  // the free low carry bit and the carry input.
  function automatic logic [SUM_W-1:0] add3(input logic [SUM_W-1:0] first,
                                            input logic [SUM_W-1:0] second,
                                            input logic [SUM_W-1:0] third, input logic [1:0] ones);
    logic [SUM_W-1:0] sum_bits;
    logic [SUM_W-2:0] majority;
    sum_bits = first ^ second ^ third;
    majority = (first[SUM_W-2:0] & second[SUM_W-2:0]) | (first[SUM_W-2:0] & third[SUM_W-2:0]) |
        (second[SUM_W-2:0] & third[SUM_W-2:0]);
    return sum_bits + {majority, ones[1]} + SUM_W'(ones[0]);
  endfunction

  function automatic logic [SUM_W-1:0] add4(
      input logic [SUM_W-1:0] first, input logic [SUM_W-1:0] second, input logic [SUM_W-1:0] third,
      input logic [SUM_W-1:0] fourth, input logic [2:0] ones);
    logic [SUM_W-1:0] sum_bits;
    logic [SUM_W-2:0] majority;
    sum_bits = first ^ second ^ third;
    majority = (first[SUM_W-2:0] & second[SUM_W-2:0]) | (first[SUM_W-2:0] & third[SUM_W-2:0]) |
        (second[SUM_W-2:0] & third[SUM_W-2:0]);
    return add3(sum_bits, {majority, ones[2]}, fourth, ones[1:0]);
  endfunction

  // Halves of a split time, widened for a sum
  function automatic logic [SUM_W-1:0] low_of(input logic [REM_LOW_W-1:0] low);
    return SUM_W'(low);
  endfunction

  function automatic logic [SUM_W-1:0] high_of(input logic [REM_HIGH_W-1:0] high);
    return SUM_W'(high);
  endfunction

  function automatic logic [REM_HIGH_W-1:0] add3_high(
      input logic [SUM_W-1:0] first, input logic [SUM_W-1:0] second, input logic [SUM_W-1:0] third,
      input logic [1:0] ones);
    return REM_HIGH_W'(add3(first, second, third, ones));
  endfunction

  function automatic logic [REM_HIGH_W-1:0] add4_high(
      input logic [SUM_W-1:0] first, input logic [SUM_W-1:0] second, input logic [SUM_W-1:0] third,
      input logic [SUM_W-1:0] fourth, input logic [2:0] ones);
    return REM_HIGH_W'(add4(first, second, third, fourth, ones));
  endfunction

  // Sum of two pending carries, each added or taken away
  function automatic logic [SUM_W-1:0] carries(
      input logic signed [CARRY_W-1:0] first, input logic first_minus,
      input logic signed [CARRY_W-1:0] second, input logic second_minus);
    logic signed [SMALL_W-1:0] first_part;
    logic signed [SMALL_W-1:0] second_part;
    first_part  = first_minus ? -SMALL_W'(first) : SMALL_W'(first);
    second_part = second_minus ? -SMALL_W'(second) : SMALL_W'(second);
    return SUM_W'(first_part + second_part);
  endfunction

  // Build a split time from the sums of its halves
  function automatic split_t split_of(input logic [SUM_W-1:0] low_sum,
                                      input logic [REM_HIGH_W-1:0] high_sum);
    split_t value;
    value.carry = low_sum[SUM_W-1:REM_LOW_W];
    value.high  = high_sum;
    value.low   = low_sum[REM_LOW_W-1:0];
    return value;
  endfunction

  function automatic split_t whole_to_split(input logic [REM_W-1:0] whole);
    split_t value;
    value.carry = '0;
    value.high  = whole[REM_W-1:REM_LOW_W];
    value.low   = whole[REM_LOW_W-1:0];
    return value;
  endfunction

  function automatic logic [REM_W-1:0] split_to_whole(input split_t value);
    return {value.high + REM_HIGH_W'(value.carry), value.low};
  endfunction

endpackage
