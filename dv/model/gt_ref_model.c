/* Goji-TCQF reference model */

#include "gt_ref_model.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define HIST 4096
#define BHIST 256
#define SLOTS 16
#define HEADER_KEEP 128
#define NO_TIME (-1LL)
#define RECENT 256
#define DEFICIT_MAX 262143
#define WALK_STEPS (64 * GTM_CLASSES)

/* Fates of an admitted frame */
enum { FATE_QUEUED = 0, FATE_DEPARTED, FATE_LEFT, FATE_DEMOTED, FATE_DROPPED };

/* Fit of a DetNet frame in its cycle */
enum { FIT_MUST_LEAVE = -1, FIT_MAY = 0, FIT_MUST = 1, FIT_UNKNOWN = 2 };

typedef struct {
  int n, tc, dmin, dmax, pe_dmin, pe_look;
  long long phase;
  int guard, allowance, lead, overhead, byte_fs;
  int demote, demote_class, demote_tc, demote_dscp;
  int quantum[GTM_CLASSES];
  int c2dscp[GTM_MAX_N];
  int dscp2c[64];
} bank_t;

typedef struct {
  int enable, tag_mode, offset;
  long long bytes, cells;
} if_entry_t;

/* Lazily cleared per-cycle counter slot */
typedef struct {
  long long b;
  long long bytes, cells;
} slot_t;

typedef struct {
  int used;
  int pipe, tuser, port, iface, flow, cls, length, keep_error, stalls;
  long long first_clock, last_clock, decide_clock;
  unsigned char head[HEADER_KEEP];
  int head_len;
  int tag_kind, tag_offset, in_cycle, tc_value, dscp_value;
  long long v[GTM_NUM_VFIELDS];
  long long decide_ns, decide_b, decide_bclock;
  int cells_min, cells_max, cells_budget, cells_length;
  long long admit_clock;
  long long enqueue_clock;
  int waiting;   /* admitted and charged, not yet enqueued */
  long long open; /* cells by which its account may exceed what it holds */
  long long dep_first_clock, dep_start_ns, dep_limit_ns, ready_clock;
  int dep_bank;
  long long dep_credit; /* least deficit of its class after the send, by the DWRR replay */
  int open_state; /* 1 admitted but may have been refused, 2 the reverse, not yet known */
  int be_origin; /* 1 for a frame demoted to best effort */
  int next;      /* next frame in its queue list, -1 at the tail */
  int depart_seen;
  int in_seq;
  int in_be;
  int step_hit;
  long long alt_target;
  int flow_open; /* one side of its open verdict is over contract */
  long long opt_from, pess_end; /* DetNet: earliest own start, latest end in its cycle, in 1/65536 ns */
} frame_t;

typedef struct {
  int head, tail, count;
} list_t;

typedef struct {
  int running;
  int bank;
  long long k;
  int id;
  long long b;
  long long next_ns;          /* node time of the next boundary, in ns */
  long long bstart[BHIST];    /* start of count b, in 1/65536 ns */
  long long bclock[BHIST];    /* clock at which count b began */
  int bid[BHIST];
  int bbank[BHIST];           /* bank active in count b */
  int swap_armed;
  long long swap_b;
  int stopped;                /* stopped after running, so the next start keeps the count */
  long long kept_b;           /* count the stop left, as the block shows it */
  long long step_clock;       /* last PTP step */
  long long step_ticks;       /* and its size */
  long long step_due;         /* clock on which the step's outcome takes effect, -1 with none */
  long long step_shift;       /* node time the old schedule is behind while the outcome is due, in 1/65536 ns */
  long long close_b;          /* next count whose cycle the model closes */
  /* Cycle queues and the running cycle's transmit estimates */
  list_t cq[GTM_MAX_N];
  list_t be[GTM_CLASSES];
  list_t seq;                 /* DetNet frames of the running cycle, in departure order */
  long long seq_b;
  long long opt_end, pess_end; /* in 1/65536 ns */
  int seq_state;              /* 1 all must so far, 0 open, -1 held */
  long long resyncs;
  /* Last departures, for the order checks */
  long long last_b;
  int last_id;
  int last_be[GTM_CLASSES][2];
} port_t;

typedef struct {
  long long visible_clock;
  int kind; /* 0 reserve, 1 shared, 2 reclaim of a refused frame */
  int port, cls, cells;
  int stored; /* cells the frame holds in the buffer */
} refund_t;

static struct {
  bank_t bank[GTM_PORTS][2];
  if_entry_t ifs[GTM_IFS][GTM_PORTS][2];
  long long flow_bytes[GTM_PIPES][GTM_FLOWS][2];
  long long flow_cells[GTM_PIPES][GTM_FLOWS][2];
  int flow_port[GTM_PIPES][GTM_FLOWS];
  int port_enable[GTM_PORTS];
  long long reserve_cells[GTM_PORTS];
  long long shared_cells;
  long long buf_cells;
  int flows;
  int alpha_log2[GTM_CLASSES];
  int if_pipe[GTM_IFS];
  int build_pe, build_ip;
  int publish_min, publish_max, step_settle, settle;
  long long bcount_start;
  int release_slack, refund_lag, cells_exact, window_offset, budget_extra;

  /* State */
  port_t port[GTM_PORTS];
  slot_t budget[GTM_IFS][GTM_PORTS][SLOTS];
  slot_t *contract; /* [pipe][flow][SLOTS] */
  long long reserve_used[GTM_PORTS];
  long long queued_cells[GTM_PORTS];
  long long shared_used;
  long long class_used[GTM_PORTS][GTM_CLASSES];
  long long reserve_open[GTM_PORTS];
  long long shared_open;
  long long class_open[GTM_PORTS][GTM_CLASSES];
  /* Charges of open admissions: admitted ones the block may have refused
     (in), and refused ones it may have admitted (out), until known */
  long long in_reserve[GTM_PORTS], in_shared, in_class[GTM_PORTS][GTM_CLASSES];
  long long out_reserve[GTM_PORTS], out_shared, out_class[GTM_PORTS][GTM_CLASSES];
  int *out_list[GTM_PORTS][GTM_CLASSES + 1]; /* refused open frames per class queue, DetNet last */
  int out_count[GTM_PORTS][GTM_CLASSES + 1], out_cap[GTM_PORTS][GTM_CLASSES + 1];
  int waiting[1024];
  int nwaiting;
  refund_t refunds[64];
  int nrefunds;
  refund_t recent[RECENT];
  int nrecent;
  int release_delay;
  int be_open;
  int charge_by_length, short_one_cell, enqueue_lag;

  long long clock;
  long long now; /* 1/65536 ns */
  long long prev_now, advance; /* node time of the clock before, and the last advance without a step */
  long long hist_ns[HIST];
  long long hist_clock[HIST];

  frame_t *frames;
  int *be_log; /* best-effort departures in order, for the DWRR replay */
  int be_nlog, be_cap;
  int dwrr_lead, dwrr_min, dwrr_margin_ns, dwrr_queue_lag;
  long long dwrr_checks;
  int nframes, cap;
  int scan_from;
  int pending[256];
  int npending;
  unsigned char bytes[GTM_MAX_FRAME + 64];
  int nbytes;

  /* Counters */
  long long drops[GTM_PORTS][GTM_NUM_DROPS];
  long long drops_open[GTM_PORTS][GTM_NUM_DROPS];
  long long if_count[GTM_IFS][GTM_PORTS][3]; /* late, early, over budget */
  long long *flow_over;                       /* [pipe][flow] */
  long long *flow_over_open;                  /* [pipe][flow] */
  long long sent_frames[GTM_PORTS][3], sent_bytes[GTM_PORTS][3];
  long long be_bytes[GTM_PORTS][GTM_CLASSES];
  long long mac_waits[GTM_PORTS];

  char error[512];
  int errors;
} m;

static void fail(const char *format, ...) {
  va_list args;
  va_start(args, format);
  vsnprintf(m.error, sizeof(m.error), format, args);
  va_end(args);
  m.errors++;
}

/* Small helpers */
static long long floordiv(long long a, long long b) {
  long long q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
  return q;
}

static long long mod(long long a, long long b) {
  long long r = a % b;
  return r < 0 ? r + b : r;
}

static bank_t *active(int port) { return &m.bank[port][m.port[port].bank]; }

static int beats_of(int length) { return (length + GTM_BEAT_BYTES - 1) / GTM_BEAT_BYTES; }

/* Cells charged to the accounts: the length-only count, or the cells stored */
static long long charge_of(const frame_t *f) { return m.charge_by_length ? f->cells_length : f->v[GTM_V_CELLS]; }

/* Add a frame's charge and open cells to the account it is in, or take them out */
static void account(frame_t *f, int sign);

/* Add or take out an open admission's charge, on its side */
static void open_charge(frame_t *f, int sign) {
  int p = f->port;
  long long cells = charge_of(f) * sign;
  int c = (int)f->v[GTM_V_QUEUE];
  int detnet = f->v[GTM_V_DETNET] && !f->be_origin;
  if (f->open_state == 1) {
    if (detnet) {
      m.in_reserve[p] += cells;
    } else {
      m.in_shared += cells;
      m.in_class[p][c] += cells;
    }
  } else if (f->open_state == 2) {
    if (detnet) {
      m.out_reserve[p] += cells;
    } else {
      m.out_shared += cells;
      m.out_class[p][c] += cells;
    }
  }
}

/* The open admission is known now */
static void settle_open(frame_t *f) {
  open_charge(f, -1);
  f->open_state = 0;
}

static void account(frame_t *f, int sign) {
  int p = f->port;
  long long cells = charge_of(f) * sign;
  long long open = f->open * sign;
  if (f->v[GTM_V_DETNET] && !f->be_origin) {
    m.reserve_used[p] += cells;
    m.reserve_open[p] += open;
  } else {
    int c = (int)f->v[GTM_V_QUEUE];
    m.shared_used += cells;
    m.shared_open += open;
    m.class_used[p][c] += cells;
    m.class_open[p][c] += open;
  }
}

static long long wire_ticks(int port, int length) {
  bank_t *bk = active(port);
  long long fs = (long long)(length + bk->overhead) * bk->byte_fs;
  return fs * 65536 / 1000000;
}

/* Queue lists */
static void list_push(list_t *l, int id) {
  m.frames[id].next = -1;
  if (l->count == 0) {
    l->head = id;
  } else {
    m.frames[l->tail].next = id;
  }
  l->tail = id;
  l->count++;
}

static void list_remove(list_t *l, int id) {
  int prev = -1;
  int i = l->head;
  while (l->count > 0 && i != -1) {
    if (i == id) {
      if (prev == -1) {
        l->head = m.frames[i].next;
      } else {
        m.frames[prev].next = m.frames[i].next;
      }
      if (l->tail == id) l->tail = prev;
      l->count--;
      m.frames[id].next = -1;
      return;
    }
    prev = i;
    i = m.frames[i].next;
  }
}

/* Per-cycle counter slots */
static slot_t *slot_of(slot_t *slots, long long b) {
  slot_t *s = &slots[mod(b, SLOTS)];
  if (s->b != b) {
    s->b = b;
    s->bytes = 0;
    s->cells = 0;
  }
  return s;
}

static slot_t *contract_slots(int pipe, int flow) { return &m.contract[((long long)pipe * GTM_FLOWS + flow) * SLOTS]; }

/* Reset and configuration */
void gtm_reset(void) {
  free(m.frames);
  free(m.be_log);
  for (int p = 0; p < GTM_PORTS; p++)
    for (int c = 0; c <= GTM_CLASSES; c++) free(m.out_list[p][c]);
  free(m.contract);
  free(m.flow_over);
  free(m.flow_over_open);
  memset(&m, 0, sizeof(m));
  m.contract = (slot_t *)calloc((size_t)GTM_PIPES * GTM_FLOWS * SLOTS, sizeof(slot_t));
  m.flow_over = (long long *)calloc((size_t)GTM_PIPES * GTM_FLOWS, sizeof(long long));
  m.flow_over_open = (long long *)calloc((size_t)GTM_PIPES * GTM_FLOWS, sizeof(long long));
  for (int i = 0; i < GTM_PIPES * GTM_FLOWS * SLOTS; i++) m.contract[i].b = -1;
  for (int i = 0; i < GTM_IFS; i++)
    for (int p = 0; p < GTM_PORTS; p++)
      for (int s = 0; s < SLOTS; s++) m.budget[i][p][s].b = -1;
  for (int p = 0; p < GTM_PORTS; p++) {
    for (int k = 0; k < 2; k++) {
      bank_t *bk = &m.bank[p][k];
      bk->n = 8;
      bk->tc = 10000;
      bk->dmax = 7;
      bk->pe_look = 7;
      bk->overhead = 24;
      bk->byte_fs = 80000;
      for (int c = 0; c < GTM_CLASSES; c++) bk->quantum[c] = 1536;
    }
    for (int q = 0; q < GTM_MAX_N; q++) m.port[p].cq[q].head = -1;
    for (int c = 0; c < GTM_CLASSES; c++) m.port[p].be[c].head = -1;
    m.port[p].seq.head = -1;
    m.port[p].step_clock = -1000000;
    m.port[p].step_due = -1;
  }
  for (int i = 0; i < HIST; i++) m.hist_clock[i] = -1;
  m.build_pe = 1;
  m.build_ip = 1;
  m.publish_min = 8;
  m.publish_max = 8;
  m.step_settle = 160;
  m.settle = 200;
  m.release_slack = 32;
  m.refund_lag = 2;
  m.release_delay = 16;
  m.cells_exact = 0;
  m.enqueue_lag = GTM_LAT_DECISION;
  m.dwrr_lead = 400;
  m.dwrr_min = 8;
  m.dwrr_margin_ns = 500;
  m.dwrr_queue_lag = 16;
  m.bcount_start = 1;
  m.clock = -1;
  m.buf_cells = GTM_BUF_CELLS;
  m.flows = GTM_FLOWS;
}

static void stop_port(int p);

void gtm_set(int field, int a, int b, long long value) {
  int bank = (b >> 8) & 1;
  int index = b & 0xff;
  bank_t *bk = (a >= 0 && a < GTM_PORTS) ? &m.bank[a][b & 1] : NULL;
  switch (field) {
    case GTM_PORT_N: bk->n = (int)value; break;
    case GTM_PORT_TC_NS: bk->tc = (int)value; break;
    case GTM_PORT_PHASE_NS: bk->phase = value; break;
    case GTM_PORT_DMIN: bk->dmin = (int)value; break;
    case GTM_PORT_DMAX: bk->dmax = (int)value; break;
    case GTM_PORT_PE_DMIN: bk->pe_dmin = (int)value; break;
    case GTM_PORT_PE_LOOKAHEAD: bk->pe_look = (int)value; break;
    case GTM_PORT_GUARD_NS: bk->guard = (int)value; break;
    case GTM_PORT_ALLOWANCE_NS: bk->allowance = (int)value; break;
    case GTM_PORT_LEAD_NS: bk->lead = (int)value; break;
    case GTM_PORT_OVERHEAD: bk->overhead = (int)value; break;
    case GTM_PORT_BYTE_TIME_FS: bk->byte_fs = (int)value; break;
    case GTM_PORT_DEMOTE: bk->demote = (int)value; break;
    case GTM_PORT_DEMOTE_CLASS: bk->demote_class = (int)value; break;
    case GTM_PORT_DEMOTE_TC: bk->demote_tc = (int)value; break;
    case GTM_PORT_DEMOTE_DSCP: bk->demote_dscp = (int)value; break;
    case GTM_PORT_QUANTUM: m.bank[a][bank].quantum[index & 7] = (int)value; break;
    case GTM_PORT_CYCLE_TO_DSCP: m.bank[a][bank].c2dscp[index & 7] = (int)value; break;
    case GTM_PORT_DSCP_TO_CYCLE: m.bank[a][bank].dscp2c[index & 63] = (int)value; break;
    case GTM_IF_ENABLE: m.ifs[a][b & 3][(b >> 2) & 1].enable = (int)value; break;
    case GTM_IF_TAG_MODE: m.ifs[a][b & 3][(b >> 2) & 1].tag_mode = (int)value; break;
    case GTM_IF_OFFSET: m.ifs[a][b & 3][(b >> 2) & 1].offset = (int)value; break;
    case GTM_IF_BUDGET_BYTES: m.ifs[a][b & 3][(b >> 2) & 1].bytes = value; break;
    case GTM_IF_BUDGET_CELLS: m.ifs[a][b & 3][(b >> 2) & 1].cells = value; break;
    case GTM_FLOW_BYTES: m.flow_bytes[a][b & 0xffff][(b >> 16) & 1] = value; break;
    case GTM_FLOW_CELLS: m.flow_cells[a][b & 0xffff][(b >> 16) & 1] = value; break;
    case GTM_FLOW_PORT: m.flow_port[a][b] = (int)value; break;
    case GTM_PORT_ENABLE:
      m.port_enable[a] = (int)value;
      if (!value && m.port[a].running) stop_port(a);
      break;
    case GTM_RESERVE_CELLS: m.reserve_cells[a] = value; break;
    case GTM_SHARED_CELLS: m.shared_cells = value; break;
    case GTM_ALPHA_LOG2: m.alpha_log2[a] = (int)value; break;
    case GTM_IF_PIPE: m.if_pipe[a] = (int)value; break;
    case GTM_SWAP_ARM:
      m.port[a].swap_armed = value >= 0;
      if (value >= 0) m.port[a].swap_b = value;
      break;
    case GTM_PORT_BCOUNT:
      if (!m.port[a].stopped) fail("port %d is not stopped, so its count cannot be set", a);
      else m.port[a].kept_b = value;
      break;
    case GTM_BUILD_PE: m.build_pe = (int)value; break;
    case GTM_BUILD_IP: m.build_ip = (int)value; break;
    case GTM_PUBLISH_MIN: m.publish_min = (int)value; break;
    case GTM_PUBLISH_MAX: m.publish_max = (int)value; break;
    case GTM_STEP_SETTLE: m.step_settle = (int)value; break;
    case GTM_BCOUNT_START: m.bcount_start = value; break;
    case GTM_RELEASE_SLACK: m.release_slack = (int)value; break;
    case GTM_REFUND_LAG: m.refund_lag = (int)value; break;
    case GTM_CELLS_EXACT: m.cells_exact = (int)value; break;
    case GTM_WINDOW_OFFSET: m.window_offset = (int)value; break;
    case GTM_BUDGET_EXTRA: m.budget_extra = (int)value; break;
    case GTM_SETTLE: m.settle = (int)value; break;
    case GTM_RELEASE_DELAY: m.release_delay = (int)value; break;
    case GTM_BE_OPEN: m.be_open = (int)value; break;
    case GTM_CHARGE_BY_LENGTH: m.charge_by_length = (int)value; break;
    case GTM_SHORT_ONE_CELL: m.short_one_cell = (int)value; break;
    case GTM_ENQUEUE_LAG: m.enqueue_lag = (int)value; break;
    case GTM_DWRR_LEAD: m.dwrr_lead = (int)value; break;
    case GTM_DWRR_MIN: m.dwrr_min = (int)value; break;
    case GTM_DWRR_MARGIN_NS: m.dwrr_margin_ns = (int)value; break;
    case GTM_DWRR_QUEUE_LAG: m.dwrr_queue_lag = (int)value; break;
    case GTM_BUILD_CELLS:
      if (value <= 0 || value > GTM_BUF_CELLS || value % 4 != 0) fail("buffer of %lld cells not supported", value);
      else m.buf_cells = value;
      break;
    case GTM_BUILD_FLOWS:
      if (value <= 0 || value > GTM_FLOWS || (value & (value - 1)) != 0) fail("%lld flows not supported", value);
      else m.flows = (int)value;
      break;
    default: fail("unknown field %d", field); break;
  }
}

long long gtm_get(int field, int a, int b) {
  switch (field) {
    case GTM_PORT_N: return m.bank[a][b & 1].n;
    case GTM_PORT_TC_NS: return m.bank[a][b & 1].tc;
    case GTM_PORT_ENABLE: return m.port_enable[a];
    case GTM_RESERVE_CELLS: return m.reserve_cells[a];
    case GTM_SHARED_CELLS: return m.shared_cells;
    case GTM_BUILD_CELLS: return m.buf_cells;
    case GTM_BUILD_FLOWS: return m.flows;
    default: return 0;
  }
}

/* Cycle grid */
static void record_boundary(int p, long long clock) {
  port_t *pt = &m.port[p];
  int i = (int)mod(pt->b, BHIST);
  pt->bstart[i] = m.now;
  pt->bclock[i] = clock;
  pt->bid[i] = pt->id;
  pt->bbank[i] = pt->bank;
}

static int alpha_code(int c) { return m.alpha_log2[c] > 9 ? 9 : m.alpha_log2[c]; }

static void start_cycle(int p);

static void leave_list(int p, int *ids, int count, int reason);

static void flush_detnet(int p, int reason);

static void close_cycle(int p, long long b);

/* Clearing the enable stops the timer at once: queued frames stay where they
   are and the count is kept. A boundary that fell due in the last clocks may
   or may not have been taken, so the caller sets the count the block shows. */
static void stop_port(int p) {
  port_t *pt = &m.port[p];
  pt->running = 0;
  pt->stopped = 1;
  pt->kept_b = pt->b;
  pt->step_due = -1;
  pt->step_shift = 0;
}

static void enable_port(int p) {
  port_t *pt = &m.port[p];
  bank_t *bk = active(p);
  long long ns = m.now >> 16;

  /* A restart is a start boundary: every cycle queue is flushed, and the
     count advances by one from the one the stop left */
  if (pt->stopped) {
    while (pt->close_b <= pt->b) {
      close_cycle(p, pt->close_b);
      pt->close_b++;
    }
    flush_detnet(p, GTM_DROP_BOUNDARY);
  }
  pt->running = 1;
  pt->k = floordiv(ns - bk->phase, bk->tc);
  pt->id = (int)mod(pt->k, bk->n);
  pt->b = pt->stopped ? pt->kept_b + 1 : m.bcount_start;
  pt->stopped = 0;
  pt->next_ns = bk->phase + (pt->k + 1) * bk->tc;
  pt->close_b = pt->b;
  record_boundary(p, m.clock);
  start_cycle(p);
}

/* One boundary of port p, with the swap that may be armed on it */
static void issue_boundary(int p) {
  port_t *pt = &m.port[p];
  bank_t *bk = active(p);
  int old_id = pt->id;
  int old_n = bk->n;
  pt->k++;
  pt->b++;
  pt->id = (int)mod(pt->id + 1, bk->n);
  pt->next_ns += bk->tc;

  if (pt->swap_armed && pt->swap_b == pt->b) {
    long long ns = m.now >> 16;
    pt->swap_armed = 0;
    pt->bank ^= 1;
    bk = active(p);
    /* Grid of the new bank, first boundary at least half a new cycle away */
    long long k = floordiv(ns - bk->phase, bk->tc);
    long long end = bk->phase + (k + 1) * bk->tc;
    if (end - ns < (bk->tc + 1) / 2) {
      end += bk->tc;
      k++;
    }
    pt->k = k;
    pt->next_ns = end;
    pt->id = (int)mod(k, bk->n);
    if (pt->id != (int)mod(old_id + 1, old_n)) {
      flush_detnet(p, GTM_DROP_BOUNDARY);
    }
  }
  record_boundary(p, m.clock);
}

/* A PTP step starts a derivation of the grid. The old schedule keeps counting
   on the advance alone, so a boundary that falls due meanwhile is issued as
   usual, and the outcome takes effect STEP_OUTCOME clocks after the step,
   classified against the cycle the port is in then (cycle timer page). */
#define STEP_OUTCOME 79

static void step_start(int p, long long ticks) {
  port_t *pt = &m.port[p];
  pt->step_clock = m.clock;
  pt->step_ticks = ticks;
  pt->step_shift += ticks;

  /* A cycle kept across a backward step is stretched, not repeated, so its
     frames may leave from the stepped node time on, before the boundary it
     began at */
  if (ticks < 0) {
    int i = (int)mod(pt->b, BHIST);
    if (m.now < pt->bstart[i]) pt->bstart[i] = m.now;
  }
  pt->step_due = m.clock + STEP_OUTCOME;
  for (int i = pt->seq.head; i != -1; i = m.frames[i].next) {
    m.frames[i].step_hit = 1;
    m.frames[i].v[GTM_V_FIT] = FIT_MAY;
  }
  pt->seq_state = 2;
}

static void step_outcome(int p) {
  port_t *pt = &m.port[p];
  bank_t *bk = active(p);
  long long ns = m.now >> 16;
  long long k2 = floordiv(ns - bk->phase, bk->tc);
  pt->step_due = -1;
  pt->step_shift = 0;

  /* The running cycle is now longer or shorter: its frames may or may not leave */
  for (int i = pt->seq.head; i != -1; i = m.frames[i].next) {
    m.frames[i].step_hit = 1;
    m.frames[i].v[GTM_V_FIT] = FIT_MAY;
  }
  pt->seq_state = 2;
  if (k2 == pt->k || k2 == pt->k - 1) {
    return;
  }
  if (k2 >= pt->k + 1 && k2 <= pt->k + bk->n - 1) {
    while (pt->k < k2) {
      issue_boundary(p);
      start_cycle(p);

      /* Frames committed before the step, early ones included, may be
         dropped by it, and are counted as PTP step or boundary drops */
      for (int i = pt->seq.head; i != -1; i = m.frames[i].next) {
        m.frames[i].step_hit = 1;
        m.frames[i].v[GTM_V_FIT] = FIT_MAY;
      }
      pt->seq_state = 2;
    }
    return;
  }
  flush_detnet(p, GTM_DROP_PTP_STEP);
  pt->k = k2;
  pt->b++;
  pt->id = (int)mod(k2, bk->n);
  pt->next_ns = bk->phase + (k2 + 1) * bk->tc;
  pt->resyncs++;
  record_boundary(p, m.clock);
  start_cycle(p);
}

long long gtm_bcount(int port) { return m.port[port].b; }
int gtm_cycle_id(int port) { return m.port[port].id; }

long long gtm_boundary_ns(int port, long long bcount) {
  port_t *pt = &m.port[port];
  if (bcount > pt->b || bcount < pt->b - BHIST + 1) return NO_TIME;
  return pt->bstart[mod(bcount, BHIST)] >> 16;
}

/* Whether a decision at this clock sees a settled cycle on the port */
int gtm_quiet(int port, long long clock, int margin) {
  port_t *pt = &m.port[port];
  if (!pt->running) return 1;
  long long last = pt->bclock[mod(pt->b, BHIST)];
  if (clock >= last + m.publish_min - margin && clock <= last + m.publish_max + margin) return 0;
  if (clock <= pt->step_clock + m.step_settle + margin) return 0;
  long long ahead_ns = pt->next_ns - (m.now >> 16);
  long long next = m.clock + (ahead_ns * 2 + 4) / 5;
  if (clock >= next + m.publish_min - margin - 1 && clock <= next + m.publish_max + margin) return 0;
  return 1;
}

/* Cycle a decision sees: the new cycle is published a fixed number of clocks
   after its boundary falls due, so a decision before that sees the old one */
enum { VIEW_NEW = 0, VIEW_OLD, VIEW_OPEN };

static int cycle_view(int p, long long clock) {
  port_t *pt = &m.port[p];
  long long last = pt->bclock[mod(pt->b, BHIST)];
  if (clock < pt->step_clock + m.step_settle) return VIEW_OPEN;
  if (pt->b <= m.bcount_start) return VIEW_NEW;
  if (clock < last + m.publish_min) return VIEW_OLD;
  if (clock < last + m.publish_max) return VIEW_OPEN;
  return VIEW_NEW;
}

/* Largest amount, in ticks, by which the scheduler's time to the boundary,
   less its guard, falls short of the node time on the clock a commit takes
   effect. The time left is published for that clock and taken one clock of
   drain short, and every head of a decision meets that one room. It is
   rounded down to whole nanoseconds and to sixteenths of a byte with a rate
   rounded down, and the guard is rounded up. */
#define REMAIN_SHORT_CLOCKS 1

static long long remain_short(int p) {
  bank_t *bk = active(p);
  long long rate = 4096000000LL / bk->byte_fs;
  long long drain = rate * 5 / 512;
  long long remain_max = bk->tc < 65535 ? bk->tc : 65535;

  /* Add the drain and the two roundings in sixteenths of a byte */
  long long fs = ((REMAIN_SHORT_CLOCKS * drain + 2) * bk->byte_fs + 15) / 16;

  /* Add the whole nanosecond and the rate's rounding over the time left */
  fs += 1000000 + (remain_max * (4096000000LL % bk->byte_fs) + 4095) / 4096;

  /* Allow one clock as a tolerance, not a specification rule: the fit test's two inputs come from different stages */
  fs += 2500000;
  return (fs * 65536 + 999999) / 1000000;
}

/* Running cycle of a port: departure order and fit */
static void fit_frame(int p, int id, long long arrival) {
  port_t *pt = &m.port[p];
  bank_t *bk = active(p);
  frame_t *f = &m.frames[id];
  long long start = pt->bstart[mod(pt->seq_b, BHIST)];
  long long limit = (pt->next_ns - bk->guard) << 16;
  long long limit_pess = limit - remain_short(p);
  long long w = wire_ticks(p, f->length);
  long long clock_ticks = 5LL * 65536 / 2;
  long long pess_now = (arrival > start ? arrival : start) + (m.publish_max + 8) * clock_ticks;
  long long pess_start = pess_now + ((long long)bk->allowance << 16);

  /* The first frames of a cycle can be committed early and held, so at best
     they start at the boundary itself. A later frame needs the read path. */
  long long opt_start = arrival > start ? arrival + ((long long)bk->allowance << 16) : start;
  f->opt_from = opt_start;

  /* A frame that arrives mid-cycle can wait behind committed best effort */
  if (arrival > start) pess_start += ((long long)bk->lead << 16) + wire_ticks(p, GTM_MAX_FRAME);
  if (pt->opt_end > opt_start) opt_start = pt->opt_end;
  if (pt->pess_end > pess_start) pess_start = pt->pess_end;
  pt->opt_end = opt_start + w;
  pt->pess_end = pess_start + w;
  f->pess_end = pt->pess_end;

  if (pt->seq_state == 2) {
    f->step_hit = 1;
    f->v[GTM_V_FIT] = FIT_MAY;
  } else if (pt->seq_state == -1 || pt->opt_end > limit) {
    pt->seq_state = -1;
    f->v[GTM_V_FIT] = FIT_MUST_LEAVE;
  } else if (pt->seq_state == 1 && pt->pess_end <= limit_pess) {
    f->v[GTM_V_FIT] = FIT_MUST;
  } else {
    pt->seq_state = 0;
    f->v[GTM_V_FIT] = FIT_MAY;
  }
  f->in_seq = 1;
  list_push(&pt->seq, id);
}

static void start_cycle(int p) {
  port_t *pt = &m.port[p];
  list_t *q = &pt->cq[pt->id];
  for (int i = pt->seq.head; i != -1; i = m.frames[i].next) m.frames[i].in_seq = 0;
  pt->seq.head = -1;
  pt->seq.tail = -1;
  pt->seq.count = 0;
  pt->seq_b = pt->b;
  pt->opt_end = 0;
  pt->pess_end = 0;
  pt->seq_state = 1;

  /* Take every current frame of the queue and remove stale ones */
  int stale[4096];
  int nstale = 0;
  int i = q->head;
  int n = q->count;
  while (n-- > 0 && i != -1) {
    int next = m.frames[i].next;
    frame_t *f = &m.frames[i];
    if (f->v[GTM_V_TARGET_B] == pt->b) {
      list_remove(q, i);
      fit_frame(p, i, 0);
    } else if (f->v[GTM_V_TARGET_B] < pt->b && nstale < 4096) {
      list_remove(q, i);
      stale[nstale++] = i;
    }
    i = next;
  }
  leave_list(p, stale, nstale, GTM_DROP_STALE);
}

/* The port's MAC held a first beat back for a clock while its wire was idle.
   Every DetNet frame of the running cycle that has not left starts a clock
   later than its latest bound allowed, and no earlier than the next clock. A
   frame that cannot then end before its boundary even alone is dropped at
   departure, and one that already passed the check would leave late, which
   the departure check of its times reports. A frame that can end between the
   guard and the boundary may go either way, because the model does not know
   whether it passed the check before the wait. Frames committed behind a
   dropped one are checked on their own and may leave. */
void gtm_mac_wait(int port) {
  port_t *pt = &m.port[port];
  bank_t *bk = active(port);
  long long clock_ticks = 5LL * 65536 / 2;
  long long limit = pt->next_ns << 16;
  long long limit_pess = ((pt->next_ns - bk->guard) << 16) - remain_short(port);
  long long earliest = m.now + clock_ticks;
  if (!pt->running) return;
  m.mac_waits[port]++;
  pt->pess_end += clock_ticks;
  for (int i = pt->seq.head; i != -1; i = m.frames[i].next) {
    frame_t *f = &m.frames[i];
    long long from = f->opt_from > earliest ? f->opt_from : earliest;
    f->pess_end += clock_ticks;
    if (pt->seq_state == 2 || f->v[GTM_V_FATE] != FATE_QUEUED || f->depart_seen) continue;
    if (from + wire_ticks(port, f->length) > limit) {
      f->v[GTM_V_FIT] = FIT_MUST_LEAVE;
    } else if (f->v[GTM_V_FIT] == FIT_MUST && f->pess_end > limit_pess) {
      f->v[GTM_V_FIT] = FIT_MAY;
      pt->seq_state = 0;
    }
  }
}

long long gtm_mac_waits(int port) { return m.mac_waits[port]; }

/* Release of a frame's cells from its account. The buffer reports a free at
   some point before the frame reaches the MAC, so the model keeps the cells
   of recent departures as possibly still held. */
static void release(frame_t *f) {
  int p = f->port;
  settle_open(f);
  refund_t *late = &m.recent[m.nrecent++ % RECENT];
  late->visible_clock = m.clock + m.release_delay;
  late->kind = f->v[GTM_V_DETNET] && !f->be_origin ? 0 : 1;
  late->port = p;
  late->cls = (int)f->v[GTM_V_QUEUE];
  late->cells = (int)charge_of(f);
  late->stored = (int)f->v[GTM_V_CELLS];
  m.queued_cells[p] -= f->v[GTM_V_CELLS];
  account(f, -1);
}

/* Cells of a frame that no queue holds, freed some time after its fate */
static void reclaim(frame_t *f) {
  refund_t *late = &m.recent[m.nrecent++ % RECENT];
  late->visible_clock = m.clock + m.release_delay;
  late->kind = 2;
  late->port = f->port;
  late->cls = 0;
  late->cells = 0;
  late->stored = f->cells_max;
}

static void count_drop(frame_t *f, int reason) {
  m.drops[f->port][reason]++;
  if (f->v[GTM_V_AMBIGUOUS]) m.drops_open[f->port][reason]++;
}

/* Frames of a closed cycle that did not leave, by the port's boundary rule */
static void leave_list(int p, int *ids, int count, int reason) {
  bank_t *bk = active(p);
  long long cells = 0;
  for (int i = 0; i < count; i++) cells += charge_of(&m.frames[ids[i]]);
  int c = bk->demote_class;
  long long free_shared = m.shared_cells - m.shared_used;
  long long threshold = ((free_shared < 0 ? 0 : free_shared) << alpha_code(c)) >> 6;
  int demote = bk->demote && cells <= free_shared && m.class_used[p][c] + cells <= threshold;
  for (int i = 0; i < count; i++) {
    frame_t *f = &m.frames[ids[i]];
    settle_open(f);
    account(f, -1);
    f->in_seq = 0;
    if (demote) {
      f->be_origin = 1;
      f->v[GTM_V_FATE] = FATE_DEMOTED;
      f->v[GTM_V_QUEUE] = c;
      f->ready_clock = m.clock;
      account(f, 1);
      list_push(&m.port[p].be[c], ids[i]);
      f->in_be = 1;
      if (f->tag_kind == 1) {
        f->v[GTM_V_EXPECT_VALUE] = bk->demote_tc;
      } else if (f->tag_kind >= 2) {
        f->v[GTM_V_EXPECT_VALUE] = bk->demote_dscp;
      }
    } else {
      f->v[GTM_V_FATE] = FATE_LEFT;
      m.queued_cells[p] -= f->v[GTM_V_CELLS];
      reclaim(f);
      count_drop(f, reason);
      if (f->step_hit) {
        m.drops_open[p][GTM_DROP_BOUNDARY]++;
        m.drops_open[p][GTM_DROP_PTP_STEP]++;
      }
    }
  }
}

static void flush_detnet(int p, int reason) {
  port_t *pt = &m.port[p];
  int ids[4096];
  int count = 0;
  for (int q = 0; q < GTM_MAX_N; q++) {
    while (pt->cq[q].count > 0 && count < 4096) {
      int id = pt->cq[q].head;
      list_remove(&pt->cq[q], id);
      m.frames[id].v[GTM_V_AMBIGUOUS] = 1;
      ids[count++] = id;
    }
  }
  leave_list(p, ids, count, reason);
}

/* Close the cycle the port left: what did not depart was left at the boundary */
static void settle_out_before(int p, int q, int id);

static void close_cycle(int p, long long b) {
  port_t *pt = &m.port[p];
  int ids[4096];
  int count = 0;
  {
    int keep = 0;
    for (int i = 0; i < m.out_count[p][GTM_CLASSES]; i++) {
      frame_t *o = &m.frames[m.out_list[p][GTM_CLASSES][i]];
      if (o->open_state != 2) continue;
      if (o->alt_target >= 0 && o->alt_target <= b) {
        settle_open(o);
      } else {
        m.out_list[p][GTM_CLASSES][keep++] = m.out_list[p][GTM_CLASSES][i];
      }
    }
    m.out_count[p][GTM_CLASSES] = keep;
  }
  while (m.scan_from < m.nframes && m.frames[m.scan_from].v[GTM_V_STATE] &&
         (m.frames[m.scan_from].v[GTM_V_DROP] != GTM_DROP_NONE || m.frames[m.scan_from].depart_seen ||
          m.frames[m.scan_from].v[GTM_V_FATE] != FATE_QUEUED))
    m.scan_from++;
  for (int i = m.scan_from; i < m.nframes; i++) {
    frame_t *f = &m.frames[i];
    if (f->port != p || !f->v[GTM_V_DETNET] || f->be_origin) continue;
    if (f->v[GTM_V_DROP] != GTM_DROP_NONE || f->v[GTM_V_FATE] != FATE_QUEUED) continue;
    if (f->v[GTM_V_TARGET_B] != b || f->waiting) continue;
    if (f->v[GTM_V_FIT] == FIT_MUST && !f->v[GTM_V_AMBIGUOUS]) {
      fail("port %d cycle b=%lld: frame %d (pipe %d, %d bytes, decided at clock %lld) was due to leave and did not",
           p, b, i, f->pipe, f->length, f->decide_clock);
    }
    for (int q = 0; q < GTM_MAX_N; q++) list_remove(&pt->cq[q], i);
    if (f->in_seq) list_remove(&pt->seq, i);
    if (count < 4096) ids[count++] = i;
  }
  leave_list(p, ids, count, GTM_DROP_BOUNDARY);
}

/* Parser, from the frame's own bytes */
static void parse(frame_t *f, int tag_mode) {
  const unsigned char *h = f->head;
  int len = f->head_len;
  int at = 12;
  int type;
  f->tag_kind = 0;
  f->tag_offset = 0;
  f->in_cycle = -1;
  if (len < 14) return;
  type = h[at] << 8 | h[at + 1];
  for (int v = 0; v < 2 && (type == 0x8100 || type == 0x88a8); v++) {
    at += 4;
    if (at + 2 > len) return;
    type = h[at] << 8 | h[at + 1];
  }
  at += 2;
  if (tag_mode > 4) return;
  if (tag_mode <= 3) {
    if (type != 0x8847 && type != 0x8848) return;
    for (int depth = 0; depth < 4; depth++) {
      int o = at + depth * 4;
      if (o + 4 > len) return;
      int bos = h[o + 2] & 1;
      if (depth == tag_mode) {
        f->tag_kind = 1;
        f->tag_offset = o;
        f->tc_value = (h[o + 2] >> 1) & 7;
        f->in_cycle = f->tc_value;
        return;
      }
      if (bos) return;
    }
    return;
  }
  if (type == 0x0800 && at + 20 <= len) {
    f->tag_kind = 2;
    f->tag_offset = at;
    f->dscp_value = h[at + 1] >> 2;
  } else if (type == 0x86dd && at + 40 <= len) {
    f->tag_kind = 3;
    f->tag_offset = at;
    f->dscp_value = ((h[at] & 0x0f) << 2) | (h[at + 1] >> 6);
  }
}

/* Cells of a frame between the fewest and the most the write lane can take */
static void frame_cells(frame_t *f) {
  int beats = beats_of(f->length);
  int cells = (beats + GTM_BEATS_PER_CELL - 1) / GTM_BEATS_PER_CELL;

  /* A short frame fits one cell, a long one is charged its worst placement */
  f->cells_length = beats <= 3 ? 1 : (beats + GTM_BEATS_PER_CELL - 1 + 3) / GTM_BEATS_PER_CELL;
  if (m.charge_by_length) {
    f->cells_budget = f->cells_length;
  } else {
    f->cells_budget = beats <= 1 ? 1 : cells + 1;
  }
  if (m.short_one_cell && beats <= 3) {
    f->cells_min = f->cells_max = 1;
  } else if (m.cells_exact) {
    int pos = (int)mod(f->first_clock + m.window_offset, GTM_BEATS_PER_CELL);
    int first = GTM_BEATS_PER_CELL - pos;
    int rest = beats > first ? beats - first : 0;
    f->cells_min = f->cells_max = 1 + (rest + GTM_BEATS_PER_CELL - 1) / GTM_BEATS_PER_CELL;
    /* Every pause inside the frame can end a cell early */
    f->cells_max += f->stalls;
    if (f->stalls) f->cells_min = (beats + GTM_BEATS_PER_CELL - 1) / GTM_BEATS_PER_CELL;
  } else {
    f->cells_min = (beats + GTM_BEATS_PER_CELL - 1) / GTM_BEATS_PER_CELL;
    f->cells_max = 1 + (beats - 1 + GTM_BEATS_PER_CELL - 1) / GTM_BEATS_PER_CELL;
  }
}

/* Account checks, against the start-of-clock value less earlier same-clock requests */
typedef struct {
  long long reserve[GTM_PORTS];
  long long shared;
  long long cls[GTM_PORTS][GTM_CLASSES];
  long long base_reserve[GTM_PORTS];
  long long base_shared;
  long long base_cls[GTM_PORTS][GTM_CLASSES];
} same_clock_t;

static long long refund_pending(int kind, int port, int cls) {
  long long cells = 0;
  for (int i = 0; i < m.nrefunds; i++) {
    refund_t *r = &m.refunds[i];
    if (r->visible_clock <= m.clock || r->kind != kind) continue;
    if (kind == 0 && r->port == port) cells += r->cells;
    if (kind == 1 && port < 0) cells += r->cells;
    if (kind == 1 && port >= 0 && r->port == port && r->cls == cls) cells += r->cells;
  }
  return cells;
}

static long long pending_cells(int p) { return m.queued_cells[p]; }

/* Cells of recent departures that the accounts may still hold */
static long long recent_cells(int kind, int port, int cls) {
  long long cells = 0;
  int count = m.nrecent < RECENT ? m.nrecent : RECENT;
  for (int i = 0; i < count; i++) {
    refund_t *r = &m.recent[i];
    if (r->visible_clock <= m.clock || r->kind != kind) continue;
    if (kind == 0 && r->port == port) cells += r->cells;
    if (kind == 1 && port < 0) cells += r->cells;
    if (kind == 1 && port >= 0 && r->port == port && r->cls == cls) cells += r->cells;
  }
  return cells;
}

static void add_refund(int kind, int port, int cls, int cells) {
  if (m.nrefunds < 64) {
    refund_t *r = &m.refunds[m.nrefunds++];
    r->visible_clock = m.clock + m.refund_lag;
    r->kind = kind;
    r->port = port;
    r->cls = cls;
    r->cells = cells;
  }
}

/* Group floor: a best-effort frame needs every group above its share of the unused reserves and headroom */
static int group_floor_ok(long long shared, int optimistic) {
  long long unused = 0, reserved = 0, used = shared;
  for (int p = 0; p < GTM_PORTS; p++) {
    long long left = m.reserve_cells[p] - m.reserve_used[p];
    unused += left > 0 ? left : 0;
    reserved += m.reserve_cells[p];
    used += m.reserve_used[p];
  }
  long long headroom = m.buf_cells - reserved - m.shared_cells;
  if (headroom < 0) headroom = 0;
  long long floor = (unused + headroom) / 4;
  /* Cells in flight and how unevenly frees spread over the groups are not
     known here, so up to 200 cells a group are left open */
  long long spread = optimistic ? 0 : 4 * 200;
  long long group_free = (m.buf_cells - used - spread) / 4;
  return group_free >= floor;
}

static int admit(frame_t *f, same_clock_t *sc, int *ambiguous) {
  int p = f->port;
  int cells = (int)charge_of(f);
  int cells_min = m.charge_by_length ? cells : f->cells_min;
  long long slack = m.release_slack;
  if (f->v[GTM_V_DETNET]) {
    long long used = sc->base_reserve[p] + refund_pending(0, p, 0) + sc->reserve[p];
    long long pend = pending_cells(p);
    long long lo = used - (pend < slack ? pend : slack) - m.reserve_open[p] - m.in_reserve[p];
    sc->reserve[p] += cells;
    int hi_ok = used + recent_cells(0, p, 0) + m.out_reserve[p] + cells <= m.reserve_cells[p];
    int lo_ok = lo + cells_min <= m.reserve_cells[p];
    *ambiguous = hi_ok != lo_ok;
    if (!hi_ok) add_refund(0, p, 0, cells);
    return hi_ok ? GTM_DROP_NONE : GTM_DROP_RESERVE_FULL;
  }
  int c = f->cls;
  long long shared = sc->base_shared + refund_pending(1, -1, 0) + sc->shared;
  long long used = sc->base_cls[p][c] + refund_pending(1, p, c) + sc->cls[p][c];
  long long pend = pending_cells(p);
  long long give = pend < slack ? pend : slack;
  sc->shared += cells;
  sc->cls[p][c] += cells;
  long long free_hi = m.shared_cells - shared;
  long long free_lo = free_hi + give + m.shared_open + m.in_shared;
  long long shared_late = recent_cells(1, -1, 0) + m.out_shared;
  long long used_late = recent_cells(1, p, c) + m.out_class[p][c];
  free_hi -= shared_late;
  int pool_hi = shared + shared_late + cells <= m.shared_cells;
  int pool_lo = shared - give - m.shared_open - m.in_shared + cells_min <= m.shared_cells;
  int floor_hi = group_floor_ok(shared + shared_late, 0);
  int floor_lo = group_floor_ok(shared - give - m.shared_open - m.in_shared, 1);
  int thr_hi = used + used_late + cells <= ((free_hi < 0 ? 0 : free_hi) << alpha_code(c)) >> 6;
  int thr_lo = used - give - m.class_open[p][c] - m.in_class[p][c] + cells_min <= (free_lo << alpha_code(c)) >> 6;
  int reason = !(pool_hi && floor_hi) ? GTM_DROP_POOL_FULL : !thr_hi ? GTM_DROP_CLASS_THRESHOLD : GTM_DROP_NONE;
  *ambiguous = (pool_hi && floor_hi && thr_hi) != (pool_lo && floor_lo && thr_lo) || m.be_open;
  if (reason != GTM_DROP_NONE) add_refund(1, p, c, cells);
  return reason;
}

/* Mapper: outgoing cycle, window and budget for a transit frame */
static int map_transit(frame_t *f, int cur_id, long long cur_b, int *queue, long long *target, int commit) {
  bank_t *bk = active(f->port);
  if_entry_t *e = &m.ifs[f->iface][f->port][m.port[f->port].bank];
  int n = bk->n;
  if (f->in_cycle >= n) return GTM_DROP_NO_TAG;
  int out = (int)mod(f->in_cycle + e->offset, n);
  int d = (int)mod(out - cur_id, n);
  *queue = out;
  *target = cur_b + d;
  if (d < bk->dmin) return GTM_DROP_LATE;
  if (d > bk->dmax) return GTM_DROP_EARLY;
  slot_t *s = slot_of(m.budget[f->iface][f->port], *target);
  long long bytes = f->length + m.budget_extra;
  if (s->bytes + bytes > e->bytes || s->cells + f->cells_budget > e->cells) return GTM_DROP_OVER_BUDGET;
  if (commit) {
    s->bytes += bytes;
    s->cells += f->cells_budget;
  }
  return GTM_DROP_NONE;
}

/* Regulator: earliest cycle with room in the flow's contract */
static int regulate(frame_t *f, int cur_id, long long cur_b, int *queue, long long *target, int commit) {
  bank_t *bk = active(f->port);
  int pbank = m.port[f->port].bank;
  long long cbytes = m.flow_bytes[f->pipe][f->flow][pbank];
  long long ccells = m.flow_cells[f->pipe][f->flow][pbank];
  long long bytes = f->length + m.budget_extra;
  slot_t *slots = contract_slots(f->pipe, f->flow);
  int last = bk->pe_look < bk->n - 1 ? bk->pe_look : bk->n - 1;
  for (int k = bk->pe_dmin; k <= last; k++) {
    slot_t *s = slot_of(slots, cur_b + k);
    if (s->bytes + bytes <= cbytes && s->cells + f->cells_budget <= ccells) {
      *queue = (int)mod(cur_id + k, bk->n);
      *target = cur_b + k;
      if (commit) {
        s->bytes += bytes;
        s->cells += f->cells_budget;
      }
      return GTM_DROP_NONE;
    }
  }
  return GTM_DROP_OVER_CONTRACT;
}

/* Parser checks, first reason in the parser's order */
static int parser_checks(frame_t *f, if_entry_t *e, bank_t *bk) {
  int detnet = f->cls == 8 || f->cls == 9;
  if (f->keep_error) return GTM_DROP_BAD_KEEP;
  if (f->length > GTM_MAX_FRAME) return GTM_DROP_GIANT;
  if (f->length < GTM_MIN_FRAME) return GTM_DROP_RUNT;
  if (f->cls > 9) return GTM_DROP_BAD_CLASS;
  if (f->cls == 9 && !m.build_ip) return GTM_DROP_PE_NOT_BUILT;
  if (!detnet) return GTM_DROP_NONE;
  if (e->tag_mode == 4 && !m.build_ip) return GTM_DROP_IP_NOT_BUILT;
  parse(f, e->tag_mode);
  if (f->tag_kind == 0) return GTM_DROP_NO_TAG;
  if (f->tag_kind >= 2 && f->cls == 8) {
    int entry = bk->dscp2c[f->dscp_value];
    if (!(entry & 8)) return GTM_DROP_NO_TAG;
    f->in_cycle = entry & 7;
  }
  return GTM_DROP_NONE;
}

/* Mapper checks ahead of the cycle mapping, first reason in the mapper's order */
static int mapper_checks(frame_t *f, if_entry_t *e, port_t *pt) {
  if (m.if_pipe[f->iface] != f->pipe) return GTM_DROP_IF_WRONG_PIPE;
  if (f->cls < 8) return GTM_DROP_NONE;
  if (f->cls == 9) {
    if (!m.build_pe) return GTM_DROP_PE_NOT_BUILT;
    if (m.flow_port[f->pipe][f->flow] != f->port) return GTM_DROP_FLOW_PORT;
    if (!pt->running) return GTM_DROP_PORT_DISABLED;
    return GTM_DROP_NONE;
  }
  if (!e->enable) return GTM_DROP_IF_DISABLED;
  if (!pt->running) return GTM_DROP_PORT_DISABLED;
  return GTM_DROP_NONE;
}

static void decide(int id) {
  frame_t *f = &m.frames[id];
  port_t *pt = &m.port[f->port];
  int detnet = f->cls == 8 || f->cls == 9;
  int queue = f->cls & 7;
  long long target = -1;
  if_entry_t *e = &m.ifs[f->iface][f->port][pt->bank];
  bank_t *bk = active(f->port);
  int drop;

  f->decide_ns = m.now;
  f->decide_b = pt->b;
  f->decide_bclock = pt->bclock[mod(pt->b, BHIST)];
  f->v[GTM_V_DETNET] = detnet;
  f->v[GTM_V_STATE] = 1;
  f->v[GTM_V_TAG_OFFSET] = -1;

  drop = parser_checks(f, e, bk);
  if (drop == GTM_DROP_NONE) drop = mapper_checks(f, e, pt);

  /* Mapper or regulator, and the other side of a boundary that is still open */
  if (drop == GTM_DROP_NONE && detnet) {
    int view = cycle_view(f->port, m.clock);
    int open = view == VIEW_OPEN;
    int prev_id = pt->bid[mod(pt->b - 1, BHIST)];
    int use_id = view == VIEW_OLD ? prev_id : pt->id;
    long long use_b = view == VIEW_OLD ? pt->b - 1 : pt->b;
    int alt_queue = -1;
    long long alt_target = -1;
    int alt_drop = GTM_DROP_NONE;
    if (open) {
      alt_drop = f->cls == 8 ? map_transit(f, prev_id, pt->b - 1, &alt_queue, &alt_target, 0)
                             : regulate(f, prev_id, pt->b - 1, &alt_queue, &alt_target, 0);
    }
    f->decide_b = use_b;
    drop = f->cls == 8 ? map_transit(f, use_id, use_b, &queue, &target, 1)
                       : regulate(f, use_id, use_b, &queue, &target, 1);
    if (open && (alt_drop != drop || alt_target != target)) {
      f->v[GTM_V_AMBIGUOUS] = 1;
      f->v[GTM_V_ALT_DROP] = alt_drop;
      f->v[GTM_V_ALT_QUEUE] = alt_queue;
      f->v[GTM_V_ALT_TAG] = mod(alt_target, GTM_TAG_MOD);
      f->alt_target = alt_target;
    }

    /* Keep the flow's counter open while either side may be over contract */
    if (open && (alt_drop == GTM_DROP_OVER_CONTRACT) != (drop == GTM_DROP_OVER_CONTRACT)) {
      f->flow_open = 1;
      m.flow_over_open[f->pipe * GTM_FLOWS + f->flow]++;
    }
  }

  f->v[GTM_V_DROP] = drop;
  f->v[GTM_V_QUEUE] = queue;
  f->v[GTM_V_TARGET_B] = target;
  f->v[GTM_V_TAG] = target >= 0 ? mod(target, GTM_TAG_MOD) : 0;
  f->v[GTM_V_CELLS] = f->cells_max;
  f->v[GTM_V_CHARGE] = charge_of(f);
  f->v[GTM_V_FIT] = FIT_UNKNOWN;

  /* Egress marking of a DetNet frame */
  if (detnet && drop == GTM_DROP_NONE) {
    f->v[GTM_V_TAG_OFFSET] = f->tag_offset;
    f->v[GTM_V_EXPECT_KIND] = f->tag_kind;
    f->v[GTM_V_EXPECT_VALUE] = f->tag_kind == 1 ? queue : bk->c2dscp[queue];
  } else {
    f->v[GTM_V_EXPECT_KIND] = 0;
    f->v[GTM_V_EXPECT_VALUE] = -1;
  }
}

/* Enqueue: the frame joins its queue, and its account now holds the cells
   it took, which the model knows only between the fewest and the charge */
static void place(int id) {
  frame_t *f = &m.frames[id];
  port_t *pt = &m.port[f->port];
  f->waiting = 0;
  f->ready_clock = f->enqueue_clock;
  m.queued_cells[f->port] += f->v[GTM_V_CELLS];
  if (m.charge_by_length) {
    account(f, -1);
    f->open = charge_of(f) - f->cells_min;
    account(f, 1);
  }
  if (!f->v[GTM_V_DETNET]) {
    list_push(&pt->be[f->cls], id);
    f->in_be = 1;
    return;
  }
  if (f->v[GTM_V_TARGET_B] == pt->seq_b) {
    fit_frame(f->port, id, m.now + (2LL * 5 * 65536) / 2);
  } else {
    list_push(&pt->cq[f->v[GTM_V_QUEUE]], id);
  }
}

/* Admission: the frame is charged now and enqueued at its enqueue clock */
static void enqueue(int id) {
  frame_t *f = &m.frames[id];
  f->v[GTM_V_FATE] = FATE_QUEUED;
  account(f, 1);
  if (f->enqueue_clock <= m.clock) {
    place(id);
  } else if (m.nwaiting < (int)(sizeof(m.waiting) / sizeof(m.waiting[0]))) {
    f->waiting = 1;
    m.waiting[m.nwaiting++] = id;
  } else {
    fail("more than %d admitted frames waiting for their enqueue", m.nwaiting);
  }
}

/* Keep a refused open frame on its class queue's list, DetNet apart */
static void remember_out(int id) {
  frame_t *f = &m.frames[id];
  int q = f->v[GTM_V_DETNET] ? GTM_CLASSES : (int)f->v[GTM_V_QUEUE];
  int p = f->port;
  if (m.out_count[p][q] == m.out_cap[p][q]) {
    m.out_cap[p][q] = m.out_cap[p][q] ? 2 * m.out_cap[p][q] : 256;
    m.out_list[p][q] = (int *)realloc(m.out_list[p][q], (size_t)m.out_cap[p][q] * sizeof(int));
  }
  m.out_list[p][q][m.out_count[p][q]++] = id;
}

/* Settle the refused open frames of a list up to a frame id, or all */
static void settle_out_before(int p, int q, int id) {
  int keep = 0;
  for (int i = 0; i < m.out_count[p][q]; i++) {
    frame_t *f = &m.frames[m.out_list[p][q][i]];
    if (f->open_state != 2) continue;
    if (id < 0 || m.out_list[p][q][i] < id) {
      settle_open(f);
    } else {
      m.out_list[p][q][keep++] = m.out_list[p][q][i];
    }
  }
  m.out_count[p][q] = keep;
}

/* A best-effort departure shows that every earlier open frame of its class
   queue that has not left was refused: class queues keep decision order */
static void settle_class_before(int p, int cls, int id) {
  list_t *q = &m.port[p].be[cls];
  settle_out_before(p, cls, id);
  while (q->count > 0 && q->head >= 0 && q->head < id) {
    int h = q->head;
    frame_t *f = &m.frames[h];
    if (!f->v[GTM_V_AMBIGUOUS] || f->v[GTM_V_ALT_DROP] == GTM_DROP_NONE || f->be_origin) break;
    list_remove(q, h);
    f->in_be = 0;
    m.queued_cells[p] -= f->v[GTM_V_CELLS];
    settle_open(f);
    account(f, -1);
    f->v[GTM_V_DROP] = f->v[GTM_V_ALT_DROP];
    f->v[GTM_V_FATE] = FATE_DROPPED;
  }
}

/* Enqueue of every admitted frame whose enqueue clock has come, oldest first */
static void enqueue_due(void) {
  int keep = 0;
  for (int i = 0; i < m.nwaiting; i++) {
    int id = m.waiting[i];
    if (m.frames[id].enqueue_clock <= m.clock) {
      if (m.frames[id].waiting) place(id);
    } else {
      m.waiting[keep++] = id;
    }
  }
  m.nwaiting = keep;
}

static long long target_of(frame_t *f) { return f->v[GTM_V_TARGET_B]; }

static void decide_clock(void) {
  same_clock_t sc;
  int order[256];
  int count = 0;
  memset(&sc, 0, sizeof(sc));
  memcpy(sc.base_reserve, m.reserve_used, sizeof(sc.base_reserve));
  memcpy(sc.base_cls, m.class_used, sizeof(sc.base_cls));
  sc.base_shared = m.shared_used;

  /* Parser and mapper at the decision point, in pipe order */
  for (int pipe = 0; pipe < GTM_PIPES; pipe++) {
    for (int i = 0; i < m.npending; i++) {
      frame_t *f = &m.frames[m.pending[i]];
      if (f->decide_clock == m.clock && f->pipe == pipe) decide(m.pending[i]);
    }
  }

  enqueue_due();

  /* Admission of the frames whose decisions arrive on this clock, in pipe order */
  for (int pipe = 0; pipe < GTM_PIPES; pipe++) {
    for (int i = 0; i < m.npending; i++) {
      frame_t *f = &m.frames[m.pending[i]];
      if (f->admit_clock == m.clock && f->pipe == pipe) order[count++] = m.pending[i];
    }
  }
  for (int i = 0; i < count; i++) {
    frame_t *f = &m.frames[order[i]];
    if (f->v[GTM_V_DROP] == GTM_DROP_NONE && !m.port_enable[f->port]) f->v[GTM_V_DROP] = GTM_DROP_PORT_DISABLED;
    if (f->v[GTM_V_DROP] == GTM_DROP_NONE) {
      int amb = 0;
      int reason = admit(f, &sc, &amb);
      if (amb) {
        f->v[GTM_V_AMBIGUOUS] = 1;
        int refusal = f->v[GTM_V_DETNET] ? GTM_DROP_RESERVE_FULL : GTM_DROP_POOL_FULL;
        f->v[GTM_V_ALT_DROP] = reason == GTM_DROP_NONE ? refusal : GTM_DROP_NONE;
        if (reason == GTM_DROP_NONE && !f->v[GTM_V_DETNET]) m.drops_open[f->port][GTM_DROP_CLASS_THRESHOLD]++;
        if (reason != GTM_DROP_NONE && !f->v[GTM_V_DETNET])
          m.drops_open[f->port][reason == GTM_DROP_POOL_FULL ? GTM_DROP_CLASS_THRESHOLD : GTM_DROP_POOL_FULL]++;
        f->v[GTM_V_ALT_QUEUE] = f->v[GTM_V_QUEUE];
        f->v[GTM_V_ALT_TAG] = f->v[GTM_V_TAG];
        f->alt_target = target_of(f);
      }
      f->v[GTM_V_DROP] = reason;
      if (amb && reason == GTM_DROP_NONE) {
        f->open_state = 1;
        open_charge(f, 1);
      } else if (amb) {
        f->open_state = 2;
        open_charge(f, 1);
        remember_out(order[i]);
      }
      if (reason == GTM_DROP_NONE) enqueue(order[i]);
      if (reason == GTM_DROP_NONE && f->v[GTM_V_AMBIGUOUS] && f->v[GTM_V_ALT_DROP] != GTM_DROP_NONE)
        m.drops_open[f->port][f->v[GTM_V_ALT_DROP]]++;
    }
    if (f->v[GTM_V_DROP] != GTM_DROP_NONE) {
      int r = (int)f->v[GTM_V_DROP];
      f->v[GTM_V_FATE] = FATE_DROPPED;
      reclaim(f);
      count_drop(f, r);
      if (r == GTM_DROP_LATE) m.if_count[f->iface][f->port][0]++;
      if (r == GTM_DROP_EARLY) m.if_count[f->iface][f->port][1]++;
      if (r == GTM_DROP_OVER_BUDGET) m.if_count[f->iface][f->port][2]++;
      if (r == GTM_DROP_OVER_CONTRACT) m.flow_over[f->pipe * GTM_FLOWS + f->flow]++;
    }
  }

  /* Drop admitted frames from the pending list */
  int keep = 0;
  for (int i = 0; i < m.npending; i++) {
    if (m.frames[m.pending[i]].admit_clock != m.clock) m.pending[keep++] = m.pending[i];
  }
  m.npending = keep;

  int keep_refunds = 0;
  for (int i = 0; i < m.nrefunds; i++) {
    if (m.refunds[i].visible_clock > m.clock) m.refunds[keep_refunds++] = m.refunds[i];
  }
  m.nrefunds = keep_refunds;
}

void gtm_clock(long long clock, long long ns, int frac, int step) {
  m.prev_now = m.now;
  m.clock = clock;
  m.now = (ns << 16) | (frac & 0xffff);
  if (!step && m.prev_now != 0) m.advance = m.now - m.prev_now;
  m.hist_ns[mod(clock, HIST)] = ns;
  m.hist_clock[mod(clock, HIST)] = clock;

  for (int p = 0; p < GTM_PORTS; p++) {
    port_t *pt = &m.port[p];
    if (m.port_enable[p] && !pt->running) enable_port(p);
    if (!pt->running) continue;
    if (step) step_start(p, m.now - m.prev_now - m.advance);
    if (pt->step_due >= 0 && clock >= pt->step_due) {
      step_outcome(p);
    } else if (((m.now - pt->step_shift) >> 16) >= pt->next_ns) {
      issue_boundary(p);
      start_cycle(p);
    }
    /* Close every cycle that ended long enough ago */
    while (pt->close_b < pt->b && clock >= pt->bclock[mod(pt->close_b + 1, BHIST)] + m.settle) {
      close_cycle(p, pt->close_b);
      pt->close_b++;
    }
  }
  decide_clock();
}

void gtm_byte(int value) {
  if (m.nbytes < (int)sizeof(m.bytes)) m.bytes[m.nbytes] = (unsigned char)value;
  m.nbytes++;
}

int gtm_frame(int pipe, long long last_clock, long long first_clock, int tuser, int flags) {
  if (m.nframes == m.cap) {
    m.cap = m.cap ? m.cap * 2 : 4096;
    m.frames = (frame_t *)realloc(m.frames, (size_t)m.cap * sizeof(frame_t));
  }
  int id = m.nframes++;
  frame_t *f = &m.frames[id];
  memset(f, 0, sizeof(*f));
  f->used = 1;
  f->pipe = pipe;
  f->tuser = tuser;
  f->port = tuser & 3;
  f->iface = (tuser >> 2) & 63;
  f->flow = (tuser >> 8) & (m.flows - 1);
  f->cls = (tuser >> 18) & 15;
  f->length = m.nbytes;
  f->keep_error = flags & 1;
  f->stalls = flags >> 1;
  f->first_clock = first_clock;
  f->last_clock = last_clock;
  f->decide_clock = last_clock + GTM_DECISION_POINT;
  f->admit_clock = last_clock + GTM_LAT_DECISION;
  f->enqueue_clock = last_clock + (m.enqueue_lag > GTM_LAT_DECISION ? m.enqueue_lag : GTM_LAT_DECISION);
  f->head_len = m.nbytes < HEADER_KEEP ? m.nbytes : HEADER_KEEP;
  memcpy(f->head, m.bytes, (size_t)f->head_len);
  f->next = -1;
  f->v[GTM_V_PIPE] = pipe;
  f->v[GTM_V_CLASS] = f->cls;
  f->v[GTM_V_IFACE] = f->iface;
  f->v[GTM_V_PORT] = f->port;
  f->v[GTM_V_LENGTH] = f->length;
  f->v[GTM_V_TARGET_B] = -1;
  f->v[GTM_V_EXPECT_VALUE] = -1;
  frame_cells(f);
  m.nbytes = 0;
  if (m.npending < 256) {
    m.pending[m.npending++] = id;
  } else {
    fail("more than 256 frames waiting for their decision");
  }
  if (f->decide_clock <= m.clock) fail("frame %d handed over after its decision point", id);
  return id;
}

long long gtm_verdict(int id, int field) {
  if (id < 0 || id >= m.nframes || field < 0 || field >= GTM_NUM_VFIELDS) return -1;
  if (field == GTM_V_IN_CYCLE) return m.frames[id].in_cycle;
  return m.frames[id].v[field];
}

int gtm_frames(void) { return m.nframes; }

int gtm_abi(void) { return GTM_NUM_FIELDS * 100 + GTM_NUM_VFIELDS; }

const char *gtm_error(void) { return m.error; }

int gtm_errors(void) { return m.errors; }

/* Resolve an open verdict to the side the departure shows */
static int resolve(frame_t *f, int id) {
  if (f->v[GTM_V_DROP] == GTM_DROP_NONE) return 0;
  if (!f->v[GTM_V_AMBIGUOUS] || f->v[GTM_V_ALT_DROP] != GTM_DROP_NONE) {
    fail("frame %d (interface %d, cycle %d) left port %d but was predicted dropped (reason %lld) at clock %lld "
         "with count %lld from clock %lld",
         id, f->iface, f->in_cycle, f->port, f->v[GTM_V_DROP], f->decide_clock, f->decide_b, f->decide_bclock);
    return 1;
  }
  m.drops[f->port][f->v[GTM_V_DROP]]--;
  m.drops_open[f->port][f->v[GTM_V_DROP]]--;
  if (f->v[GTM_V_DROP] == GTM_DROP_OVER_CONTRACT) m.flow_over[f->pipe * GTM_FLOWS + f->flow]--;
  if (f->v[GTM_V_DROP] == GTM_DROP_LATE) m.if_count[f->iface][f->port][0]--;
  if (f->v[GTM_V_DROP] == GTM_DROP_EARLY) m.if_count[f->iface][f->port][1]--;
  if (f->v[GTM_V_DROP] == GTM_DROP_OVER_BUDGET) m.if_count[f->iface][f->port][2]--;
  f->v[GTM_V_DROP] = GTM_DROP_NONE;
  f->v[GTM_V_QUEUE] = f->v[GTM_V_ALT_QUEUE];
  f->v[GTM_V_TAG] = f->v[GTM_V_ALT_TAG];
  f->v[GTM_V_TARGET_B] = f->alt_target;
  f->v[GTM_V_FATE] = FATE_QUEUED;
  settle_open(f);
  f->v[GTM_V_CELLS] = f->cells_max;
  f->ready_clock = f->enqueue_clock;
  m.queued_cells[f->port] += f->cells_max;
  account(f, 1);
  if (f->v[GTM_V_DETNET]) {
    f->v[GTM_V_TAG_OFFSET] = f->tag_offset;
    f->v[GTM_V_EXPECT_KIND] = f->tag_kind;
    f->v[GTM_V_EXPECT_VALUE] = f->tag_kind == 1 ? f->v[GTM_V_QUEUE] : active(f->port)->c2dscp[f->v[GTM_V_QUEUE]];
  }
  return 0;
}

/* Keep a best-effort departure for the DWRR replay, with the end of its
   cycle less the guard, by which the decision that sent it had to fit it */
static void log_best_effort(int port, int id, long long first_clock, long long start_ns) {
  frame_t *f = &m.frames[id];
  port_t *pt = &m.port[port];
  long long begun = gtm_boundary_ns(port, pt->b);
  long long end = start_ns >= begun ? pt->next_ns : begun;
  if (m.be_nlog == m.be_cap) {
    m.be_cap = m.be_cap ? 2 * m.be_cap : 4096;
    m.be_log = (int *)realloc(m.be_log, (size_t)m.be_cap * sizeof(int));
  }
  m.be_log[m.be_nlog++] = id;
  f->dep_first_clock = first_clock;
  f->dep_start_ns = start_ns;
  f->dep_limit_ns = end - active(port)->guard;
  f->dep_bank = pt->bank;
}

/* Earliest clock after u on which a late-released frame reaches the MAC: the
   take on u+4 and 12 clocks from the take (egress page, Early commit near a
   boundary). A step from u-7 on (u-6 when the announcement comes on u-4)
   finds the first early frame released. */
#define LATE_RELEASE_MAC 16
#define STEP_NEAR 7

/* Last clock after a step on which a last beat checked without the step
   reaches the MAC: checked up to s+10, presented 3 clocks later */
#define STEP_UNSEEN 13

int gtm_depart(int id, int port, long long first_clock, long long start_ns, long long end_ns, int aborted) {
  if (id < 0 || id >= m.nframes) {
    fail("unknown frame %d left port %d", id, port);
    return 1;
  }
  frame_t *f = &m.frames[id];
  port_t *pt = &m.port[port];
  int result = 0;
  if (f->depart_seen) {
    fail("frame %d left twice", id);
    return 1;
  }
  f->depart_seen = 1;

  /* Settle the flow's counter: a frame that left was not over contract */
  if (f->flow_open) {
    f->flow_open = 0;
    m.flow_over_open[f->pipe * GTM_FLOWS + f->flow]--;
  }
  if (!f->v[GTM_V_STATE]) {
    fail("frame %d left before its decision", id);
    return 1;
  }
  if (f->port != port) {
    fail("frame %d for port %d left port %d", id, f->port, port);
    return 1;
  }
  if (resolve(f, id)) return 1;
  if (f->waiting) {
    fail("frame %d left port %d before its enqueue at clock %lld", id, port, f->enqueue_clock);
    return 1;
  }
  if (f->v[GTM_V_FATE] == FATE_LEFT) {
    fail("frame %d left port %d after it was left at its boundary", id, port);
    return 1;
  }

  /* DetNet from a cycle queue: inside its cycle and in queue order */
  if (f->v[GTM_V_DETNET] && !f->be_origin) {
    long long b = f->v[GTM_V_TARGET_B];
    if (f->v[GTM_V_AMBIGUOUS] && f->alt_target >= 0 && f->alt_target != b) {
      long long alt_start = gtm_boundary_ns(port, f->alt_target);
      if (alt_start != NO_TIME && start_ns >= alt_start && start_ns < gtm_boundary_ns(port, b)) {
        b = f->alt_target;
        f->v[GTM_V_TARGET_B] = b;
        f->v[GTM_V_TAG] = mod(b, GTM_TAG_MOD);
        f->v[GTM_V_QUEUE] = f->v[GTM_V_ALT_QUEUE];
        f->v[GTM_V_EXPECT_VALUE] = f->tag_kind == 1 ? f->v[GTM_V_QUEUE] : active(port)->c2dscp[f->v[GTM_V_QUEUE]];
      }
    }
    long long start = gtm_boundary_ns(port, b);
    long long end = gtm_boundary_ns(port, b + 1);
    if (end == NO_TIME && b == pt->b) end = pt->next_ns;

    /* Released ahead of its boundary: nothing else of the cycle reaches the
       MAC before the earliest late release. Such a frame leaves whole after a
       step while it fits its cycle. A forward step reaches the limit of its
       last beat only from s+11, so a last beat checked before that can end
       past a cycle the step shortened. */
    int released = 0;
    int stepped = 0;
    long long end_stepped = end_ns;

    /* The departure's times are in the node time of its first beat, so a
       step while the frame is on the wire moves its end by the step */
    {
      long long wire_clocks = (end_ns - start_ns) * 2 / 5 + 1;
      if (pt->step_clock > first_clock && pt->step_clock <= first_clock + wire_clocks)
        end_stepped += pt->step_ticks >> 16;
    }
    if (start != NO_TIME) {
      long long u = pt->bclock[mod(b, BHIST)];
      long long last_clock = first_clock + beats_of(f->length) - 1;
      released = first_clock >= u && first_clock < u + LATE_RELEASE_MAC;
      stepped = released && pt->step_clock >= u - STEP_NEAR && last_clock <= pt->step_clock + STEP_UNSEEN;
    }
    if (released && aborted && end_stepped <= end - active(port)->guard) {
      fail("DetNet frame %d on port %d, released ahead of count b=%lld with its first beat at the MAC on u+%lld, was "
           "aborted although it ends at %lld ns, inside its cycle [%lld, %lld)",
           id, port, b, first_clock - pt->bclock[mod(b, BHIST)], end_stepped, start, end);
      result = 1;
    }
    if (released && !aborted && !stepped && end_stepped > end) {
      fail("DetNet frame %d on port %d, released ahead of count b=%lld, left whole although it ends at %lld ns, past "
           "its cycle [%lld, %lld)",
           id, port, b, end_stepped, start, end);
      return 1;
    }
    if (stepped && !aborted && end_ns > end) end = end_ns;

    /* The DSCP is written as the frame is released in its cycle, from the bank of that cycle */
    if (start != NO_TIME && f->tag_kind >= 2)
      f->v[GTM_V_EXPECT_VALUE] = m.bank[port][pt->bbank[mod(b, BHIST)]].c2dscp[f->v[GTM_V_QUEUE]];
    if (start == NO_TIME) {
      fail("DetNet frame %d left port %d before its cycle b=%lld began", id, port, b);
      return 1;
    }
    if (!aborted && (start_ns < start || end_ns > end)) {
      fail("DetNet frame %d on port %d left at [%lld, %lld] ns, outside its cycle b=%lld [%lld, %lld)", id, port,
           start_ns, end_ns, b, start, end);
      result = 1;
    }
    if (f->v[GTM_V_FIT] == FIT_MUST_LEAVE && !f->v[GTM_V_AMBIGUOUS]) {
      fail("DetNet frame %d on port %d left in cycle b=%lld although the transmit model cannot fit it", id, port, b);
      result = 1;
    }
    if (f->in_seq && pt->seq_b == b && !f->v[GTM_V_AMBIGUOUS]) {
      int i = pt->seq.head;
      while (i != -1 && i != id) {
        /* A frame that may be dropped at departure can be passed */
        if (!m.frames[i].depart_seen && m.frames[i].v[GTM_V_FATE] == FATE_QUEUED && !m.frames[i].v[GTM_V_AMBIGUOUS] &&
            m.frames[i].v[GTM_V_FIT] == FIT_MUST) {
          fail("DetNet frame %d on port %d (decided at clock %lld) left ahead of frame %d of the same cycle b=%lld "
               "(decided at clock %lld with count %lld, boundary due at clock %lld)",
               id, port, f->decide_clock, i, b, m.frames[i].decide_clock, m.frames[i].decide_b,
               m.frames[i].decide_bclock);
          result = 1;
          break;
        }
        i = m.frames[i].next;
      }
    }
    if (f->in_seq) list_remove(&pt->seq, id);
    f->in_seq = 0;

    /* Frames of one cycle leave in the order they were decided */
    if (b == pt->last_b && id < pt->last_id) {
      fail("DetNet frame %d on port %d left after frame %d of the same cycle b=%lld, which came later", id, port,
           pt->last_id, b);
      result = 1;
    }
    if (b >= pt->last_b) {
      pt->last_b = b;
      pt->last_id = id;
    }
  } else {
    /* Best effort or demoted: frames of one class queue leave in the order
       they were decided, demoted ones among themselves */
    int cls = (int)f->v[GTM_V_QUEUE];
    int *last = &pt->last_be[cls][f->be_origin];
    if (id < *last) {
      fail("frame %d on port %d class %d left after frame %d, which came later", id, port, cls, *last);
      result = 1;
    } else {
      *last = id;
    }
    list_t *q = &pt->be[cls];
    if (!f->be_origin) settle_class_before(port, cls, id);
    if (f->in_be) list_remove(q, id);
    f->in_be = 0;
    m.be_bytes[port][f->v[GTM_V_QUEUE]] += f->length;
    log_best_effort(port, id, first_clock, start_ns);
  }

  f->v[GTM_V_FATE] = aborted ? FATE_LEFT : FATE_DEPARTED;
  release(f);
  if (aborted) {
    /* A time abort counts as a drop, by the step if one came */
    count_drop(f, f->step_hit ? GTM_DROP_PTP_STEP : GTM_DROP_BOUNDARY);
    m.drops_open[port][GTM_DROP_BOUNDARY]++;
    m.drops_open[port][GTM_DROP_PTP_STEP]++;
  }
  if (!aborted) {
    int kind = !f->v[GTM_V_DETNET] ? 2 : f->be_origin ? 1 : 0;
    m.sent_frames[port][kind]++;
    m.sent_bytes[port][kind] += f->length;
  }
  return result;
}

long long gtm_drops(int port, int reason) { return m.drops[port][reason]; }
long long gtm_drops_open(int port, int reason) { return m.drops_open[port][reason]; }

long long gtm_if_count(int iface, int port, int reason) {
  if (reason == GTM_DROP_LATE) return m.if_count[iface][port][0];
  if (reason == GTM_DROP_EARLY) return m.if_count[iface][port][1];
  if (reason == GTM_DROP_OVER_BUDGET) return m.if_count[iface][port][2];
  return 0;
}

long long gtm_flow_over_contract(int pipe, int flow) {
  if (pipe < 0 || pipe >= GTM_PIPES || flow < 0 || flow >= GTM_FLOWS) return -1;
  return m.flow_over[pipe * GTM_FLOWS + flow];
}

long long gtm_flow_over_open(int pipe, int flow) {
  if (pipe < 0 || pipe >= GTM_PIPES || flow < 0 || flow >= GTM_FLOWS) return -1;
  return m.flow_over_open[pipe * GTM_FLOWS + flow];
}
long long gtm_sent_frames(int port, int kind) { return m.sent_frames[port][kind]; }
long long gtm_sent_bytes(int port, int kind) { return m.sent_bytes[port][kind]; }
long long gtm_resyncs(int port) { return m.port[port].resyncs; }
long long gtm_be_bytes(int port, int cls) { return m.be_bytes[port][cls]; }

long long gtm_be_share_ppm(int port, int cls) {
  bank_t *bk = active(port);
  long long total = 0;
  for (int c = 0; c < GTM_CLASSES; c++) total += bk->quantum[c];
  return total ? (long long)bk->quantum[cls] * 1000000 / total : 0;
}

long long gtm_reserve_used(int port) { return m.reserve_used[port]; }
long long gtm_shared_used(void) { return m.shared_used; }
long long gtm_class_used(int port, int cls) { return m.class_used[port][cls]; }

/* DWRR replay of a port's best-effort departures by the scheduler's rules.
   Between two sends the search walks on from the pointer, and every class it
   meets with frames queued is credited its quantum, whether passed over
   because its head does not fit or given a turn whose deficit stays short of
   its head. A walk can go round more than once while quanta are below the
   frame lengths. The pointer and turn follow from the sends. Deficits are
   kept as ranges because a class may or may not have been empty after a
   send. While the range of the class sent leaves open how many rounds the
   walk took, the rounds that may not have happened only widen the ranges of
   the classes they meet and judge none of them.
   Each turn without a send ends a decision, so a walk can span several
   decisions, and a boundary can fall between them. A class counts as
   eligible when its next frame to leave was enqueued before the earliest
   clock the decision can have had, and either would have ended well before
   the cycle's end less the guard or is no longer than the frame sent. The
   second holds only in the decision that sent the frame, where every head
   meets one room, so it is used only for classes met after the last point
   at which the walk may have ended an earlier decision. The first is used
   for every class met, as long as the previous send and this one are in the
   same cycle. The class holding the turn is judged in the first decision
   after the last send, which ended with a turn for a class whose head fitted
   the same room, so a head no longer than that of every class that may have
   taken the turn fitted as well. */
long long gtm_dwrr_checks(void) { return m.dwrr_checks; }

/* Stretches of a window in which a class queue was surely empty: no frame of
   the class that later left was enqueued and not yet sent. Kind 0 counts the
   stretches, kind 1 their clocks. Kinds 2 and 3 count the stretches in which
   it may have been empty, with the latest enqueue and the earliest send. */
long long gtm_be_empty(int port, int cls, long long from, long long to, int kind) {
  int maybe = kind >= 2;
  long long covered = from - 1;
  long long gaps = 0;
  long long clocks = 0;
  for (int i = 0; i < m.be_nlog && covered < to; i++) {
    frame_t *f = &m.frames[m.be_log[i]];
    if (f->port != port || f->v[GTM_V_QUEUE] != cls) continue;
    long long sent = f->dep_first_clock - (maybe ? m.dwrr_lead : m.dwrr_min);
    long long ready = f->ready_clock + (maybe ? m.dwrr_queue_lag : 0);
    if (sent <= covered) continue;
    if (ready > covered + 1) {
      long long end = ready - 1 < to ? ready - 1 : to;
      if (end > covered) {
        gaps++;
        clocks += end - covered;
      }
    }
    covered = sent;
  }

  /* A frame still queued that was surely admitted covers the rest */
  {
    int h = m.port[port].be[cls].head;
    if (covered < to && m.port[port].be[cls].count > 0 && h >= 0 && !m.frames[h].v[GTM_V_AMBIGUOUS]) {
      long long ready = m.frames[h].ready_clock + (maybe ? m.dwrr_queue_lag : 0);
      if (ready > covered + 1) {
        gaps++;
        clocks += (ready - 1 < to ? ready - 1 : to) - covered;
      }
      covered = to;
    }
  }
  if (covered < to) {
    gaps++;
    clocks += to - covered;
  }
  return kind & 1 ? clocks : gaps;
}

/* Next frame of a class after a departure: the next to leave, or else the
   first still queued if it was certainly admitted */
static frame_t *queued_head(int port, int cls, const int *list, int next_index) {
  if (next_index >= 0) return &m.frames[list[next_index]];
  int h = m.port[port].be[cls].head;
  if (m.port[port].be[cls].count == 0 || h < 0 || m.frames[h].v[GTM_V_AMBIGUOUS]) return NULL;
  return &m.frames[h];
}

int gtm_dwrr_replay(int port) {
  int count = 0;
  int bad = 0;
  int pointer = 0;
  int turn = 0;
  long long lo[GTM_CLASSES] = {0};
  long long hi[GTM_CLASSES] = {0};
  int next_class[GTM_CLASSES];
  m.dwrr_checks = 0;
  int *list = (int *)malloc((size_t)(m.be_nlog + 1) * sizeof(int));
  int *next = (int *)malloc((size_t)(m.be_nlog + 1) * GTM_CLASSES * sizeof(int));
  for (int i = 0; i < m.be_nlog; i++)
    if (m.frames[m.be_log[i]].port == port) list[count++] = m.be_log[i];

  /* Next departure of each class after each departure */
  for (int c = 0; c < GTM_CLASSES; c++) next_class[c] = -1;
  for (int k = count - 1; k >= 0; k--) {
    for (int c = 0; c < GTM_CLASSES; c++) next[k * GTM_CLASSES + c] = next_class[c];
    next_class[m.frames[list[k]].v[GTM_V_QUEUE]] = k;
  }

  long long prev_first = -1;
  long long prev_limit = -1;
  for (int k = 0; k < count; k++) {
    frame_t *f = &m.frames[list[k]];
    bank_t *bk = &m.bank[port][f->dep_bank];
    int e = (int)f->v[GTM_V_QUEUE];
    long long length = f->length;
    long long quantum = bk->quantum[e];
    long long oldest = f->dep_first_clock - m.dwrr_lead;
    long long newest = f->dep_first_clock - m.dwrr_min;
    long long walk_oldest = prev_first >= 0 ? prev_first - m.dwrr_lead : oldest;
    int same_cycle = prev_limit == f->dep_limit_ns;
    int sure[GTM_CLASSES];
    int sure_early[GTM_CLASSES];
    int backlogged[GTM_CLASSES];
    int backlogged_early[GTM_CLASSES];
    int empty[GTM_CLASSES];
    long long head[GTM_CLASSES];
    for (int c = 0; c < GTM_CLASSES; c++) {
      frame_t *hf = queued_head(port, c, list, next[k * GTM_CLASSES + c]);
      sure[c] = 0;
      sure_early[c] = 0;
      head[c] = 0;
      backlogged[c] = hf != NULL && hf->ready_clock + m.dwrr_queue_lag <= oldest;
      backlogged_early[c] = hf != NULL && hf->ready_clock + m.dwrr_queue_lag <= walk_oldest;
      empty[c] = hf == NULL ? m.port[port].be[c].count == 0 : hf->ready_clock > newest;
      if (c == e || hf == NULL) continue;
      long long wire_ns = ((long long)(hf->length + bk->overhead) * bk->byte_fs + 999999) / 1000000;
      head[c] = hf->length;
      sure[c] = hf->ready_clock + m.dwrr_queue_lag <= oldest &&
                f->dep_start_ns + wire_ns + m.dwrr_margin_ns <= f->dep_limit_ns;
      sure_early[c] = same_cycle && backlogged_early[c] && sure[c];

      /* A head no longer than the frame sent fits the same room, the
         pending queue's included */
      if (backlogged[c] && hf->length <= length) sure[c] = 1;
    }

    if (turn && e == pointer && length <= lo[e]) {
      /* The turn went on, unless the head of e did not fit the decision
         after the last send and a new turn came round to e */
      int round = 0;
      for (int c = 0; c < GTM_CLASSES; c++)
        if (c != e && !empty[c] && (head[c] == 0 || lo[c] + bk->quantum[c] < head[c])) round = 1;
      lo[e] -= length;
      hi[e] -= length;
      if (round) {
        hi[e] = hi[e] + quantum < DEFICIT_MAX ? hi[e] + quantum : DEFICIT_MAX;
        for (int c = 0; c < GTM_CLASSES; c++)
          if (c != e && !empty[c])
            hi[c] = hi[c] + bk->quantum[c] < DEFICIT_MAX ? hi[c] + bk->quantum[c] : DEFICIT_MAX;
      }
    } else if (turn && e == pointer && length <= hi[e]) {
      /* Either the turn went on or a new one came round to the same class,
         past every other class, which may then have been credited */
      lo[e] = 0;
      hi[e] = hi[e] - length > quantum - 1 ? hi[e] - length : quantum - 1;
      for (int c = 0; c < GTM_CLASSES; c++)
        if (c != e && !empty[c])
          hi[c] = hi[c] + bk->quantum[c] < DEFICIT_MAX ? hi[c] + bk->quantum[c] : DEFICIT_MAX;
    } else {
      /* A new turn: walk from the pointer to e. An eligible class met on the
         way took a turn without a send, which ended a decision, so its head
         exceeded its deficit plus its quantum, and every class met with
         frames queued is credited its quantum. The walk goes round again
         while e's deficit stays short of its frame: surely up to the round
         in which its largest deficit reaches the frame, and perhaps up to
         the round in which its smallest does. */
      int step_class[WALK_STEPS];
      int step_split[WALK_STEPS];
      int steps = 0;
      int certain_steps = 0;
      int last_split = -1;
      int reported = 0;
      {
        long long low[GTM_CLASSES];
        long long e_low = lo[e];
        long long e_high = hi[e];
        for (int c = 0; c < GTM_CLASSES; c++) low[c] = lo[c];
        for (int j = turn ? pointer + 1 : pointer; steps < WALK_STEPS; j++) {
          int c = j % GTM_CLASSES;
          step_class[steps] = c;
          if (c == e) {
            e_low += quantum;
            e_high += quantum;
            if (e_high >= length && certain_steps == 0) certain_steps = steps + 1;
            step_split[steps] = e_low < length;
            steps++;
            if (e_low >= length || quantum == 0) break;
            continue;
          }

          /* A class met that may have taken a turn without a send */
          step_split[steps] = !empty[c] && (head[c] == 0 || low[c] + bk->quantum[c] < head[c]);
          if (backlogged_early[c]) low[c] += bk->quantum[c];
          steps++;
        }
        if (certain_steps == 0) certain_steps = steps;
        for (int i = 0; i < steps - 1; i++)
          if (step_split[i]) last_split = i;
      }

      /* A class with the turn, eligible and within its deficit, sends. It
         was judged in the first decision after the last send, which gave a
         turn to e or to a class met where the walk may have stopped, and
         that class's head fitted. */
      if (turn && e != pointer) {
        int eligible = last_split < 0 ? sure[pointer] : sure_early[pointer];
        if (!eligible && backlogged_early[pointer]) {
          long long shortest = length;
          for (int i = 0; i < steps - 1; i++) {
            long long turn_head = step_class[i] == e ? length : head[step_class[i]];
            if (step_split[i] && turn_head < shortest) shortest = turn_head;
          }
          eligible = head[pointer] <= shortest;
        }
        if (eligible) m.dwrr_checks++;
        if (eligible && head[pointer] <= lo[pointer]) {
          fail("DWRR on port %d: frame %d of class %d (first beat at clock %lld) left while class %d had the turn "
               "and a %lld-byte head within its deficit of at least %lld bytes",
               port, list[k], e, f->dep_first_clock, pointer, head[pointer], lo[pointer]);
          bad++;
        }
      }

      for (int i = 0; i < steps; i++) {
        int c = step_class[i];
        long long credit = bk->quantum[c];
        int certain = i < certain_steps;
        if (c == e) {
          lo[e] = lo[e] + quantum < DEFICIT_MAX ? lo[e] + quantum : DEFICIT_MAX;
          hi[e] = hi[e] + quantum < DEFICIT_MAX ? hi[e] + quantum : DEFICIT_MAX;
          continue;
        }
        if (!certain) {
          if (!empty[c]) hi[c] = hi[c] + credit < DEFICIT_MAX ? hi[c] + credit : DEFICIT_MAX;
          continue;
        }

        /* The decision that met c: the one that sent the frame, or an
           earlier one since the previous send */
        int late = i > last_split;
        int eligible = late ? sure[c] : sure_early[c];
        int queued = late ? backlogged[c] : backlogged_early[c];
        m.dwrr_checks++;
        if (eligible && lo[c] + credit >= head[c] && !reported) {
          fail("DWRR on port %d: frame %d of class %d (first beat at clock %lld) got a new turn although class %d, "
               "searched first from pointer %d, was eligible with a %lld-byte head within its deficit of at least "
               "%lld bytes",
               port, list[k], e, f->dep_first_clock, c, pointer, head[c], lo[c] + credit);
          bad++;
          reported = 1;
        }
        if (queued) {
          lo[c] = lo[c] + credit < DEFICIT_MAX ? lo[c] + credit : DEFICIT_MAX;
          hi[c] = hi[c] + credit < DEFICIT_MAX ? hi[c] + credit : DEFICIT_MAX;
          if (eligible && hi[c] >= head[c]) hi[c] = head[c] - 1 > lo[c] ? head[c] - 1 : lo[c];
        } else if (!empty[c]) {
          hi[c] = hi[c] + credit < DEFICIT_MAX ? hi[c] + credit : DEFICIT_MAX;
        }
      }

      /* The rounds that may not have happened leave e anywhere below its
         quantum after the send */
      lo[e] -= length;
      hi[e] -= length;
      if (certain_steps < steps) {
        lo[e] = 0;
        if (hi[e] < quantum - 1) hi[e] = quantum - 1;
      }
      pointer = e;
      turn = 1;
    }
    if (lo[e] < 0) lo[e] = 0;

    /* A send that leaves the queue empty clears the deficit */
    {
      frame_t *hf = queued_head(port, e, list, next[k * GTM_CLASSES + e]);
      int empty = hf == NULL ? m.port[port].be[e].count == 0 : hf->ready_clock > newest + 2;
      int kept = hf != NULL && hf->ready_clock + m.dwrr_queue_lag <= oldest + 2;
      if (empty) {
        lo[e] = 0;
        hi[e] = 0;
      } else if (!kept) {
        lo[e] = 0;
      }
    }
    f->dep_credit = lo[e];
    prev_first = f->dep_first_clock;
    prev_limit = f->dep_limit_ns;
  }
  free(list);
  free(next);
  return bad;
}

/* How the end of a cycle met a head that held the turn with credit. The
   best-effort departures of the port with first beats from clock from to to
   must close one cycle, and the next departure must come in a later cycle. */
int gtm_dwrr_edge(int port, long long from, long long to) {
  int before = -1;
  int last = -1;
  int after = -1;
  for (int i = 0; i < m.be_nlog && after < 0; i++) {
    frame_t *f = &m.frames[m.be_log[i]];
    if (f->port != port || f->dep_first_clock < from) continue;
    if (f->dep_first_clock > to) {
      after = i;
    } else {
      before = last;
      last = i;
    }
  }
  if (last < 0 || after < 0) return 0;
  frame_t *tail = &m.frames[m.be_log[last]];
  frame_t *next = &m.frames[m.be_log[after]];
  if (next->dep_limit_ns == tail->dep_limit_ns) return 0;

  /* The head found no room, and its turn went over the boundary */
  if (next->v[GTM_V_QUEUE] == tail->v[GTM_V_QUEUE] && tail->dep_credit >= next->length) return 2;

  /* The head was sent as the cycle's last frame */
  if (before >= 0) {
    frame_t *first = &m.frames[m.be_log[before]];
    if (first->dep_limit_ns == tail->dep_limit_ns && first->v[GTM_V_QUEUE] == tail->v[GTM_V_QUEUE] &&
        first->dep_credit >= tail->length)
      return 1;
  }
  return 0;
}

/* DWRR rules beside DetNet. The rules of the egress page run on their own,
   decision by decision, over cycles of the port's active bank: DetNet first in
   every cycle on detnet_ppm of it, then best effort of eight backlogged
   classes with frames of 60 to max_length bytes, each committed only if it
   ends by the boundary less the guard, starts no earlier than the allowance
   and before the lead time. The best-effort bytes of each class are sampled
   16 times a cycle, and every window of that many cycles is measured. */
#define RULES_PHASES 16
#define RULES_MIN_LENGTH 60

static struct {
  long long error_ppm[GTM_CLASSES];
  long long credit[GTM_CLASSES];
  long long fill_ppm;
  long long over;
  long long windows;
  long long window_bytes;
  unsigned long long state;
} rules;

static int rules_length(int max_length) {
  rules.state ^= rules.state << 13;
  rules.state ^= rules.state >> 7;
  rules.state ^= rules.state << 17;
  return RULES_MIN_LENGTH + (int)((rules.state >> 11) % (unsigned long long)(max_length - RULES_MIN_LENGTH + 1));
}

void gtm_dwrr_rules(int port, int cycles, int window, int detnet_ppm, int max_length, unsigned seed) {
  bank_t *bk = active(port);
  long long clock_fs = 2500000;
  long long tc = (long long)bk->tc * 1000000;
  long long allowance = (long long)bk->allowance * 1000000;
  long long guard = (long long)bk->guard * 1000000;
  long long lead = (long long)bk->lead * 1000000;
  long long quantum_sum = 0;
  long long deficit[GTM_CLASSES] = {0};
  long long sent[GTM_CLASSES] = {0};
  int head[GTM_CLASSES];
  int pointer = 0;
  int turn = 0;
  long long wire_end = 0;
  long long free_fs = 0;
  long long busy_fs = 0;
  long long samples = (long long)cycles * RULES_PHASES;
  long long *bytes = (long long *)calloc((size_t)(samples + 1) * GTM_CLASSES, sizeof(long long));

  memset(&rules, 0, sizeof(rules));
  rules.state = 0x9E3779B97F4A7C15ULL ^ seed;
  for (int c = 0; c < GTM_CLASSES; c++) {
    quantum_sum += bk->quantum[c];
    head[c] = rules_length(max_length);
  }

  for (int cycle = 0; cycle < cycles; cycle++) {
    long long begin = (long long)cycle * tc;
    long long end = begin + tc;
    long long detnet = 0;
    int phase = 0;

    /* DetNet of the cycle leaves first, from the boundary on */
    while (detnet * 1000000 < (long long)detnet_ppm * tc)
      detnet += (long long)(rules_length(1514) + bk->overhead) * bk->byte_fs;
    wire_end = begin + detnet;
    free_fs += tc - detnet;

    /* Best effort from the last DetNet commit, one decision every two clocks */
    long long t = begin + detnet - lead;
    t -= t % clock_fs;
    if (t < begin + 13 * clock_fs) t = begin + 13 * clock_fs;
    for (; t < end; t += 2 * clock_fs) {
      while (phase < RULES_PHASES && t >= begin + tc * phase / RULES_PHASES) {
        memcpy(&bytes[((long long)cycle * RULES_PHASES + phase) * GTM_CLASSES], sent, sizeof(sent));
        phase++;
      }
      long long busy = wire_end > t ? wire_end - t : 0;
      long long start = busy > allowance ? busy : allowance;
      long long remain = end - (t + clock_fs);
      int eligible[GTM_CLASSES];
      int e = -1;

      /* Early window and a full lead: no best effort */
      if (remain <= allowance && busy <= remain) continue;
      if (start >= lead) continue;
      for (int c = 0; c < GTM_CLASSES; c++)
        eligible[c] = start + (long long)(head[c] + bk->overhead) * bk->byte_fs <= remain - guard;

      /* Step 1, else a search that credits the classes passed over */
      if (turn && eligible[pointer] && head[pointer] <= deficit[pointer]) {
        e = pointer;
      } else {
        int from = turn ? pointer + 1 : pointer;
        for (int j = 0; j < GTM_CLASSES; j++) {
          if (eligible[(from + j) % GTM_CLASSES]) {
            e = (from + j) % GTM_CLASSES;
            break;
          }
        }
        if (e < 0) continue;
        for (int j = from; j % GTM_CLASSES != e; j++) {
          int c = j % GTM_CLASSES;
          deficit[c] = deficit[c] + bk->quantum[c] < DEFICIT_MAX ? deficit[c] + bk->quantum[c] : DEFICIT_MAX;
        }
        deficit[e] = deficit[e] + bk->quantum[e] < DEFICIT_MAX ? deficit[e] + bk->quantum[e] : DEFICIT_MAX;
        if (head[e] > deficit[e]) {
          pointer = (e + 1) % GTM_CLASSES;
          turn = 0;
          continue;
        }
        pointer = e;
        turn = 1;
      }

      /* Send the head of e */
      deficit[e] -= head[e];
      wire_end = t + start + (long long)(head[e] + bk->overhead) * bk->byte_fs;
      busy_fs += (long long)(head[e] + bk->overhead) * bk->byte_fs;
      sent[e] += head[e];
      head[e] = rules_length(max_length);
      for (int c = 0; c < GTM_CLASSES; c++)
        if (deficit[c] > rules.credit[c]) rules.credit[c] = deficit[c];
    }
    while (phase < RULES_PHASES) {
      memcpy(&bytes[((long long)cycle * RULES_PHASES + phase) * GTM_CLASSES], sent, sizeof(sent));
      phase++;
    }
  }

  /* Every window after the first cycles, against the shares of the quanta */
  long long span = (long long)window * RULES_PHASES;
  for (long long i = 2 * RULES_PHASES; i + span < samples; i++) {
    long long total = 0;
    long long got[GTM_CLASSES];
    int over = 0;
    for (int c = 0; c < GTM_CLASSES; c++) {
      got[c] = bytes[(i + span) * GTM_CLASSES + c] - bytes[i * GTM_CLASSES + c];
      total += got[c];
    }
    if (total == 0 || quantum_sum == 0) continue;
    rules.windows++;
    rules.window_bytes = total;
    for (int c = 0; c < GTM_CLASSES; c++) {
      if (bk->quantum[c] == 0) continue;
      long long error = got[c] * quantum_sum - bk->quantum[c] * total;
      long long ppm = (error < 0 ? -error : error) * 1000000 / (bk->quantum[c] * total);
      if (ppm > rules.error_ppm[c]) rules.error_ppm[c] = ppm;
      if (ppm > 20000) over = 1;
    }
    rules.over += over;
  }
  rules.fill_ppm = free_fs ? (long long)((double)busy_fs * 1e6 / (double)free_fs) : 0;
  free(bytes);
}

long long gtm_dwrr_rules_result(int kind, int cls) {
  switch (kind) {
    case GTM_RULES_ERROR_PPM: return rules.error_ppm[cls];
    case GTM_RULES_CREDIT: return rules.credit[cls];
    case GTM_RULES_FILL_PPM: return rules.fill_ppm;
    case GTM_RULES_OVER: return rules.over;
    case GTM_RULES_WINDOWS: return rules.windows;
    case GTM_RULES_WINDOW_BYTES: return rules.window_bytes;
    default: return -1;
  }
}

/* Bound on a class's error over a window of window_bytes best-effort bytes,
   in ppm of its share: a round part done, its own credit held at either end,
   and the others' held credit, each credit at most one largest frame plus a
   quantum (egress page, Deficit weighted round robin) */
long long gtm_dwrr_bound_ppm(int port, int cls, long long window_bytes, int max_length) {
  bank_t *bk = active(port);
  long long sum = 0;
  for (int c = 0; c < GTM_CLASSES; c++) sum += bk->quantum[c];
  if (sum == 0 || bk->quantum[cls] == 0 || window_bytes <= 0) return -1;
  long long own = bk->quantum[cls];
  long long others = 0;
  for (int c = 0; c < GTM_CLASSES; c++)
    if (c != cls && bk->quantum[c] > 0) others += max_length + bk->quantum[c];

  /* Bytes scaled by the sum: q Q_k + (q - Q_k)(L + Q_k) + Q_k * others */
  long long scaled = sum * own + (sum - own) * (max_length + own) + own * others;
  return scaled * 1000000 / (own * window_bytes);
}

/* Occupancy */
static long long in_flight(int port) {
  long long cells = 0;
  int count = m.nrecent < RECENT ? m.nrecent : RECENT;
  for (int i = 0; i < m.npending; i++) {
    frame_t *f = &m.frames[m.pending[i]];
    if (port < 0 || f->port == port) cells += f->cells_max;
  }
  for (int i = 0; i < m.nwaiting; i++) {
    frame_t *f = &m.frames[m.waiting[i]];
    if (f->waiting && (port < 0 || f->port == port)) cells += f->v[GTM_V_CELLS];
  }
  for (int i = 0; i < count; i++) {
    refund_t *r = &m.recent[i];
    if (r->visible_clock > m.clock && (port < 0 || r->port == port)) cells += r->stored;
  }
  return cells;
}

long long gtm_occupancy(int kind, int port) {
  long long sum = 0;
  switch (kind) {
    case GTM_OCC_TOTAL: return m.buf_cells;
    case GTM_OCC_FREE: return m.buf_cells - gtm_occupancy(GTM_OCC_QUEUED, -1) - in_flight(-1);
    case GTM_OCC_QUEUED:
      for (int p = 0; p < GTM_PORTS; p++)
        if (port < 0 || p == port) sum += m.queued_cells[p];
      return sum;
    case GTM_OCC_RESERVE:
      for (int p = 0; p < GTM_PORTS; p++)
        if (port < 0 || p == port) sum += m.reserve_used[p];
      return sum;
    case GTM_OCC_SHARED:
      if (port < 0) return m.shared_used;
      for (int c = 0; c < GTM_CLASSES; c++) sum += m.class_used[port][c];
      return sum;
    case GTM_OCC_IN_FLIGHT: return in_flight(port);
    default: return -1;
  }
}

/* Cells by which an account may hold less than the model's charge */
long long gtm_account_open(int kind, int port, int cls) {
  long long sum = 0;
  switch (kind) {
    case 0:
      for (int p = 0; p < GTM_PORTS; p++)
        if (port < 0 || p == port) sum += m.reserve_open[p];
      return sum;
    case 1: return m.shared_open;
    case 2: return m.class_open[port][cls];
    default: return -1;
  }
}

/* Recount the accounts from the frames that queues hold */
int gtm_check_accounts(void) {
  long long queued[GTM_PORTS] = {0};
  long long reserve[GTM_PORTS] = {0};
  long long cls[GTM_PORTS][GTM_CLASSES];
  long long shared = 0;
  int bad = 0;
  memset(cls, 0, sizeof(cls));
  for (int i = 0; i < m.nframes; i++) {
    frame_t *f = &m.frames[i];
    int fate = (int)f->v[GTM_V_FATE];
    if (!f->v[GTM_V_STATE] || f->v[GTM_V_DROP] != GTM_DROP_NONE || f->depart_seen) continue;
    if (fate != FATE_QUEUED && fate != FATE_DEMOTED) continue;
    if (!f->waiting) queued[f->port] += f->v[GTM_V_CELLS];
    if (f->v[GTM_V_DETNET] && !f->be_origin) {
      reserve[f->port] += charge_of(f);
    } else {
      cls[f->port][f->v[GTM_V_QUEUE]] += charge_of(f);
      shared += charge_of(f);
    }
  }
  for (int p = 0; p < GTM_PORTS && !bad; p++) {
    if (queued[p] != m.queued_cells[p] || reserve[p] != m.reserve_used[p]) {
      fail("port %d holds %lld queued cells and %lld reserve cells in its frames, accounts show %lld and %lld", p,
           queued[p], reserve[p], m.queued_cells[p], m.reserve_used[p]);
      bad = 1;
    }
    for (int c = 0; c < GTM_CLASSES && !bad; c++) {
      if (cls[p][c] != m.class_used[p][c]) {
        fail("port %d class %d holds %lld cells in its frames, account shows %lld", p, c, cls[p][c],
             m.class_used[p][c]);
        bad = 1;
      }
    }
  }
  if (!bad && shared != m.shared_used) {
    fail("best-effort frames hold %lld cells, shared account shows %lld", shared, m.shared_used);
    bad = 1;
  }
  return bad;
}

int gtm_finish(long long clock) {
  int missing = 0;
  (void)clock;
  for (int p = 0; p < GTM_PORTS; p++)
    for (int q = 0; q <= GTM_CLASSES; q++) settle_out_before(p, q, -1);
  for (int i = 0; i < m.nframes; i++) {
    frame_t *f = &m.frames[i];
    if (!f->v[GTM_V_STATE]) {
      fail("frame %d was never decided", i);
      missing++;
      continue;
    }
    if (f->v[GTM_V_DROP] != GTM_DROP_NONE || f->v[GTM_V_FATE] != FATE_QUEUED || f->depart_seen) continue;

    /* A best-effort frame that could have been refused and never left was
       refused. Its counters were already compared as open either way. */
    if (f->v[GTM_V_AMBIGUOUS] && !f->v[GTM_V_DETNET] && !f->waiting && f->v[GTM_V_ALT_DROP] != GTM_DROP_NONE) {
      if (f->in_be) list_remove(&m.port[f->port].be[f->v[GTM_V_QUEUE]], i);
      f->in_be = 0;
      m.queued_cells[f->port] -= f->v[GTM_V_CELLS];
      settle_open(f);
      account(f, -1);
      f->v[GTM_V_DROP] = f->v[GTM_V_ALT_DROP];
      f->v[GTM_V_FATE] = FATE_DROPPED;
      continue;
    }
    if (f->v[GTM_V_AMBIGUOUS]) continue;
    if (f->v[GTM_V_DETNET] && !f->be_origin && f->v[GTM_V_FIT] != FIT_MUST) continue;
    fail("frame %d (pipe %d, port %d, class %d, %d bytes) was admitted and never left", i, f->pipe, f->port, f->cls,
         f->length);
    missing++;
  }
  return missing;
}
