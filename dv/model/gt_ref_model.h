/* Goji-TCQF reference model */

#ifndef GT_REF_MODEL_H
#define GT_REF_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Sizes */
#define GTM_PIPES 4
#define GTM_PORTS 4
#define GTM_IFS 64
#define GTM_FLOWS 1024 /* most flows of a pipe */
#define GTM_MAX_N 8
#define GTM_CLASSES 8
#define GTM_MAX_FRAME 9212
#define GTM_MIN_FRAME 60
#define GTM_BEAT_BYTES 64
#define GTM_BEATS_PER_CELL 4
#define GTM_TAG_MOD 16
#define GTM_BUF_CELLS 16384 /* most cells of the buffer */
#define GTM_DECISION_POINT 2
#define GTM_LAT_DECISION 8

/* Drop reasons, numbered as in the package */
enum gtm_drop {
  GTM_DROP_NONE = 0,
  GTM_DROP_RUNT = 1,
  GTM_DROP_GIANT = 2,
  GTM_DROP_BAD_KEEP = 3,
  GTM_DROP_BAD_CLASS = 4,
  GTM_DROP_NO_TAG = 5,
  GTM_DROP_PE_NOT_BUILT = 6,
  GTM_DROP_IP_NOT_BUILT = 7,
  GTM_DROP_OVER_CONTRACT = 8,
  GTM_DROP_FLOW_PORT = 9,
  GTM_DROP_LATE = 10,
  GTM_DROP_EARLY = 11,
  GTM_DROP_OVER_BUDGET = 12,
  GTM_DROP_IF_DISABLED = 13,
  GTM_DROP_IF_WRONG_PIPE = 14,
  GTM_DROP_RESERVE_FULL = 15,
  GTM_DROP_POOL_FULL = 16,
  GTM_DROP_CLASS_THRESHOLD = 17,
  GTM_DROP_BOUNDARY = 18,
  GTM_DROP_STALE = 19,
  GTM_DROP_PTP_STEP = 20,
  GTM_DROP_PORT_DISABLED = 21,
  GTM_NUM_DROPS = 22
};

/* Configuration fields for gtm_set(field, a, b, value) */
enum gtm_field {
  /* Banked per-port settings: a = port, b = bank */
  GTM_PORT_N = 0,
  GTM_PORT_TC_NS,
  GTM_PORT_PHASE_NS,
  GTM_PORT_DMIN,
  GTM_PORT_DMAX,
  GTM_PORT_PE_DMIN,
  GTM_PORT_PE_LOOKAHEAD,
  GTM_PORT_GUARD_NS,
  GTM_PORT_ALLOWANCE_NS,
  GTM_PORT_LEAD_NS,
  GTM_PORT_OVERHEAD,
  GTM_PORT_BYTE_TIME_FS,
  GTM_PORT_DEMOTE,
  GTM_PORT_DEMOTE_CLASS,
  GTM_PORT_DEMOTE_TC,
  GTM_PORT_DEMOTE_DSCP,
  /* a = port, b = bank << 8 | index */
  GTM_PORT_QUANTUM,
  GTM_PORT_CYCLE_TO_DSCP,
  GTM_PORT_DSCP_TO_CYCLE,
  /* Interface table: a = interface, b = bank << 2 | port */
  GTM_IF_ENABLE,
  GTM_IF_TAG_MODE,
  GTM_IF_OFFSET,
  GTM_IF_BUDGET_BYTES,
  GTM_IF_BUDGET_CELLS,
  /* Flow contracts: a = pipe, b = bank << 16 | flow */
  GTM_FLOW_BYTES,
  GTM_FLOW_CELLS,
  /* Flow binding: a = pipe, b = flow */
  GTM_FLOW_PORT,
  /* Plain settings */
  GTM_PORT_ENABLE,      /* a = port, written when the port is enabled or stopped */
  GTM_RESERVE_CELLS,    /* a = port */
  GTM_SHARED_CELLS,
  GTM_ALPHA_LOG2,       /* a = class */
  GTM_IF_PIPE,          /* a = interface */
  GTM_SWAP_ARM,         /* a = port, value = target boundary count, or -1 to disarm */
  /* Build and timing assumptions */
  GTM_BUILD_PE,
  GTM_BUILD_IP,
  GTM_PUBLISH_MIN,      /* clocks from a boundary falling due until a decision can see the new cycle */
  GTM_PUBLISH_MAX,      /* clocks from a boundary falling due until every decision sees it */
  GTM_STEP_SETTLE,      /* clocks after a PTP step during which decisions are open */
  GTM_BCOUNT_START,     /* boundary count of the start boundary, 1 after reset */
  GTM_RELEASE_SLACK,    /* cells per port possibly freed before the model sees them leave */
  GTM_REFUND_LAG,       /* clocks until a refused request's cells are visible again */
  GTM_CELLS_EXACT,      /* 1: cells from the write position, 0: open between the fewest and most */
  GTM_WINDOW_OFFSET,    /* write position of a first beat is (clock + offset) mod 4 */
  GTM_BUDGET_EXTRA,     /* bytes added to a frame's length when budgets and contracts count it */
  GTM_SETTLE,           /* clocks after a boundary before the model closes the old cycle */
  GTM_RELEASE_DELAY,    /* clocks after a frame leaves the MAC during which its cells may still be held */
  GTM_BE_OPEN,          /* 1: every best-effort admission may go either way */
  GTM_CHARGE_BY_LENGTH, /* 1: budgets, contracts and accounts charge the cells the length alone gives */
  GTM_SHORT_ONE_CELL,   /* 1: a frame of up to three beats is stored in one cell */
  GTM_ENQUEUE_LAG,      /* clocks from a frame's last beat to its enqueue */
  GTM_DWRR_LEAD,        /* DWRR replay: most clocks from a decision to the frame's first beat at the MAC */
  GTM_DWRR_MIN,         /* DWRR replay: fewest such clocks */
  GTM_DWRR_MARGIN_NS,   /* DWRR replay: slack of the fit test a class must clear to count as eligible */
  GTM_DWRR_QUEUE_LAG,   /* DWRR replay: most clocks from an enqueue until the scheduler sees the frame */
  GTM_BUILD_CELLS,      /* cells of the buffer, GTM_BUF_CELLS after a reset */
  GTM_BUILD_FLOWS,      /* flows of a pipe, a power of two up to GTM_FLOWS, which a reset restores */
  GTM_PORT_BCOUNT,      /* a = port: boundary count a stopped port keeps, as the block shows it */
  GTM_NUM_FIELDS
};

/* Verdict fields for gtm_verdict(id, field) */
enum gtm_vfield {
  GTM_V_STATE = 0,   /* 0 pending, 1 decided */
  GTM_V_DROP,
  GTM_V_PORT,
  GTM_V_DETNET,
  GTM_V_QUEUE,       /* cycle ID for DetNet, class for best effort */
  GTM_V_TAG,         /* target boundary count mod 16 */
  GTM_V_TARGET_B,
  GTM_V_CELLS,
  GTM_V_LENGTH,
  GTM_V_IN_CYCLE,
  GTM_V_AMBIGUOUS,   /* the other side of a boundary or account limit is also accepted */
  GTM_V_ALT_DROP,
  GTM_V_ALT_QUEUE,
  GTM_V_ALT_TAG,
  GTM_V_FATE,        /* 0 queued, 1 departed, 2 left at boundary, 3 demoted, 4 dropped */
  GTM_V_FIT,         /* DetNet: 1 must leave, 0 may be left, -1 must be left, 2 not known yet */
  GTM_V_EXPECT_KIND, /* 0 none, 1 MPLS, 2 IPv4, 3 IPv6 */
  GTM_V_EXPECT_VALUE,/* TC or DSCP expected on egress, -1 unchanged */
  GTM_V_PIPE,
  GTM_V_CLASS,
  GTM_V_IFACE,
  GTM_V_TAG_OFFSET,  /* byte offset of the label or IP header that carries the tag */
  GTM_V_CHARGE,      /* cells charged to budgets, contracts and accounts */
  GTM_NUM_VFIELDS
};

/* Setup */
void gtm_reset(void);
void gtm_set(int field, int a, int b, long long value);
long long gtm_get(int field, int a, int b);

/* Time, once a clock: clock index, node time and step strobe */
void gtm_clock(long long clock, long long ns, int frac, int step);

/* Frame arrival: bytes first, then the frame with its last-beat clock; returns its id.
   flags bit 0 is a broken tkeep, bits 31:1 count the pauses inside the frame. */
void gtm_byte(int value);
int gtm_frame(int pipe, long long last_clock, long long first_clock, int tuser, int flags);

/* Results */
long long gtm_verdict(int id, int field);
int gtm_frames(void);

/* Field counts, so a caller can check that its numbering matches */
int gtm_abi(void);

/* Departure seen at a MAC: returns 0 if consistent, else an error code with gtm_error() */
int gtm_depart(int id, int port, long long first_clock, long long start_ns, long long end_ns, int aborted);
const char *gtm_error(void);
int gtm_errors(void);

/* The port's MAC held back a frame's first beat for one clock while its wire
   was idle; call it after gtm_clock of that clock. gtm_mac_waits counts them. */
void gtm_mac_wait(int port);
long long gtm_mac_waits(int port);

/* Cycle grid of a port: current boundary count, cycle ID and the node time a count began */
long long gtm_bcount(int port);
int gtm_cycle_id(int port);
long long gtm_boundary_ns(int port, long long bcount);
int gtm_quiet(int port, long long clock, int margin);

/* Counters as the model predicts them, with the number of frames open either way */
long long gtm_drops(int port, int reason);
long long gtm_drops_open(int port, int reason);
long long gtm_if_count(int iface, int port, int reason);
/* Over-contract drops of a flow, and its frames still open between over
   contract and another verdict; -1 for a pipe or flow out of range */
long long gtm_flow_over_contract(int pipe, int flow);
long long gtm_flow_over_open(int pipe, int flow);
/* Kind 0 DetNet, 1 demoted, 2 best effort */
long long gtm_sent_frames(int port, int kind);
long long gtm_sent_bytes(int port, int kind);
long long gtm_resyncs(int port);

/* Best-effort bytes sent per class and the DWRR share the quanta give it, in parts per million */
long long gtm_be_bytes(int port, int cls);
long long gtm_be_share_ppm(int port, int cls);

/* DWRR replay of the port's best-effort departures: the number that the
   rules cannot explain, each reported through gtm_error() */
int gtm_dwrr_replay(int port);

/* Classes the last replay found passed over at a decision, each of which
   had to be shown not surely eligible */
long long gtm_dwrr_checks(void);

/* The decision that judged a head holding the turn with credit at the end
   of a cycle, after the last replay. The port's best-effort departures with
   first beats from clock from to to close one cycle. Returns 1 when the class
   of the frame before the last held credit for the last one and sent it, 2
   when the class of the last frame held credit for its next one, which left
   first in a later cycle, and 0 otherwise. */
int gtm_dwrr_edge(int port, long long from, long long to);

/* Stretches of clocks from to to (kind 0), or their clocks (kind 1), in
   which the class queue of the port was surely empty, from the departures */
long long gtm_be_empty(int port, int cls, long long from, long long to, int kind);

/* DWRR rules of the egress page run beside DetNet over the port's active
   bank, with every class backlogged: detnet_ppm of each cycle is DetNet,
   frames are 60 to max_length bytes, and every window of window cycles is
   measured. Results by kind: worst error of a class in ppm of its share,
   most credit a class held, best-effort wire time in ppm of the time DetNet
   leaves free, windows with a class more than 2 % off its share, windows
   measured, best-effort bytes of the last window. */
enum gtm_rules {
  GTM_RULES_ERROR_PPM = 0,
  GTM_RULES_CREDIT,
  GTM_RULES_FILL_PPM,
  GTM_RULES_OVER,
  GTM_RULES_WINDOWS,
  GTM_RULES_WINDOW_BYTES
};
void gtm_dwrr_rules(int port, int cycles, int window, int detnet_ppm, int max_length, unsigned seed);
long long gtm_dwrr_rules_result(int kind, int cls);

/* Bound on a class's share error over a window of window_bytes best-effort
   bytes, in ppm of its share, with credit held up to one quantum plus one
   frame of max_length bytes */
long long gtm_dwrr_bound_ppm(int port, int cls, long long window_bytes, int max_length);

/* Accounts as the model holds them */
long long gtm_reserve_used(int port);
long long gtm_shared_used(void);
long long gtm_class_used(int port, int cls);

/* Occupancy of the buffer, for gtm_occupancy(kind, port). Queued cells are
   those of admitted frames not yet released, in flight those of frames taken
   in and not yet decided plus those of recent departures that may still be
   held. Both are exact only at a quiet point, after every frame has been
   decided and every departure is older than the release delay. */
enum gtm_occ {
  GTM_OCC_TOTAL = 0, /* cells of the buffer */
  GTM_OCC_FREE,      /* total less queued and in flight */
  GTM_OCC_QUEUED,    /* queued cells of the port, or of every port with port -1 */
  GTM_OCC_RESERVE,   /* queued cells charged to the port's reserve, or every reserve with port -1 */
  GTM_OCC_SHARED,    /* queued cells charged to the shared pool by the port, or by every port with port -1 */
  GTM_OCC_IN_FLIGHT, /* cells of the port, or of every port with port -1, in flight */
  GTM_NUM_OCC
};
long long gtm_occupancy(int kind, int port);

/* Cells by which an account may hold less than the model's charge, because
   a long frame's cells are known only once it is placed: kind 0 the reserve
   of the port (every port with port -1), 1 the shared pool, 2 class cls of
   the port */
long long gtm_account_open(int kind, int port, int cls);

/* Whether the accounts agree with the queued frames: 0 if so, else an error code with gtm_error() */
int gtm_check_accounts(void);

/* End of traffic: frames still open, and a check that nothing predicted certain is missing */
int gtm_finish(long long clock);

#ifdef __cplusplus
}
#endif

#endif
