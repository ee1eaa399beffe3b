/* Reference model cases worked by hand */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gt_ref_model.h"

static int checks;
static int failures;
static long long clock_now;
static long long time_ns;

#define CHECK(cond, ...)                \
  do {                                  \
    checks++;                           \
    if (!(cond)) {                      \
      failures++;                       \
      printf("  FAIL line %d: ", __LINE__); \
      printf(__VA_ARGS__);              \
      printf("\n");                     \
    }                                   \
  } while (0)

/* Advance node time by 2.5 ns a clock */
static void run(long long clocks) {
  for (long long i = 0; i < clocks; i++) {
    clock_now++;
    long long frac = (clock_now & 1) ? 0x8000 : 0;
    time_ns += (clock_now & 1) ? 2 : 3;
    gtm_clock(clock_now, time_ns, (int)frac, 0);
  }
}

static void run_to_ns(long long ns) {
  while (time_ns < ns) run(1);
}

static void step(long long delta_ns) {
  clock_now++;
  time_ns += delta_ns;
  gtm_clock(clock_now, time_ns, 0, 1);
}

static int tuser(int port, int iface, int flow, int cls) { return port | iface << 2 | flow << 8 | cls << 18; }

/* Frame with MPLS labels whose TC values are given, padded to length */
static void mpls_frame(int length, int labels, const int *tc) {
  unsigned char f[9300];
  memset(f, 0, sizeof(f));
  f[12] = 0x88;
  f[13] = 0x47;
  for (int i = 0; i < labels; i++) {
    int o = 14 + 4 * i;
    f[o] = 0x01;
    f[o + 2] = (unsigned char)((tc[i] & 7) << 1 | (i == labels - 1));
    f[o + 3] = 64;
  }
  for (int i = 0; i < length; i++) gtm_byte(f[i]);
}

static void ipv4_frame(int length, int dscp) {
  unsigned char f[9300];
  memset(f, 0, sizeof(f));
  f[12] = 0x08;
  f[14] = 0x45;
  f[15] = (unsigned char)(dscp << 2);
  f[22] = 64;
  for (int i = 0; i < length; i++) gtm_byte(f[i]);
}

/* Hand one frame in with its last beat on the next clock */
static int send(int pipe, int length, int tc, int user) {
  mpls_frame(length, 1, &tc);
  int beats = (length + 63) / 64;
  return gtm_frame(pipe, clock_now + 1, clock_now + 2 - beats, user, 0);
}

static void base_config(int n, int tc_ns) {
  gtm_reset();
  clock_now = 0;
  time_ns = 1000000;
  gtm_clock(clock_now, time_ns, 0, 0);
  for (int p = 0; p < 4; p++) {
    for (int bank = 0; bank < 2; bank++) {
      gtm_set(GTM_PORT_N, p, bank, n);
      gtm_set(GTM_PORT_TC_NS, p, bank, tc_ns);
      gtm_set(GTM_PORT_PHASE_NS, p, bank, 0);
      gtm_set(GTM_PORT_DMIN, p, bank, 0);
      gtm_set(GTM_PORT_DMAX, p, bank, n - 1);
      gtm_set(GTM_PORT_GUARD_NS, p, bank, 100);
      gtm_set(GTM_PORT_ALLOWANCE_NS, p, bank, 50);
    }
    gtm_set(GTM_RESERVE_CELLS, p, 0, 2000);
  }
  gtm_set(GTM_SHARED_CELLS, 0, 0, 4000);
  for (int c = 0; c < 8; c++) gtm_set(GTM_ALPHA_LOG2, c, 0, 6);
  for (int i = 0; i < 64; i++) {
    gtm_set(GTM_IF_PIPE, i, 0, i % 4);
    for (int p = 0; p < 4; p++) {
      gtm_set(GTM_IF_ENABLE, i, p, 1);
      gtm_set(GTM_IF_TAG_MODE, i, p, 0);
      gtm_set(GTM_IF_BUDGET_BYTES, i, p, 1000000);
      gtm_set(GTM_IF_BUDGET_CELLS, i, p, 10000);
    }
  }
  gtm_set(GTM_RELEASE_SLACK, 0, 0, 0);
}

static void enable(int port) {
  gtm_set(GTM_PORT_ENABLE, port, 0, 1);
  run(1);
}

static long long v(int id, int field) { return gtm_verdict(id, field); }

/* Sender's cycle 1 lands in the receiver's cycle 3 with three buffers */
static void case_three_buffers(void) {
  printf("case: sender cycle 1 to receiver cycle 3, N = 3\n");
  base_config(3, 10000);
  /* Cycles 1, 2, 3 are IDs 1, 2, 0, so offset 2 and window [1, 2] */
  gtm_set(GTM_IF_OFFSET, 4, 0, 2);
  gtm_set(GTM_PORT_DMIN, 0, 0, 1);
  gtm_set(GTM_PORT_DMAX, 0, 0, 2);
  enable(0);
  CHECK(gtm_cycle_id(0) == 1, "t = 1,000,000 ns is count k = 100, ID 1, got %d", gtm_cycle_id(0));
  CHECK(gtm_bcount(0) == 1, "the start boundary takes the count from 0 to 1");

  run_to_ns(1002000);
  int in_cycle1 = send(0, 200, 1, tuser(0, 4, 0, 8));
  run_to_ns(1015000);
  int in_cycle2 = send(0, 200, 1, tuser(0, 4, 0, 8));
  run_to_ns(1025000);
  int in_cycle3 = send(0, 200, 1, tuser(0, 4, 0, 8));
  run(20);

  CHECK(v(in_cycle1, GTM_V_DROP) == 0, "frame in cycle 1 admitted, drop %lld", v(in_cycle1, GTM_V_DROP));
  CHECK(v(in_cycle1, GTM_V_QUEUE) == 0, "frame in cycle 1 goes to ID 0 (cycle 3)");
  CHECK(v(in_cycle1, GTM_V_TARGET_B) == 3, "target count 1 + d 2 = 3, got %lld", v(in_cycle1, GTM_V_TARGET_B));
  CHECK(v(in_cycle1, GTM_V_TAG) == 3, "tag 3");
  CHECK(v(in_cycle1, GTM_V_EXPECT_VALUE) == 0, "TC rewritten to 0");
  CHECK(v(in_cycle2, GTM_V_DROP) == 0, "frame in cycle 2 admitted");
  CHECK(v(in_cycle2, GTM_V_TARGET_B) == 3, "target count 2 + d 1 = 3, got %lld", v(in_cycle2, GTM_V_TARGET_B));
  CHECK(v(in_cycle3, GTM_V_DROP) == GTM_DROP_LATE, "frame in cycle 3 itself is late (d = 0 < dmin)");
  CHECK(gtm_if_count(4, 0, GTM_DROP_LATE) == 1, "one late count on interface 4");

  /* Both leave in cycle 3, count 3, spanning [1,020,000, 1,030,000) */
  CHECK(gtm_boundary_ns(0, 3) == 1020000, "count 3 begins at 1,020,000 ns, got %lld", gtm_boundary_ns(0, 3));
  CHECK(v(in_cycle1, GTM_V_FIT) == 1, "frame 1 must leave, fit %lld", v(in_cycle1, GTM_V_FIT));
  int before = gtm_errors();
  CHECK(gtm_depart(in_cycle2, 0, 0, 1025100, 1025120, 0) != 0, "second frame cannot leave ahead of the first");
  CHECK(gtm_errors() == before + 1, "the order error is counted");
  gtm_reset();
  printf("  done\n");
}

/* Departure inside and outside the mapped cycle */
static void case_departure(void) {
  printf("case: departure inside and outside the mapped cycle\n");
  base_config(4, 10000);
  gtm_set(GTM_IF_OFFSET, 0, 0, 1);
  enable(0);
  /* k = 100, ID 0; TC 0 + 1 = ID 1, d = 1, target count 2 */
  run_to_ns(1001000);
  int a = send(0, 500, 0, tuser(0, 0, 0, 8));
  int b = send(0, 500, 0, tuser(0, 0, 0, 8));
  run(20);
  CHECK(v(a, GTM_V_TARGET_B) == 2 && v(b, GTM_V_TARGET_B) == 2, "both target count 2");
  run_to_ns(1010500);
  CHECK(gtm_depart(a, 0, 0, 1010200, 1010250, 0) == 0, "first frame inside its cycle: %s", gtm_error());
  CHECK(gtm_depart(b, 0, 0, 1020010, 1020060, 0) != 0, "second frame after the boundary is caught");
  gtm_reset();
  printf("  done\n");
}

/* Window: d below dmin is late, above dmax early */
static void case_window(void) {
  printf("case: window drops, N = 4, window [1, 2]\n");
  base_config(4, 10000);
  gtm_set(GTM_PORT_DMIN, 1, 0, 1);
  gtm_set(GTM_PORT_DMAX, 1, 0, 2);
  gtm_set(GTM_IF_OFFSET, 9, 1, 0);
  enable(1);
  /* Current ID 0: TC t gives d = t */
  run_to_ns(1003000);
  int id[4];
  for (int t = 0; t < 4; t++) {
    id[t] = send(1, 100, t, tuser(1, 9, 0, 8));
    run(1);
  }
  run(20);
  CHECK(v(id[0], GTM_V_DROP) == GTM_DROP_LATE, "d = 0 late");
  CHECK(v(id[1], GTM_V_DROP) == 0 && v(id[1], GTM_V_TARGET_B) == 2, "d = 1 admitted to count 2");
  CHECK(v(id[2], GTM_V_DROP) == 0 && v(id[2], GTM_V_TARGET_B) == 3, "d = 2 admitted to count 3");
  CHECK(v(id[3], GTM_V_DROP) == GTM_DROP_EARLY, "d = 3 early");
  CHECK(gtm_if_count(9, 1, GTM_DROP_LATE) == 1 && gtm_if_count(9, 1, GTM_DROP_EARLY) == 1, "late 1 and early 1");
  CHECK(gtm_drops(1, GTM_DROP_LATE) == 1 && gtm_drops(1, GTM_DROP_EARLY) == 1, "port drop counters");
  gtm_reset();
  printf("  done\n");
}

/* A 9,216-byte frame at d = dmax whose budget is one byte short */
static void case_budget(void) {
  printf("case: 9,216-byte frame at d = dmax, budget one byte short\n");
  base_config(8, 10000);
  gtm_set(GTM_PORT_DMIN, 2, 0, 1);
  gtm_set(GTM_PORT_DMAX, 2, 0, 3);
  /* k = 100 is ID 4 with N = 8, so offset 7 takes TC 0 to ID 7 at d = 3 */
  gtm_set(GTM_IF_OFFSET, 6, 2, 7);
  gtm_set(GTM_IF_BUDGET_BYTES, 6, 2, 9211);
  gtm_set(GTM_IF_OFFSET, 10, 2, 7);
  gtm_set(GTM_IF_BUDGET_BYTES, 10, 2, 9212);
  enable(2);
  run_to_ns(1004000);
  int short_one = send(2, 9212, 0, tuser(2, 6, 0, 8));
  int exact = send(2, 9212, 0, tuser(2, 10, 0, 8));
  run(20);
  CHECK(v(short_one, GTM_V_DROP) == GTM_DROP_OVER_BUDGET, "9,212 stream bytes against 9,211 is over budget");
  CHECK(v(exact, GTM_V_DROP) == 0, "9,212 against 9,212 fits");
  CHECK(v(exact, GTM_V_TARGET_B) == 4, "d = dmax = 3, count 1 + 3");
  CHECK(gtm_if_count(6, 2, GTM_DROP_OVER_BUDGET) == 1, "over-budget count on interface 6");

  /* Cells: 9,212 bytes are 144 beats, 36 to 37 cells */
  CHECK(v(exact, GTM_V_CELLS) == 37, "charged the most cells, 37, got %lld", v(exact, GTM_V_CELLS));

  /* Budgets count the worst placement: 5 beats are ceil(5 / 4) + 1 = 3 cells */
  gtm_set(GTM_IF_OFFSET, 14, 2, 7);
  gtm_set(GTM_IF_BUDGET_CELLS, 14, 2, 2);
  gtm_set(GTM_IF_PIPE, 14, 0, 2);
  int five_beats = send(2, 300, 0, tuser(2, 14, 0, 8));
  gtm_set(GTM_IF_OFFSET, 18, 2, 7);
  gtm_set(GTM_IF_BUDGET_CELLS, 18, 2, 3);
  gtm_set(GTM_IF_PIPE, 18, 0, 2);
  int fits = send(2, 300, 0, tuser(2, 18, 0, 8));
  run(20);
  CHECK(v(five_beats, GTM_V_DROP) == GTM_DROP_OVER_BUDGET, "5 beats charge 3 cells against a budget of 2");
  CHECK(v(fits, GTM_V_DROP) == 0, "5 beats fit a budget of 3 cells");

  /* A second frame in the same target cycle sees the first one's charge */
  int second = send(2, 60, 0, tuser(2, 10, 0, 8));
  run(20);
  CHECK(v(second, GTM_V_DROP) == GTM_DROP_OVER_BUDGET, "budget spent by the first frame");
  gtm_reset();
  printf("  done\n");
}

/* Regulator: earliest cycle with room */
static void case_regulator(void) {
  printf("case: regulator places frames in the earliest cycle with room\n");
  base_config(4, 10000);
  gtm_set(GTM_PORT_PE_DMIN, 3, 0, 1);
  gtm_set(GTM_PORT_PE_LOOKAHEAD, 3, 0, 3);
  gtm_set(GTM_FLOW_PORT, 1, 77, 3);
  gtm_set(GTM_FLOW_BYTES, 1, 77, 3000);
  gtm_set(GTM_FLOW_CELLS, 1, 77, 100);
  gtm_set(GTM_IF_TAG_MODE, 1, 3, 0);
  enable(3);
  run_to_ns(1002000);
  int id[10];
  for (int i = 0; i < 10; i++) {
    id[i] = send(1, 1000, 0, tuser(3, 1, 77, 9));
    run(1);
  }
  run(20);
  for (int i = 0; i < 9; i++) {
    CHECK(v(id[i], GTM_V_DROP) == 0 && v(id[i], GTM_V_TARGET_B) == 2 + i / 3, "frame %d in count %d, got %lld", i,
          2 + i / 3, v(id[i], GTM_V_TARGET_B));
  }
  CHECK(v(id[9], GTM_V_DROP) == GTM_DROP_OVER_CONTRACT, "tenth frame over contract");
  CHECK(gtm_flow_over_contract(1, 77) == 1, "over-contract count of the flow");
  int wrong = send(1, 100, 0, tuser(2, 1, 77, 9));
  run(20);
  CHECK(v(wrong, GTM_V_DROP) == GTM_DROP_FLOW_PORT || v(wrong, GTM_V_DROP) == GTM_DROP_PORT_DISABLED,
        "flow bound to port 3 sent to port 2 is dropped");
  gtm_reset();
  printf("  done\n");
}

/* Same-clock admission in pipe order, with refunds a clock later */
static void case_admission(void) {
  printf("case: same-clock reserve checks in pipe order\n");
  base_config(4, 10000);
  gtm_set(GTM_RESERVE_CELLS, 0, 0, 10);
  gtm_set(GTM_CELLS_EXACT, 0, 0, 1);
  gtm_set(GTM_IF_OFFSET, 0, 0, 1);
  gtm_set(GTM_IF_OFFSET, 1, 0, 1);
  gtm_set(GTM_IF_OFFSET, 2, 0, 1);
  gtm_set(GTM_IF_OFFSET, 3, 0, 1);
  enable(0);
  run_to_ns(1002000);
  while ((clock_now + 2 - 11) % 4 != 0) run(1);
  /* 700 bytes are 11 beats from position 0: 3 cells each */
  int id[4];
  for (int p = 0; p < 4; p++) id[p] = send(p, 700, 0, tuser(0, p, 0, 8));
  run(1);
  int next = send(0, 60, 0, tuser(0, 0, 0, 8));
  run(2);
  int after = send(1, 60, 0, tuser(0, 1, 0, 8));
  run(20);
  CHECK(v(id[0], GTM_V_CELLS) == 3, "700 bytes from position 0 take 3 cells, got %lld", v(id[0], GTM_V_CELLS));
  CHECK(v(id[0], GTM_V_DROP) == 0 && v(id[1], GTM_V_DROP) == 0 && v(id[2], GTM_V_DROP) == 0, "first three fit");
  CHECK(v(id[3], GTM_V_DROP) == GTM_DROP_RESERVE_FULL, "fourth: 9 + 3 > 10");
  CHECK(v(next, GTM_V_DROP) == GTM_DROP_RESERVE_FULL, "next clock still sees the refused 3 cells: 12 + 1 > 10");
  CHECK(v(after, GTM_V_DROP) == 0, "three clocks on both refunds are back: 9 + 1 <= 10");
  CHECK(gtm_reserve_used(0) == 10, "reserve holds 10 cells, got %lld", gtm_reserve_used(0));
  gtm_reset();
  printf("  done\n");
}

/* Boundary guard: how many 1,500-byte wire frames fit one cycle */
static void case_fit(void) {
  printf("case: cycle fit with guard and allowance\n");
  base_config(3, 2000);
  /* k = 500 is ID 2, TC 0 is d = 1 */
  enable(0);
  run_to_ns(1000100);
  int id[17];
  for (int i = 0; i < 17; i++) id[i] = send(0, 1476, 0, tuser(0, 0, 0, 8));
  run(20);
  CHECK(v(id[0], GTM_V_FIT) == 2, "fit is open until count 1 begins");
  run_to_ns(1002100);
  /* Optimistic end 120 (j + 1) from the boundary, pessimistic 210 + 120 j,
     limit 1,900 ns less one clock of drain, 1 ns and one clock of tolerance
     (6.01 ns), so the 15th frame, pessimistic end 1,890 ns, must leave */
  for (int i = 0; i < 15; i++) CHECK(v(id[i], GTM_V_FIT) == 1, "frame %d must leave, fit %lld", i, v(id[i], GTM_V_FIT));
  CHECK(v(id[15], GTM_V_FIT) == -1 && v(id[16], GTM_V_FIT) == -1, "frames 16 and 17 are left");

  /* Nothing leaves: every frame is left at the boundary and counted */
  run_to_ns(1005000);
  CHECK(gtm_drops(0, GTM_DROP_BOUNDARY) == 17, "17 left at the boundary, got %lld", gtm_drops(0, GTM_DROP_BOUNDARY));
  CHECK(gtm_errors() == 15, "the 15 that had to leave are reported, got %d", gtm_errors());
  gtm_reset();
  printf("  done\n");
}

/* Fit verdict of a frame of the given length behind fourteen 1,500-byte wire frames */
static long long fit_behind_fourteen(int length) {
  base_config(3, 2000);
  enable(0);
  run_to_ns(1000100);
  for (int i = 0; i < 14; i++) send(0, 1476, 0, tuser(0, 0, 0, 8));
  int id = send(0, length, 0, tuser(0, 0, 0, 8));
  run_to_ns(1002100);
  long long fit = v(id, GTM_V_FIT);
  gtm_reset();
  return fit;
}

/* Boundary margin: one clock of drain, with the pending head on the same room */
static void case_fit_margin(void) {
  printf("case: cycle fit within one clock of drain of the limit\n");

  /* The fourteen end by 1,770 ns at worst and the limit is 1,893.99 ns, so
     1,539 wire bytes (123.12 ns) must leave and 1,550 (124 ns) may */
  long long fit = fit_behind_fourteen(1515);
  CHECK(fit == 1, "a frame ending by 1,893.12 ns must leave, fit %lld", fit);
  fit = fit_behind_fourteen(1526);
  CHECK(fit == 0, "a frame ending by 1,894 ns may leave, fit %lld", fit);
  printf("  done\n");
}

/* Frames committed early and held start at the boundary, without the allowance */
static void case_held_start(void) {
  printf("case: held frames start at the boundary\n");
  base_config(3, 2000);
  for (int bank = 0; bank < 2; bank++) gtm_set(GTM_PORT_ALLOWANCE_NS, 0, bank, 150);
  enable(0);
  run_to_ns(1000100);
  int id[16];
  for (int i = 0; i < 16; i++) id[i] = send(0, 1476, 0, tuser(0, 0, 0, 8));
  run_to_ns(1002100);

  /* Optimistic end 120 (j + 1) ns into the cycle, limit 1,900 ns: the 15th
     frame ends at 1,800 ns and may leave, which the allowance would forbid.
     The 14th ends no later than 40 + 150 + 1,680 = 1,870 ns and must leave. */
  CHECK(v(id[13], GTM_V_FIT) == 1, "frame 14 must leave, fit %lld", v(id[13], GTM_V_FIT));
  CHECK(v(id[14], GTM_V_FIT) == 0, "frame 15 may leave, fit %lld", v(id[14], GTM_V_FIT));
  CHECK(v(id[15], GTM_V_FIT) == -1, "frame 16 is left, fit %lld", v(id[15], GTM_V_FIT));
  for (int i = 0; i < 15; i++) {
    long long start = 1002000 + 120 * i;
    CHECK(gtm_depart(id[i], 0, 0, start, start + 120, 0) == 0, "frame %d leaves back to back: %s", i, gtm_error());
  }
  run_to_ns(1005000);
  CHECK(gtm_drops(0, GTM_DROP_BOUNDARY) == 1, "one left at the boundary, got %lld", gtm_drops(0, GTM_DROP_BOUNDARY));
  CHECK(gtm_errors() == 0, "no error, got %d: %s", gtm_errors(), gtm_error());
  gtm_reset();
  printf("  done\n");
}

/* A MAC that holds a first beat back while its wire is idle delays the rest of the cycle */
static void case_mac_wait(void) {
  printf("case: MAC waits in front of the last DetNet frames of a cycle\n");
  base_config(3, 2000);
  enable(0);
  run_to_ns(1000100);
  int id[15];
  for (int i = 0; i < 14; i++) id[i] = send(0, 1476, 0, tuser(0, 0, 0, 8));
  id[14] = send(0, 60, 0, tuser(0, 0, 0, 8));
  run_to_ns(1002100);
  for (int i = 0; i < 15; i++) CHECK(v(id[i], GTM_V_FIT) == 1, "frame %d must leave, fit %lld", i, v(id[i], GTM_V_FIT));

  /* Thirteen frames back to back, then 120 clocks of waits from the moment the wire is idle */
  for (int i = 0; i < 13; i++) {
    long long start = 1002000 + 120 * i;
    CHECK(gtm_depart(id[i], 0, 0, start, start + 120, 0) == 0, "frame %d leaves: %s", i, gtm_error());
  }
  run_to_ns(1003560);
  for (int i = 0; i < 130; i++) {
    gtm_mac_wait(0);
    run(1);
  }
  CHECK(gtm_mac_waits(0) == 130, "130 waits counted, got %lld", gtm_mac_waits(0));

  /* From 1,003,887.5 ns the last long frame ends at 1,004,007.5 ns at best,
     past the boundary, so it is dropped at departure. The short frame behind
     it ends by 1,003,894.2 ns at best, before the limit of 1,003,900 ns, and
     by 2,081.7 ns into the cycle at worst with 325 ns of waits, so it may go
     either way. */
  CHECK(v(id[13], GTM_V_FIT) == -1, "frame 14 cannot leave, fit %lld", v(id[13], GTM_V_FIT));
  CHECK(v(id[14], GTM_V_FIT) == 0, "the short frame may leave, fit %lld", v(id[14], GTM_V_FIT));
  CHECK(gtm_depart(id[14], 0, 0, 1003888, 1003895, 0) == 0, "short frame leaves: %s", gtm_error());
  run_to_ns(1005000);
  CHECK(gtm_drops(0, GTM_DROP_BOUNDARY) == 1, "one left at the boundary, got %lld", gtm_drops(0, GTM_DROP_BOUNDARY));
  CHECK(gtm_errors() == 0, "no error, got %d: %s", gtm_errors(), gtm_error());
  gtm_reset();
  printf("  done\n");
}

/* Parser: MPLS depth and DSCP */
static void case_parse(void) {
  printf("case: tag at MPLS depth and in DSCP\n");
  base_config(8, 10000);
  gtm_set(GTM_IF_TAG_MODE, 0, 0, 2);
  gtm_set(GTM_IF_TAG_MODE, 4, 0, 4);
  gtm_set(GTM_PORT_DSCP_TO_CYCLE, 0, 0 << 8 | 0x13, 8 | 5);
  gtm_set(GTM_PORT_CYCLE_TO_DSCP, 0, 0 << 8 | 5, 0x17);
  enable(0);
  run_to_ns(1001000);
  int tc3[3] = {1, 2, 5};
  mpls_frame(100, 3, tc3);
  int deep = gtm_frame(0, clock_now + 1, clock_now, tuser(0, 0, 0, 8), 0);
  mpls_frame(100, 2, tc3);
  int shallow = gtm_frame(0, clock_now + 1, clock_now, tuser(0, 0, 0, 8), 0);
  ipv4_frame(100, 0x13);
  int ip = gtm_frame(0, clock_now + 1, clock_now, tuser(0, 4, 0, 8), 0);
  ipv4_frame(100, 0x14);
  int unmapped = gtm_frame(0, clock_now + 1, clock_now, tuser(0, 4, 0, 8), 0);
  mpls_frame(59, 1, tc3);
  int runt = gtm_frame(0, clock_now + 1, clock_now, tuser(0, 0, 0, 8), 0);
  mpls_frame(100, 1, tc3);
  int keep = gtm_frame(0, clock_now + 1, clock_now, tuser(0, 0, 0, 8), 1);
  mpls_frame(100, 1, tc3);
  int cls = gtm_frame(0, clock_now + 1, clock_now, tuser(0, 0, 0, 12), 0);
  run(20);
  CHECK(v(deep, GTM_V_IN_CYCLE) == 5 && v(deep, GTM_V_DROP) == 0, "depth 2 TC 5 read");
  CHECK(v(deep, GTM_V_QUEUE) == 5, "offset 0 keeps cycle 5");
  CHECK(v(shallow, GTM_V_DROP) == GTM_DROP_NO_TAG, "two labels have no depth 2");
  CHECK(v(ip, GTM_V_IN_CYCLE) == 5 && v(ip, GTM_V_DROP) == 0, "DSCP 0x13 maps to cycle 5");
  CHECK(v(ip, GTM_V_EXPECT_KIND) == 2 && v(ip, GTM_V_EXPECT_VALUE) == 0x17, "DSCP of cycle 5 written on egress");
  CHECK(v(unmapped, GTM_V_DROP) == GTM_DROP_NO_TAG, "unmapped DSCP has no tag");
  CHECK(v(runt, GTM_V_DROP) == GTM_DROP_RUNT, "59 bytes is a runt");
  CHECK(v(keep, GTM_V_DROP) == GTM_DROP_BAD_KEEP, "bad tkeep");
  CHECK(v(cls, GTM_V_DROP) == GTM_DROP_BAD_CLASS, "class 12");
  gtm_reset();
  printf("  done\n");
}

/* Best-effort class threshold against free shared cells */
static void case_threshold(void) {
  printf("case: best-effort class threshold\n");
  base_config(8, 10000);
  gtm_set(GTM_SHARED_CELLS, 0, 0, 4000);
  gtm_set(GTM_ALPHA_LOG2, 2, 0, 1); /* alpha 1/32 */
  enable(0);
  run_to_ns(1001000);
  int id[8];
  /* 9,212 bytes are 144 beats: 36 to 37 cells, charged 37 */
  for (int i = 0; i < 4; i++) {
    id[i] = send(0, 9212, 0, tuser(0, 0, 0, 2));
    run(3);
  }
  run(20);
  /* Used u before each: admit while u + 37 <= floor((4000 - u) / 32) */
  CHECK(v(id[0], GTM_V_DROP) == 0, "0 + 37 <= 125");
  CHECK(v(id[1], GTM_V_DROP) == 0, "37 + 37 <= 123");
  CHECK(v(id[2], GTM_V_DROP) == 0, "74 + 37 <= 122");
  CHECK(v(id[3], GTM_V_DROP) == GTM_DROP_CLASS_THRESHOLD, "111 + 37 > 121");
  CHECK(gtm_shared_used() == 111, "shared holds 111 cells");
  gtm_reset();
  printf("  done\n");
}

/* PTP steps of half a cycle. The outcome of a step takes effect 79 clocks
   after it, and the old schedule keeps counting meanwhile. */
static void case_step(void) {
  printf("case: PTP steps of half a cycle\n");
  base_config(4, 10000);
  enable(0);
  run_to_ns(1003000);
  step(5000);
  run(10);
  step(-5000);
  run(80);
  CHECK(gtm_bcount(0) == 1, "two steps that cancel inside the derivation keep count 1");
  run_to_ns(1007000);
  step(5000);
  CHECK(gtm_bcount(0) == 1, "the old schedule holds count 1 until the outcome");
  run(80);
  CHECK(gtm_bcount(0) == 2 && gtm_cycle_id(0) == 1, "forward step over a boundary issues it");
  run(10);
  step(-5000);
  run(80);
  CHECK(gtm_bcount(0) == 2, "back over the boundary stretches, count stays 2");
  run_to_ns(1010000);
  CHECK(gtm_bcount(0) == 2, "stretched cycle does not repeat the boundary at 1,010,000");
  run_to_ns(1020000);
  CHECK(gtm_bcount(0) == 3 && gtm_cycle_id(0) == 2, "next boundary at 1,020,000");

  /* A backward step 40 ns before a boundary: the old schedule issues the
     boundary 40 ns later, and the outcome stretches the new cycle to the
     grid boundary after it in the new time */
  run_to_ns(1029960);
  step(-5000);
  run(20);
  CHECK(gtm_bcount(0) == 4, "the old schedule issues count 4, got %lld", gtm_bcount(0));
  run(80);
  CHECK(gtm_bcount(0) == 4 && gtm_cycle_id(0) == 3, "the outcome keeps count 4");
  run_to_ns(1030500);
  CHECK(gtm_bcount(0) == 4, "count 4 runs past 1,030,000 in the new time");
  run_to_ns(1040000);
  CHECK(gtm_bcount(0) == 5, "count 5 at 1,040,000, got %lld", gtm_bcount(0));
  step(100000);
  run(80);
  CHECK(gtm_bcount(0) == 6 && gtm_resyncs(0) == 1, "a step of 10 cycles resynchronizes, count + 1");
  CHECK(gtm_cycle_id(0) == (114 % 4), "ID from the new time, got %d", gtm_cycle_id(0));
  gtm_reset();
  printf("  done\n");
}

/* Worked cases of the egress page, PTP steps: a step of 100 ns forward and
   then back on u-3 with 600-byte early frames released ahead. The frame on
   the wire leaves whole in the cycle it was released for. */
static void case_step_released(void) {
  printf("case: PTP steps on u-3 with early frames released ahead\n");
  base_config(4, 10000);
  gtm_set(GTM_IF_OFFSET, 0, 0, 1);
  enable(0);

  /* Count 1 is k = 100, ID 0. TC 0 maps to ID 1, count 2 from 1,010,000 */
  run_to_ns(1005000);
  int a = send(0, 600, 0, tuser(0, 0, 0, 8));
  int b = send(0, 600, 0, tuser(0, 0, 0, 8));
  int c = send(0, 600, 0, tuser(0, 0, 0, 8));
  run(20);
  CHECK(v(a, GTM_V_TARGET_B) == 2 && v(c, GTM_V_TARGET_B) == 2, "early frames for count 2");
  while (time_ns + 8 < 1010000) run(1);
  step(100);
  long long u = -1;
  while (u < 0) {
    run(1);
    if (gtm_bcount(0) == 2) u = clock_now;
  }
  CHECK(gtm_boundary_ns(0, 2) >= 1010090 && gtm_boundary_ns(0, 2) <= 1010110,
        "count 2 raised on the old schedule, 100 ns past the boundary, at %lld", gtm_boundary_ns(0, 2));
  run(30);

  /* The first frame's first beat went to the MAC on u, the second right behind it */
  CHECK(gtm_depart(a, 0, u, gtm_boundary_ns(0, 2), gtm_boundary_ns(0, 2) + 50, 1) != 0,
        "an abort of a frame released ahead and inside its cycle is caught");
  CHECK(strstr(gtm_error(), "released ahead") != NULL, "caught as released ahead: %s", gtm_error());
  CHECK(gtm_depart(b, 0, u + 10, gtm_boundary_ns(0, 2) + 50, gtm_boundary_ns(0, 2) + 100, 0) == 0,
        "the second released frame leaves whole: %s", gtm_error());
  int errors = gtm_errors();

  /* The third took the late release and leaves as a frame of count 2 */
  run(40);
  CHECK(gtm_depart(c, 0, u + 40, gtm_boundary_ns(0, 2) + 150, gtm_boundary_ns(0, 2) + 200, 0) == 0,
        "the late-released frame leaves: %s", gtm_error());
  CHECK(gtm_sent_frames(0, 0) == 2, "two DetNet frames sent, got %lld", gtm_sent_frames(0, 0));

  /* Back by 100 ns on u-3 of count 3: the released frames start before the
     boundary of the new time base and belong to count 3 */
  run(100);
  run_to_ns(1014000);
  int d = send(0, 600, 1, tuser(0, 0, 0, 8));
  int e = send(0, 600, 1, tuser(0, 0, 0, 8));
  run(20);
  CHECK(v(d, GTM_V_TARGET_B) == 3 && v(e, GTM_V_TARGET_B) == 3, "early frames for count 3");
  while (time_ns + 8 < 1020000) run(1);
  step(-100);
  u = -1;
  while (u < 0) {
    run(1);
    if (gtm_bcount(0) == 3) u = clock_now;
  }
  CHECK(gtm_boundary_ns(0, 3) < 1020000, "count 3 raised on the old schedule before 1,020,000 of the new time, at %lld",
        gtm_boundary_ns(0, 3));
  run(30);
  CHECK(gtm_depart(d, 0, u, gtm_boundary_ns(0, 3), gtm_boundary_ns(0, 3) + 50, 0) == 0,
        "the released frame leaves before the boundary of the new time base: %s", gtm_error());
  CHECK(gtm_depart(e, 0, u + 10, gtm_boundary_ns(0, 3) + 50, gtm_boundary_ns(0, 3) + 100, 0) == 0,
        "the second released frame leaves: %s", gtm_error());
  CHECK(gtm_errors() == errors, "no other error: %s", gtm_error());
  CHECK(gtm_sent_frames(0, 0) == 4, "four DetNet frames sent, got %lld", gtm_sent_frames(0, 0));

  /* Forward by 9,500 ns on u-3 of count 4: 9,000-byte frames released ahead
     no longer fit the cycle, which ends 500 ns after u, so they are aborted */
  run(200);
  run_to_ns(1024000);
  int g = send(0, 9000, 2, tuser(0, 0, 0, 8));
  int h = send(0, 9000, 2, tuser(0, 0, 0, 8));
  run(200);
  CHECK(v(g, GTM_V_TARGET_B) == 4 && v(h, GTM_V_TARGET_B) == 4, "early frames for count 4");
  while (time_ns + 8 < 1030000) run(1);
  step(9500);
  u = -1;
  while (u < 0) {
    run(1);
    if (gtm_bcount(0) == 4) u = clock_now;
  }
  run(100);
  long long begun = gtm_boundary_ns(0, 4);
  CHECK(gtm_depart(g, 0, u, begun, begun + 722, 1) == 0, "an abort past the shortened cycle is accepted: %s",
        gtm_error());
  CHECK(gtm_depart(h, 0, u + 5, begun, begun + 722, 0) != 0 && strstr(gtm_error(), "left whole") != NULL,
        "a released frame left whole past its shortened cycle is caught: %s", gtm_error());
  gtm_reset();
  printf("  done\n");
}

/* N changed from 4 to 5 at a swap where both sequences restart at 0 */
static void case_swap(void) {
  printf("case: N from 4 to 5 at a swap\n");
  base_config(4, 10000);
  gtm_set(GTM_PORT_N, 0, 1, 5);
  enable(0);
  /* k = 100, ID 0; count 4 is k = 104, ID 0 in both grids only if k mod 5 = 0: 105 */
  run_to_ns(1001000);
  CHECK(gtm_cycle_id(0) == 0, "start at ID 0");
  gtm_set(GTM_SWAP_ARM, 0, 0, 6);
  run_to_ns(1050500);
  CHECK(gtm_bcount(0) == 6, "count 6 after five boundaries, got %lld", gtm_bcount(0));
  CHECK(gtm_cycle_id(0) == 0, "k = 105 is ID 0 in the new grid, got %d", gtm_cycle_id(0));
  run_to_ns(1060500);
  CHECK(gtm_cycle_id(0) == 1, "next ID 1");
  run_to_ns(1100500);
  CHECK(gtm_cycle_id(0) == 0 && gtm_bcount(0) == 11, "five cycles later ID 0 again, count 11");
  gtm_reset();
  printf("  done\n");
}

/* Length-only charges: one cell for a short frame, ceil((beats + 3) / 4) for a long one */
static void case_length_charge(void) {
  printf("case: budgets, contracts and accounts charged by length\n");
  base_config(4, 10000);
  gtm_set(GTM_CHARGE_BY_LENGTH, 0, 0, 1);
  gtm_set(GTM_SHORT_ONE_CELL, 0, 0, 1);
  gtm_set(GTM_CELLS_EXACT, 0, 0, 1);
  gtm_set(GTM_IF_OFFSET, 0, 0, 1);
  gtm_set(GTM_IF_OFFSET, 4, 0, 1);
  gtm_set(GTM_IF_BUDGET_CELLS, 4, 0, 2);
  enable(0);
  run_to_ns(1002000);

  /* Three beats at every head position: stored in one cell, charged one */
  int shorts[4];
  for (int k = 0; k < 4; k++) {
    shorts[k] = send(0, 129, 0, tuser(0, 0, 0, 8));
    run(1);
  }
  run(20);
  for (int k = 0; k < 4; k++)
    CHECK(v(shorts[k], GTM_V_CELLS) == 1 && v(shorts[k], GTM_V_CHARGE) == 1,
          "three beats hold and are charged one cell, got %lld and %lld", v(shorts[k], GTM_V_CELLS),
          v(shorts[k], GTM_V_CHARGE));
  CHECK(gtm_reserve_used(0) == 4, "reserve holds 4 cells, got %lld", gtm_reserve_used(0));

  /* Four beats take one or two cells by position and are always charged two */
  while ((clock_now + 2 - 4) % 4 != 0) run(1);
  int at_zero = send(0, 256, 0, tuser(0, 0, 0, 8));
  run(1);
  int at_one = send(0, 256, 0, tuser(0, 0, 0, 8));
  run(20);
  CHECK(v(at_zero, GTM_V_CELLS) == 1 && v(at_one, GTM_V_CELLS) == 2, "256 bytes from positions 0 and 1 hold 1 and 2 "
        "cells, got %lld and %lld", v(at_zero, GTM_V_CELLS), v(at_one, GTM_V_CELLS));
  CHECK(v(at_zero, GTM_V_CHARGE) == 2 && v(at_one, GTM_V_CHARGE) == 2, "both charged 2");
  CHECK(gtm_reserve_used(0) == 8, "reserve holds 4 + 2 + 2 cells, got %lld", gtm_reserve_used(0));
  CHECK(gtm_occupancy(GTM_OCC_QUEUED, 0) == 7, "buffer holds 4 + 1 + 2 cells, got %lld",
        gtm_occupancy(GTM_OCC_QUEUED, 0));

  /* Five beats are charged ceil(8 / 4) = 2, so a two-cell budget takes one */
  int five = send(0, 300, 0, tuser(0, 4, 0, 8));
  run(1);
  int over = send(0, 60, 0, tuser(0, 4, 0, 8));
  run(20);
  CHECK(v(five, GTM_V_DROP) == 0 && v(five, GTM_V_CHARGE) == 2, "5 beats fit a budget of 2 cells");
  CHECK(v(over, GTM_V_DROP) == GTM_DROP_OVER_BUDGET, "a further frame is over the cell budget");

  /* A 9,212-byte frame is 144 beats, charged 37 cells */
  int jumbo = send(0, 9212, 0, tuser(0, 0, 0, 8));
  run(20);
  CHECK(v(jumbo, GTM_V_CHARGE) == 37, "144 beats charged 37, got %lld", v(jumbo, GTM_V_CHARGE));
  CHECK(gtm_check_accounts() == 0, "accounts agree with the frames: %s", gtm_error());
  gtm_reset();
  printf("  done\n");
}

/* A flow at exactly its contract in 256-byte frames at every head position */
static void case_contract_phase(void) {
  printf("case: flow at exactly its contract in 256-byte frames\n");
  base_config(4, 10000);
  gtm_set(GTM_CHARGE_BY_LENGTH, 0, 0, 1);
  gtm_set(GTM_CELLS_EXACT, 0, 0, 1);
  gtm_set(GTM_PORT_PE_DMIN, 1, 0, 1);
  gtm_set(GTM_PORT_PE_LOOKAHEAD, 1, 0, 1);
  gtm_set(GTM_FLOW_PORT, 2, 5, 1);
  gtm_set(GTM_FLOW_BYTES, 2, 5, 16 * 256);
  gtm_set(GTM_FLOW_CELLS, 2, 5, 16 * 2);
  enable(1);
  run_to_ns(1002000);
  int id[17];
  for (int i = 0; i < 17; i++) {
    id[i] = send(2, 256, 0, tuser(1, 2, 5, 9));
    run(1 + i % 4);
  }
  run(20);
  for (int i = 0; i < 16; i++)
    CHECK(v(id[i], GTM_V_DROP) == 0 && v(id[i], GTM_V_TARGET_B) == 2, "frame %d in count 2, got drop %lld count %lld",
          i, v(id[i], GTM_V_DROP), v(id[i], GTM_V_TARGET_B));
  CHECK(v(id[16], GTM_V_DROP) == GTM_DROP_OVER_CONTRACT, "the 17th frame is over the contract with no look-ahead");
  gtm_reset();
  printf("  done\n");
}

/* Over-contract counters per (pipe, flow): only reason 8 counts, by pipe and
   flow, through a binding write, and open at a boundary the block may see late */
static void case_flow_counters(void) {
  printf("case: over-contract counters per flow\n");
  base_config(4, 10000);
  gtm_set(GTM_PORT_PE_DMIN, 1, 0, 1);
  gtm_set(GTM_PORT_PE_LOOKAHEAD, 1, 0, 2);
  gtm_set(GTM_FLOW_PORT, 2, 1023, 1);
  gtm_set(GTM_FLOW_BYTES, 2, 1023, 1000);
  gtm_set(GTM_FLOW_CELLS, 2, 1023, 100);
  gtm_set(GTM_FLOW_PORT, 2, 4, 1);
  gtm_set(GTM_FLOW_BYTES, 2, 4, 1000);
  gtm_set(GTM_FLOW_CELLS, 2, 4, 100);
  enable(0);
  enable(1);
  enable(2);
  run_to_ns(1002000);

  /* Nine 500-byte frames fill counts 2 and 3 with two each, five are over */
  int id[9];
  for (int i = 0; i < 9; i++) {
    id[i] = send(2, 500, 0, tuser(1, 2, 1023, 9));
    run(1);
  }
  int within = send(2, 500, 0, tuser(1, 2, 4, 9));
  run(20);
  for (int i = 0; i < 4; i++)
    CHECK(v(id[i], GTM_V_DROP) == 0 && v(id[i], GTM_V_TARGET_B) == 2 + i / 2, "frame %d in count %d, got %lld", i,
          2 + i / 2, v(id[i], GTM_V_TARGET_B));
  for (int i = 4; i < 9; i++)
    CHECK(v(id[i], GTM_V_DROP) == GTM_DROP_OVER_CONTRACT, "frame %d over contract, got %lld", i,
          v(id[i], GTM_V_DROP));
  CHECK(v(within, GTM_V_DROP) == 0, "the other flow of the pipe is placed");
  CHECK(gtm_flow_over_contract(2, 1023) == 5, "flow 1023 of pipe 2 counts 5, got %lld", gtm_flow_over_contract(2, 1023));
  CHECK(gtm_flow_over_contract(2, 4) == 0, "flow 4 of pipe 2 counts 0");
  CHECK(gtm_flow_over_contract(0, 1023) == 0 && gtm_flow_over_contract(3, 1023) == 0,
        "the same flow index on other pipes counts 0");

  /* Flow port drops are counted by port only */
  for (int i = 0; i < 3; i++) {
    send(2, 500, 0, tuser(2, 2, 1023, 9));
    run(1);
  }
  run(20);
  CHECK(gtm_drops(2, GTM_DROP_FLOW_PORT) == 3, "three flow port drops on port 2");
  CHECK(gtm_flow_over_contract(2, 1023) == 5, "flow port drops leave the flow's counter at 5");

  /* An unprogrammed flow is bound to port 0 with contracts of 0 */
  int unset = send(0, 60, 0, tuser(0, 0, 1023, 9));
  run(20);
  CHECK(v(unset, GTM_V_DROP) == GTM_DROP_OVER_CONTRACT, "a frame of an unprogrammed flow is over contract");
  CHECK(gtm_flow_over_contract(0, 1023) == 1 && gtm_flow_over_contract(2, 1023) == 5,
        "counted for flow 1023 of pipe 0 alone");

  /* A binding write keeps the counter */
  gtm_set(GTM_FLOW_PORT, 2, 1023, 1);
  CHECK(gtm_flow_over_contract(2, 1023) == 5, "a binding write keeps the counter");
  CHECK(gtm_drops(1, GTM_DROP_OVER_CONTRACT) == 5 && gtm_drops(0, GTM_DROP_OVER_CONTRACT) == 1,
        "the port counters of reason 8 sum the flows of each port");
  CHECK(gtm_flow_over_open(2, 1023) == 0, "nothing open away from a boundary");
  CHECK(gtm_flow_over_contract(4, 0) == -1 && gtm_flow_over_contract(0, GTM_FLOWS) == -1, "out of range reads -1");

  /* In the layout build the flow index keeps its low 7 bits */
  gtm_reset();
  CHECK(gtm_flow_over_contract(2, 1023) == 0, "a reset clears the counters");
  base_config(4, 10000);
  gtm_set(GTM_BUILD_FLOWS, 0, 0, 128);
  enable(0);
  run_to_ns(1002000);
  send(3, 60, 0, tuser(0, 3, 1023, 9));
  run(20);
  CHECK(gtm_flow_over_contract(3, 127) == 1 && gtm_flow_over_contract(3, 1023) == 0,
        "flow 1023 of a 128-flow build counts as flow 127");

  /* A frame decided while the block may still see the old cycle: the old
     count is full, the new one has room, so the counter is open by one */
  gtm_reset();
  base_config(4, 10000);
  gtm_set(GTM_PUBLISH_MIN, 0, 0, 8);
  gtm_set(GTM_PUBLISH_MAX, 0, 0, 20);
  gtm_set(GTM_PORT_PE_DMIN, 1, 0, 0);
  gtm_set(GTM_PORT_PE_LOOKAHEAD, 1, 0, 0);
  gtm_set(GTM_FLOW_PORT, 1, 9, 1);
  gtm_set(GTM_FLOW_BYTES, 1, 9, 1000);
  gtm_set(GTM_FLOW_CELLS, 1, 9, 100);
  enable(1);
  run_to_ns(1012000);
  int fills = send(1, 1000, 0, tuser(1, 1, 9, 9));
  run(20);
  long long b = gtm_bcount(1);
  while (gtm_bcount(1) == b) run(1);
  run(8);
  int late = send(1, 1000, 0, tuser(1, 1, 9, 9));
  run(20);
  CHECK(v(fills, GTM_V_DROP) == 0 && v(fills, GTM_V_TARGET_B) == b, "the first frame fills count %lld", b);
  CHECK(v(late, GTM_V_AMBIGUOUS) == 1 && v(late, GTM_V_DROP) == 0 &&
            v(late, GTM_V_ALT_DROP) == GTM_DROP_OVER_CONTRACT,
        "the second is placed in the new count or over contract in the old, got drop %lld alt %lld",
        v(late, GTM_V_DROP), v(late, GTM_V_ALT_DROP));
  CHECK(gtm_flow_over_contract(1, 9) == 0 && gtm_flow_over_open(1, 9) == 1, "counter 0, open by 1, got %lld and %lld",
        gtm_flow_over_contract(1, 9), gtm_flow_over_open(1, 9));
  gtm_depart(late, 1, clock_now, time_ns, time_ns + 100, 0);
  CHECK(gtm_flow_over_open(1, 9) == 0 && gtm_flow_over_contract(1, 9) == 0, "its departure settles the counter at 0");
  gtm_reset();
  printf("  done\n");
}

/* Charge at the check, enqueue LAT_ENQUEUE = 96 clocks after the last beat */
static void case_enqueue_lag(void) {
  printf("case: admission 8 clocks and enqueue 96 clocks after the last beat\n");
  base_config(4, 10000);
  gtm_set(GTM_CHARGE_BY_LENGTH, 0, 0, 1);
  gtm_set(GTM_SHORT_ONE_CELL, 0, 0, 1);
  gtm_set(GTM_ENQUEUE_LAG, 0, 0, 96);
  gtm_set(GTM_IF_OFFSET, 0, 0, 1);
  gtm_set(GTM_RESERVE_CELLS, 0, 0, 3);
  enable(0);
  run_to_ns(1002000);
  long long last = clock_now + 1;
  int id = send(0, 60, 0, tuser(0, 0, 0, 8));
  while (clock_now < last + 8) run(1);
  CHECK(v(id, GTM_V_DROP) == 0 && gtm_reserve_used(0) == 1, "admitted and charged 8 clocks on");
  CHECK(gtm_occupancy(GTM_OCC_QUEUED, 0) == 0 && gtm_occupancy(GTM_OCC_IN_FLIGHT, 0) == 1,
        "in flight, not queued, until the enqueue");
  CHECK(gtm_check_accounts() == 0, "accounts agree while the frame waits: %s", gtm_error());
  while (clock_now < last + 95) run(1);
  CHECK(gtm_occupancy(GTM_OCC_QUEUED, 0) == 0, "not queued 95 clocks on");
  int errors = gtm_errors();
  CHECK(gtm_depart(id, 0, 0, time_ns, time_ns + 10, 0) != 0 && gtm_errors() == errors + 1,
        "a departure before the enqueue is an error");

  /* A 256-byte frame is charged 2 and may hold 1 once enqueued, so a later
     check against a 3-cell reserve may go either way */
  gtm_reset();
  base_config(4, 10000);
  gtm_set(GTM_CHARGE_BY_LENGTH, 0, 0, 1);
  gtm_set(GTM_SHORT_ONE_CELL, 0, 0, 1);
  gtm_set(GTM_ENQUEUE_LAG, 0, 0, 96);
  gtm_set(GTM_IF_OFFSET, 0, 0, 1);
  gtm_set(GTM_RESERVE_CELLS, 0, 0, 3);
  enable(0);
  run_to_ns(1002000);
  int first = send(0, 256, 0, tuser(0, 0, 0, 8));
  run(20);
  int before = send(0, 129, 0, tuser(0, 0, 0, 8));
  int before2 = send(1, 60, 0, tuser(0, 1, 0, 8));
  run(100);
  int after = send(0, 60, 0, tuser(0, 0, 0, 8));
  run(20);
  CHECK(v(first, GTM_V_DROP) == 0 && v(first, GTM_V_CHARGE) == 2, "256 bytes charged 2");
  CHECK(v(before, GTM_V_DROP) == 0 && v(before, GTM_V_AMBIGUOUS) == 0, "2 + 1 <= 3 before the enqueue");
  CHECK(v(before2, GTM_V_DROP) == GTM_DROP_RESERVE_FULL && v(before2, GTM_V_AMBIGUOUS) == 0,
        "3 + 1 > 3 is refused for certain before the enqueue");
  CHECK(v(after, GTM_V_AMBIGUOUS) == 1, "after the enqueue the 256-byte frame may hold one cell");
  gtm_reset();
  printf("  done\n");
}

/* Occupancy: free, queued and in flight add up to the buffer */
static void case_occupancy(void) {
  printf("case: occupancy through admission, departure and release\n");
  base_config(4, 10000);
  gtm_set(GTM_CELLS_EXACT, 0, 0, 1);
  gtm_set(GTM_IF_OFFSET, 0, 0, 1);
  gtm_set(GTM_RELEASE_DELAY, 0, 0, 16);
  enable(0);
  enable(2);
  run_to_ns(1001000);
  while ((clock_now + 2 - 11) % 4 != 0) run(1);
  int detnet = send(0, 700, 0, tuser(0, 0, 0, 8));
  int best = send(1, 700, 0, tuser(2, 1, 0, 3));
  CHECK(gtm_occupancy(GTM_OCC_IN_FLIGHT, -1) == 6, "both in flight before their decisions, got %lld",
        gtm_occupancy(GTM_OCC_IN_FLIGHT, -1));
  run(20);
  CHECK(gtm_occupancy(GTM_OCC_RESERVE, 0) == 3 && gtm_occupancy(GTM_OCC_SHARED, 2) == 3, "3 cells in the reserve of "
        "port 0 and 3 shared for port 2");
  CHECK(gtm_occupancy(GTM_OCC_QUEUED, -1) == 6 && gtm_occupancy(GTM_OCC_IN_FLIGHT, -1) == 0, "6 queued, none in flight");
  CHECK(gtm_occupancy(GTM_OCC_FREE, -1) + 6 == gtm_occupancy(GTM_OCC_TOTAL, -1), "free is the rest");
  CHECK(gtm_check_accounts() == 0, "accounts agree with the frames: %s", gtm_error());
  CHECK(gtm_depart(best, 2, 0, time_ns, time_ns + 60, 0) == 0, "best effort leaves: %s", gtm_error());
  CHECK(gtm_occupancy(GTM_OCC_SHARED, 2) == 0 && gtm_occupancy(GTM_OCC_IN_FLIGHT, 2) == 3,
        "the departed frame's cells are in flight until the release delay ends");
  run(16);
  CHECK(gtm_occupancy(GTM_OCC_IN_FLIGHT, -1) == 0 && gtm_occupancy(GTM_OCC_QUEUED, -1) == 3, "only DetNet held");
  run_to_ns(1040000);
  CHECK(v(detnet, GTM_V_FATE) == 2, "DetNet frame left at its boundary");
  run(20);
  CHECK(gtm_occupancy(GTM_OCC_FREE, -1) == gtm_occupancy(GTM_OCC_TOTAL, -1), "every cell free at the end");
  CHECK(gtm_check_accounts() == 0, "accounts agree at the end: %s", gtm_error());

  /* An open best-effort admission that never left was refused */
  gtm_set(GTM_BE_OPEN, 0, 0, 1);
  int open = send(1, 700, 0, tuser(2, 1, 0, 3));
  run(20);
  CHECK(v(open, GTM_V_AMBIGUOUS) == 1 && gtm_occupancy(GTM_OCC_SHARED, 2) == v(open, GTM_V_CELLS),
        "open admission held as queued");
  CHECK(gtm_finish(clock_now) == 0, "nothing certain is missing: %s", gtm_error());
  CHECK(v(open, GTM_V_DROP) != 0 && gtm_occupancy(GTM_OCC_QUEUED, -1) == 0 && gtm_occupancy(GTM_OCC_SHARED, 2) == 0,
        "taken as refused at the end");
  CHECK(gtm_check_accounts() == 0, "accounts agree after the finish: %s", gtm_error());
  gtm_reset();
  printf("  done\n");
}

/* DWRR replay: sends of two backlogged classes with quanta of 1,000 bytes */
static int dwrr_run(const int *order, int count) {
  int id[2][8];
  int used[2] = {0, 0};
  base_config(4, 10000);
  for (int c = 0; c < 8; c++) gtm_set(GTM_PORT_QUANTUM, 0, c, 1000);
  enable(0);
  run_to_ns(1001000);
  for (int i = 0; i < 8; i++) {
    id[0][i] = send(0, 500, 0, tuser(0, 0, 0, 0));
    id[1][i] = send(1, 500, 0, tuser(0, 1, 0, 1));
    run(1);
  }
  run(1000);
  for (int k = 0; k < count; k++) {
    int c = order[k];
    CHECK(gtm_depart(id[c][used[c]++], 0, clock_now, time_ns, time_ns + 50, 0) == 0, "departure: %s", gtm_error());
    run(20);
  }
  return gtm_dwrr_replay(0);
}

static void case_dwrr(void) {
  printf("case: DWRR replay of two backlogged classes\n");
  static const int good[8] = {0, 0, 1, 1, 0, 0, 1, 1};
  static const int early[4] = {0, 1, 0, 1};
  static const int again[5] = {0, 0, 1, 1, 1};
  CHECK(dwrr_run(good, 8) == 0, "two frames a turn for each class: %s", gtm_error());
  CHECK(gtm_dwrr_checks() > 0, "the replay checked the classes passed over");
  CHECK(gtm_be_empty(0, 0, clock_now - 150, clock_now - 30, 0) == 0, "class 0 never empty while it sends");
  CHECK(gtm_be_empty(0, 2, clock_now - 150, clock_now - 30, 0) == 1 &&
        gtm_be_empty(0, 2, clock_now - 150, clock_now - 30, 1) == 121, "class 2 empty all along");
  CHECK(gtm_be_empty(0, 0, clock_now - 150, clock_now - 30, 2) >= gtm_be_empty(0, 0, clock_now - 150, clock_now - 30, 0),
        "at least as many stretches may have been empty as surely were");
  CHECK(dwrr_run(early, 4) > 0, "class 0 still within its deficit when class 1 sends is caught");
  CHECK(dwrr_run(again, 5) > 0, "a new turn for class 1 past an eligible class 0 is caught");
  gtm_reset();
  printf("  done\n");
}

/* DWRR replay with a quantum below the frame: class 0 (quantum 300) takes
   turns without a send between the sends of class 1 (quantum 1,000), with
   500-byte frames */
static int dwrr_short_run(const int *order, int count) {
  int id[2][12];
  int used[2] = {0, 0};
  base_config(4, 10000);
  gtm_set(GTM_PORT_QUANTUM, 0, 0, 300);
  for (int c = 1; c < 8; c++) gtm_set(GTM_PORT_QUANTUM, 0, c, 1000);
  enable(0);
  run_to_ns(1001000);
  for (int i = 0; i < 12; i++) {
    id[0][i] = send(0, 500, 0, tuser(0, 0, 0, 0));
    id[1][i] = send(1, 500, 0, tuser(0, 1, 0, 1));
    run(1);
  }
  run(1000);
  for (int k = 0; k < count; k++) {
    int c = order[k];
    CHECK(gtm_depart(id[c][used[c]++], 0, clock_now, time_ns, time_ns + 50, 0) == 0, "departure: %s", gtm_error());
    run(20);
  }
  return gtm_dwrr_replay(0);
}

static void case_dwrr_short(void) {
  printf("case: DWRR replay with a quantum below the frame length\n");
  static const int good[11] = {1, 1, 0, 1, 1, 1, 1, 0, 1, 1, 0};
  static const int twice[4] = {1, 1, 0, 0};
  static const int early[2] = {0, 1};
  CHECK(dwrr_short_run(good, 11) == 0, "turns of class 0 without a send: %s", gtm_error());
  CHECK(gtm_dwrr_checks() > 0, "the replay checked the classes walked past");
  CHECK(dwrr_short_run(twice, 4) > 0, "class 0 sending past its deficit is caught");
  CHECK(dwrr_short_run(early, 2) > 0, "class 0 sending on its first turn is caught");
  gtm_reset();
  printf("  done\n");
}

/* DWRR replay near the end of a cycle, where only the heads of one decision
   can be judged against each other: every frame is 500 bytes, class 1 has
   quantum quantum_1 and the others 1,000 bytes */
static int dwrr_end_run(int quantum_1, const int *order, int count) {
  int id[3][4];
  int used[3] = {0, 0, 0};
  base_config(4, 10000);
  for (int c = 0; c < 8; c++) gtm_set(GTM_PORT_QUANTUM, 0, c, c == 1 ? quantum_1 : 1000);
  enable(0);
  run_to_ns(1001000);
  for (int i = 0; i < 4; i++) {
    for (int c = 0; c < 3; c++) id[c][i] = send(c, 500, 0, tuser(0, c, 0, c));
    run(1);
  }

  /* Leave within 500 ns of the boundary at 1,010,000 ns less the guard */
  run_to_ns(1009500);
  for (int k = 0; k < count; k++) {
    int c = order[k];
    CHECK(gtm_depart(id[c][used[c]++], 0, clock_now, time_ns, time_ns + 50, 0) == 0, "departure: %s", gtm_error());
    run(20);
  }
  return gtm_dwrr_replay(0);
}

static void case_dwrr_one_room(void) {
  printf("case: DWRR replay of heads of one length judged against one room\n");
  static const int good[4] = {0, 0, 1, 1};
  static const int pending[2] = {0, 1};
  static const int kept[3] = {0, 0, 2};
  static const int passed[2] = {0, 2};
  CHECK(dwrr_end_run(1000, good, 4) == 0, "two frames a turn near the boundary: %s", gtm_error());
  CHECK(dwrr_end_run(1000, pending, 2) > 0,
        "class 1 sending while class 0 holds the turn with credit for a head of the same length is caught");
  CHECK(dwrr_end_run(300, kept, 3) == 0, "class 1 takes a turn without a send after class 0 spends its credit: %s",
        gtm_error());
  CHECK(gtm_dwrr_checks() > 0, "the replay judged the classes walked past");
  CHECK(dwrr_end_run(300, passed, 2) > 0,
        "a turn for class 1 beside class 0 holding the turn with credit for a head of the same length is caught");
  gtm_reset();
  printf("  done\n");
}

/* A cycle that ends on the given departures of 500-byte frames, then one
   frame of class next_class in the next cycle. Class 0 has quantum
   quantum_0 and the others 1,000 bytes. The result is the end of the cycle
   as the edge count sees it, from the first departure up to the one at
   index close. */
static int dwrr_edge_run(int quantum_0, const int *order, int count, int next_class, int close) {
  int id[3][4];
  int used[3] = {0, 0, 0};
  long long from = -1;
  long long to = -1;
  base_config(4, 10000);
  for (int c = 0; c < 8; c++) gtm_set(GTM_PORT_QUANTUM, 0, c, c == 0 ? quantum_0 : 1000);
  enable(0);
  run_to_ns(1001000);
  for (int i = 0; i < 4; i++) {
    for (int c = 0; c < 3; c++) id[c][i] = send(c, 500, 0, tuser(0, c, 0, c));
    run(1);
  }

  /* Leave within 500 ns of the boundary at 1,010,000 ns less the guard */
  run_to_ns(1009500);
  for (int k = 0; k < count; k++) {
    int c = order[k];
    if (k == 0) from = clock_now;
    if (k == close) to = clock_now;
    CHECK(gtm_depart(id[c][used[c]++], 0, clock_now, time_ns, time_ns + 50, 0) == 0, "departure: %s", gtm_error());
    run(20);
  }

  /* Open the next cycle */
  run_to_ns(1010200);
  CHECK(gtm_depart(id[next_class][used[next_class]++], 0, clock_now, time_ns, time_ns + 50, 0) == 0,
        "departure: %s", gtm_error());
  run(20);
  CHECK(gtm_dwrr_replay(0) == 0, "the order keeps the rules: %s", gtm_error());
  int edge = gtm_dwrr_edge(0, from, to);
  gtm_reset();
  return edge;
}

static void case_dwrr_edge(void) {
  printf("case: end of a cycle on a head holding the turn with credit\n");
  static const int one[1] = {0};
  static const int two[2] = {0, 0};
  static const int three[3] = {0, 0, 1};
  CHECK(dwrr_edge_run(1000, one, 1, 0, 0) == 2, "class 0 keeps credit for a frame it sends after the boundary");
  CHECK(dwrr_edge_run(1000, two, 2, 1, 1) == 1, "class 0 sends the frame it held credit for last in the cycle");
  CHECK(dwrr_edge_run(1000, three, 3, 1, 2) == 2, "class 1 takes its credit over the boundary after class 0");
  CHECK(dwrr_edge_run(500, one, 1, 1, 0) == 0, "class 0 spent its credit on the cycle's last frame");
  CHECK(dwrr_edge_run(1000, two, 2, 1, 0) == 0, "a window that does not close the cycle counts nothing");
  printf("  done\n");
}

/* Open admissions kept as ranges: a refused frame the block may have taken
   counts against later checks, and an admitted one that a later frame of its
   queue overtook was refused */
static void case_open_ranges(void) {
  printf("case: open admissions on the pessimistic and optimistic sides\n");
  base_config(4, 10000);
  gtm_set(GTM_CHARGE_BY_LENGTH, 0, 0, 1);
  gtm_set(GTM_RESERVE_CELLS, 2, 0, 7);
  gtm_set(GTM_IF_OFFSET, 0, 2, 1);
  enable(2);
  run_to_ns(1001000);
  int first = send(0, 700, 0, tuser(2, 0, 0, 8));
  run(20);
  int second = send(0, 700, 0, tuser(2, 0, 0, 8));
  run(20);
  int third = send(0, 60, 0, tuser(2, 0, 0, 8));
  run(20);
  CHECK(v(first, GTM_V_DROP) == 0 && v(first, GTM_V_AMBIGUOUS) == 0, "4 of 7 cells admitted for certain");
  CHECK(v(second, GTM_V_DROP) == GTM_DROP_RESERVE_FULL && v(second, GTM_V_AMBIGUOUS) == 1,
        "4 more fit only if the first holds 3: refused, open");
  CHECK(v(third, GTM_V_AMBIGUOUS) == 1, "one more cell is open while the block may hold the second");
  CHECK(gtm_finish(clock_now) >= 0 && gtm_check_accounts() == 0, "accounts agree: %s", gtm_error());

  /* An admitted open frame overtaken by a later one of its queue was refused */
  gtm_reset();
  base_config(4, 10000);
  gtm_set(GTM_BE_OPEN, 0, 0, 1);
  enable(2);
  run_to_ns(1001000);
  int a = send(0, 300, 0, tuser(2, 0, 0, 5));
  run(1);
  int b = send(0, 300, 0, tuser(2, 0, 0, 5));
  run(20);
  CHECK(v(a, GTM_V_DROP) == 0 && v(b, GTM_V_DROP) == 0, "both admitted, open");
  CHECK(gtm_depart(b, 2, clock_now, time_ns, time_ns + 40, 0) == 0, "b leaves first: %s", gtm_error());
  CHECK(v(a, GTM_V_DROP) != 0 && gtm_occupancy(GTM_OCC_SHARED, 2) == 0, "a was refused, nothing held");
  CHECK(gtm_check_accounts() == 0, "accounts agree: %s", gtm_error());
  gtm_reset();
  printf("  done\n");
}

/* DWRR replay: a class passed over near the boundary with a head that does
   not fit is credited its quantum, and spends the credit in the next cycle */
static void case_dwrr_credit(void) {
  printf("case: DWRR credit of a class passed over at the end of a cycle\n");
  int big[4];
  int small[20];
  base_config(4, 10000);
  for (int c = 0; c < 8; c++) gtm_set(GTM_PORT_QUANTUM, 0, c, 1500);
  enable(0);
  run_to_ns(1001000);
  for (int i = 0; i < 20; i++) {
    if (i < 4) big[i] = send(0, 1400, 0, tuser(0, 0, 0, 0));
    small[i] = send(1, 100, 0, tuser(0, 1, 0, 1));
    run(1);
  }
  run_to_ns(1009700);

  /* Class 0's 1,400-byte head cannot fit before the guard: class 1 sends 15 */
  for (int i = 0; i < 15; i++) {
    CHECK(gtm_depart(small[i], 0, clock_now, time_ns, time_ns + 10, 0) == 0, "departure: %s", gtm_error());
    run(2);
  }

  /* Next cycle: class 0 sends two frames on its credit, then class 1 */
  run_to_ns(1011000);
  CHECK(gtm_depart(big[0], 0, clock_now, time_ns, time_ns + 120, 0) == 0, "departure: %s", gtm_error());
  run(60);
  CHECK(gtm_depart(big[1], 0, clock_now, time_ns, time_ns + 120, 0) == 0, "departure: %s", gtm_error());
  run(60);
  CHECK(gtm_depart(small[15], 0, clock_now, time_ns, time_ns + 10, 0) == 0, "departure: %s", gtm_error());
  run(20);
  CHECK(gtm_dwrr_replay(0) == 0, "the credit pays for the second 1,400-byte frame: %s", gtm_error());
  CHECK(gtm_dwrr_checks() > 0, "the replay judged the classes passed over");
  gtm_reset();
  printf("  done\n");
}

/* DWRR shares over 50 cycles beside DetNet at half of port 0, by the rules of
   the egress page alone, at the top-level tests' timing */
static void rules_quanta(int unit, int weight_from) {
  gtm_reset();
  gtm_set(GTM_PORT_N, 0, 0, 4);
  gtm_set(GTM_PORT_TC_NS, 0, 0, 10000);
  gtm_set(GTM_PORT_GUARD_NS, 0, 0, 47);
  gtm_set(GTM_PORT_ALLOWANCE_NS, 0, 0, 123);
  gtm_set(GTM_PORT_LEAD_NS, 0, 0, 400);
  gtm_set(GTM_PORT_OVERHEAD, 0, 0, 24);
  gtm_set(GTM_PORT_BYTE_TIME_FS, 0, 0, 80000);
  for (int c = 0; c < 8; c++) gtm_set(GTM_PORT_QUANTUM, 0, c, (long long)unit * (c + weight_from));
  gtm_dwrr_rules(0, 4000, 50, 500000, 1518, 11);
}

static long long rules_worst(void) {
  long long worst = 0;
  for (int c = 0; c < 8; c++)
    if (gtm_dwrr_rules_result(GTM_RULES_ERROR_PPM, c) > worst) worst = gtm_dwrr_rules_result(GTM_RULES_ERROR_PPM, c);
  return worst;
}

static void case_dwrr_quanta(void) {
  printf("case: DWRR shares over 50 cycles beside DetNet, quanta against the share bound\n");

  /* Quanta of 1,536 (c + 1): one quantum plus one frame is past 2 % of class 0's share */
  rules_quanta(1536, 1);
  long long window = gtm_dwrr_rules_result(GTM_RULES_WINDOW_BYTES, 0);
  long long windows = gtm_dwrr_rules_result(GTM_RULES_WINDOWS, 0);
  long long over_wide = gtm_dwrr_rules_result(GTM_RULES_OVER, 0);
  printf("  quanta 1,536 (c + 1): %lld windows of about %lld bytes, %lld over 2 %%, worst %lld ppm, fill %lld ppm\n",
         windows, window, over_wide, rules_worst(), gtm_dwrr_rules_result(GTM_RULES_FILL_PPM, 0));
  CHECK(windows > 3000 && window > 2800000 && window < 3100000, "%lld windows of %lld bytes", windows, window);
  CHECK(gtm_dwrr_bound_ppm(0, 0, window, 1518) > 20000, "class 0 bound %lld ppm", gtm_dwrr_bound_ppm(0, 0, window, 1518));
  CHECK(over_wide > 0 && rules_worst() > 20000, "the rules alone miss 2 %% in %lld windows, worst %lld ppm", over_wide,
        rules_worst());

  /* Quanta of 64 (c + 1), the same shares: class 0 is below the share floor */
  rules_quanta(64, 1);
  window = gtm_dwrr_rules_result(GTM_RULES_WINDOW_BYTES, 0);
  windows = gtm_dwrr_rules_result(GTM_RULES_WINDOWS, 0);
  printf("  quanta 64 (c + 1): %lld over 2 %%, worst %lld ppm, class 0 bound %lld ppm, fill %lld ppm\n",
         gtm_dwrr_rules_result(GTM_RULES_OVER, 0), rules_worst(), gtm_dwrr_bound_ppm(0, 0, window, 1518),
         gtm_dwrr_rules_result(GTM_RULES_FILL_PPM, 0));
  CHECK(gtm_dwrr_rules_result(GTM_RULES_FILL_PPM, 0) >= 950000, "fill %lld ppm",
        gtm_dwrr_rules_result(GTM_RULES_FILL_PPM, 0));
  CHECK(gtm_dwrr_bound_ppm(0, 0, window, 1518) > 20000, "a share of 1/36 is below the floor, bound %lld ppm",
        gtm_dwrr_bound_ppm(0, 0, window, 1518));
  CHECK(gtm_dwrr_rules_result(GTM_RULES_OVER, 0) * 10 < over_wide, "%lld windows over 2 %% against %lld",
        gtm_dwrr_rules_result(GTM_RULES_OVER, 0), over_wide);

  /* Quanta of 48 (c + 3): every share above the floor, every class within its bound and 2 % */
  rules_quanta(48, 3);
  window = gtm_dwrr_rules_result(GTM_RULES_WINDOW_BYTES, 0);
  printf("  quanta 48 (c + 3): %lld over 2 %%, worst %lld ppm, fill %lld ppm\n", gtm_dwrr_rules_result(GTM_RULES_OVER, 0),
         rules_worst(), gtm_dwrr_rules_result(GTM_RULES_FILL_PPM, 0));
  CHECK(gtm_dwrr_rules_result(GTM_RULES_FILL_PPM, 0) >= 950000, "fill %lld ppm",
        gtm_dwrr_rules_result(GTM_RULES_FILL_PPM, 0));
  CHECK(gtm_dwrr_rules_result(GTM_RULES_OVER, 0) == 0, "%lld windows over 2 %%", gtm_dwrr_rules_result(GTM_RULES_OVER, 0));
  for (int c = 0; c < 8; c++) {
    long long bound = gtm_dwrr_bound_ppm(0, c, window, 1518);
    long long worst = gtm_dwrr_rules_result(GTM_RULES_ERROR_PPM, c);
    CHECK(bound <= 20000 && worst <= bound, "class %d: worst %lld ppm, bound %lld ppm", c, worst, bound);
  }
  gtm_reset();
  printf("  done\n");
}

/* Sizes of the layout build, and a reset back to the default build */
static void case_build_sizes(void) {
  printf("case: buffer and flow table sizes of the layout build\n");
  base_config(4, 10000);
  CHECK(gtm_occupancy(GTM_OCC_TOTAL, -1) == GTM_BUF_CELLS, "default buffer of %d cells, got %lld", GTM_BUF_CELLS,
        gtm_occupancy(GTM_OCC_TOTAL, -1));
  gtm_set(GTM_BUILD_CELLS, 0, 0, 1024);
  gtm_set(GTM_BUILD_FLOWS, 0, 0, 128);
  CHECK(gtm_errors() == 0, "layout sizes taken: %s", gtm_error());
  CHECK(gtm_occupancy(GTM_OCC_TOTAL, -1) == 1024 && gtm_occupancy(GTM_OCC_FREE, -1) == 1024,
        "1,024 cells, all free, got %lld and %lld", gtm_occupancy(GTM_OCC_TOTAL, -1), gtm_occupancy(GTM_OCC_FREE, -1));
  gtm_set(GTM_BUILD_FLOWS, 0, 0, 100);
  CHECK(gtm_errors() == 1, "100 flows refused");
  gtm_set(GTM_BUILD_CELLS, 0, 0, 2 * GTM_BUF_CELLS);
  CHECK(gtm_errors() == 2 && gtm_get(GTM_BUILD_CELLS, 0, 0) == 1024, "a buffer above the default refused");
  gtm_reset();
  CHECK(gtm_get(GTM_BUILD_CELLS, 0, 0) == GTM_BUF_CELLS && gtm_get(GTM_BUILD_FLOWS, 0, 0) == GTM_FLOWS,
        "a reset restores the default sizes");
  printf("  done\n");
}

int main(void) {
  case_three_buffers();
  case_departure();
  case_window();
  case_budget();
  case_regulator();
  case_admission();
  case_fit();
  case_fit_margin();
  case_held_start();
  case_mac_wait();
  case_parse();
  case_threshold();
  case_step();
  case_step_released();
  case_swap();
  case_length_charge();
  case_contract_phase();
  case_flow_counters();
  case_enqueue_lag();
  case_occupancy();
  case_dwrr();
  case_dwrr_short();
  case_dwrr_one_room();
  case_dwrr_edge();
  case_open_ranges();
  case_dwrr_credit();
  case_dwrr_quanta();
  case_build_sizes();
  printf("%d passed, %d failed\n", checks - failures, failures);
  return failures ? 1 : 0;
}
