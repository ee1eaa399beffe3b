// Buffer manager testbench classes

package bm_tb_pkg;
  import gt_pkg::*;

  // What the testbench does with a stored frame
  typedef enum int {
    ROUTE_SEND,
    ROUTE_DISCARD,
    ROUTE_RECLAIM,
    ROUTE_RELEASE
  } route_e;

  // Draw payload bytes from a seeded xorshift generator, because randomize() is slow
  class bm_bytes;
    static function automatic longint unsigned step(ref longint unsigned state);
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction
  endclass

  class bm_frame;
    int              id;
    int              pipe;
    int              port;
    int              length;
    int              beats;
    logic [IN_USER_W-1:0] tuser;
    byte unsigned    data[];
    route_e          route;

    // Aim of the first beat: clock phase (mod 16) it must be accepted on, or -1
    int              aim_phase;

    // Queue named by the verdict
    qid_t            queue;

    // Seen at the ports
    longint          first_clk;
    longint          last_clk;
    longint          stored_clk;
    longint          verdict_due;
    longint          verdict_clk;
    longint          place_clk;
    bit              forced;
    longint          commit_clk;
    longint          egress_first_clk;
    wframe_t         wframe;
    commit_t         commit;
    int              free_left;
    bit              stored;
    bit              verdict_given;
    bit              handed_over;

    // Beats whose data is expected flagged as uncorrectable
    bit              expect_error[int];
    bit              error_tolerant;
    bit              link_broken;

    function new(int id, int pipe, int port, int length, longint unsigned seed);
      longint unsigned state;
      this.id = id;
      this.pipe = pipe;
      this.port = port;
      this.length = length;
      this.beats = (length + BEAT_BYTES - 1) / BEAT_BYTES;
      this.aim_phase = -1;
      this.route = ROUTE_SEND;
      this.queue = '{port: PORT_W'(port), best_effort: 1'b1, index: 3'd0};
      this.error_tolerant = 0;
      data = new[length];
      state = seed ^ (64'h9E37_79B9_7F4A_7C15 * longint'(id + 1));
      if (state == 0) state = 64'h1;
      for (int i = 0; i < length; i += 8) begin
        longint unsigned word;
        word = bm_bytes::step(state);
        for (int k = 0; k < 8 && i + k < length; k++) data[i+k] = word[8*k+:8];
      end
    endfunction

    // Return one beat of the frame as the stream carries it
    function void beat(int index, output logic [DATA_W-1:0] tdata, output logic [KEEP_W-1:0] tkeep,
                       output logic tlast);
      tdata = '0;
      tkeep = '0;
      for (int k = 0; k < BEAT_BYTES; k++) begin
        int at;
        at = index * BEAT_BYTES + k;
        if (at < length) begin
          tdata[8*k+:8] = data[at];
          tkeep[k] = 1'b1;
        end
      end
      tlast = (index == beats - 1);
    endfunction

    function string name();
      return $sformatf("frame %0d (pipe %0d, port %0d, %0d bytes, %s)", id, pipe, port, length,
                       route.name());
    endfunction
  endclass

  // Number of cells a frame must take, given the beats the write lane put in its first cell
  function automatic int cells_for(int beats, int first_beats);
    return 1 + (beats - first_beats + BEATS_PER_CELL - 1) / BEATS_PER_CELL;
  endfunction

  // Clocks a frame of this many stream bytes takes on a 100 Gb/s wire at 400 MHz, in 1/1000 clock
  function automatic longint wire_milliclocks(int length);
    return longint'(length + WIRE_OVERHEAD_BYTES) * 32;
  endfunction

  // Cell accounts as admission keeps them, indexed by kind, port and class
  class bm_accounts;
    int held[4][NUM_PORTS][NUM_BE_CLASSES];
    int inflight[NUM_PIPES];
    longint total_alloc;
    longint total_free;

    function void clear();
      foreach (held[k, p, c]) held[k][p][c] = 0;
      foreach (inflight[w]) inflight[w] = 0;
      total_alloc = 0;
      total_free = 0;
    endfunction

    function new();
      clear();
    endfunction

    function int cells_held();
      return int'(total_alloc - total_free);
    endfunction

    function int kind_total(acct_kind_e kind);
      int sum;
      sum = 0;
      for (int p = 0; p < NUM_PORTS; p++)
        for (int c = 0; c < NUM_BE_CLASSES; c++) sum += held[kind][p][c];
      return sum;
    endfunction
  endclass

endpackage
