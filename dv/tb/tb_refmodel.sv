// Transaction-level reference model of the retimer, its scoreboard, and a passive lane decoder.

/* verilator lint_off DECLFILENAME */  // the port decoders belong with the model that uses them
/* verilator lint_off SYMRSVDWORD */  // "stack" is the protocol's own term
/* verilator lint_off UNUSEDSIGNAL */  // int arguments carry small values

// Payload flits carry a tag (source port, stack, index) in payload bytes 4 to 9, and the rest of
// the payload follows from the tag, so a flit can be checked on arrival without keeping a copy.
// Every first transmission by a neighbor is pushed on the queue of its direction and stack, and
// every commit by the far neighbor must match the head of that queue. Entries that may be lost
// legally (a link down) are marked and can be skipped, but never reordered or repeated.
class tb_refmodel;

  localparam int TAG_PORT_BYTE = 4;
  localparam int TAG_STACK_BYTE = 5;
  localparam int TAG_INDEX_BYTE = 6;
  localparam int FILL_BYTE = 10;
  localparam bit [7:0] TAG_MARK = 8'hA0;

  typedef struct {
    int  index;
    bit  lossy;
    real sent_time;
  } expect_t;

  string name;
  int num_stacks;
  int errors;
  int print_limit;

  // delivery
  expect_t expected[2][4][$];
  longint sent_count[2][4];
  longint delivered[2][4];
  longint lost[2][4];

  // credit invariants of the retimer, one set per receiving port
  bit credit_check;
  int sfb_depth;
  int pool_cap[4];
  longint granted[2][4];  // count the retimer granted to neighbor p, as p accepted it
  longint acked[2][4];  // flits neighbor p has acknowledged on the wire, by stack
  longint worst_stack[2];
  longint worst_total[2];

  // link down of a hop seen at the retimer, by port
  bit down_marked[2];

  function new(string label = "ref", int stacks = 4);
    name = label;
    num_stacks = stacks;
    errors = 0;
    print_limit = 20;
    credit_check = 1'b0;
    sfb_depth = 64;
    for (int s = 0; s < 4; s++) pool_cap[s] = 24;
    for (int p = 0; p < 2; p++) begin
      down_marked[p] = 1'b0;
      worst_stack[p] = 0;
      worst_total[p] = 0;
      for (int s = 0; s < 4; s++) begin
        sent_count[p][s] = 0;
        delivered[p][s] = 0;
        lost[p][s] = 0;
        granted[p][s] = 0;
        acked[p][s] = 0;
      end
    end
  endfunction

  function void fail(string what);
    errors++;
    if (errors <= print_limit) $display("FAIL %s: %s at %0t", name, what, $realtime);
  endfunction

  // payload
  static function bit [2047:0] make_payload(int port, int stack, int index);
    bit [2047:0] flit;
    bit [  63:0] state;
    bit [  31:0] word;
    flit = '0;
    flit[8*TAG_PORT_BYTE+:8] = TAG_MARK | 8'(port);
    flit[8*TAG_STACK_BYTE+:8] = 8'(stack);
    flit[8*TAG_INDEX_BYTE+:32] = 32'(index);
    state = tb_pkg::prng_seed(index * 8 + port * 4 + stack, "payload");
    for (int b = FILL_BYTE; b < tb_pkg::CRC_BYTE; b += 4) begin
      word = tb_pkg::prng(state);
      for (int k = 0; k < 4 && b + k < tb_pkg::CRC_BYTE; k++) flit[8*(b+k)+:8] = word[8*k+:8];
    end
    return flit;
  endfunction

  static function bit payload_equal(bit [2047:0] a, bit [2047:0] b);
    return a[8*tb_pkg::CRC_BYTE-1:32] == b[8*tb_pkg::CRC_BYTE-1:32];
  endfunction

  // neighbor `port` sends a payload flit for the first time
  function void sent(int port, int stack, int index);
    expect_t entry;
    entry.index = index;
    entry.lossy = 1'b0;
    entry.sent_time = $realtime;
    expected[port][stack].push_back(entry);
    sent_count[port][stack]++;
  endfunction

  // neighbor `port` commits a good payload flit
  function void received(int port, bit [2047:0] flit);
    int source;
    int tag_stack;
    int index;
    int stack;
    bit [7:0] mark;
    mark = flit[8*TAG_PORT_BYTE+:8];
    source = int'(mark[1:0]);
    tag_stack = int'(flit[8*TAG_STACK_BYTE+:8]);
    index = int'(flit[8*TAG_INDEX_BYTE+:32]);
    stack = int'(flit[3:2]);

    if ((mark & 8'hFC) != TAG_MARK || source > 1 || tag_stack >= num_stacks) begin
      fail($sformatf(
           "port %0d committed a flit without a valid tag (bytes 4..9 %h)",
           port,
           flit[8*TAG_PORT_BYTE+:48]
           ));
      return;
    end
    if (source == port) begin
      fail($sformatf(
           "port %0d received its own flit back (stack %0d index %0d)", port, tag_stack, index));
      return;
    end
    if (stack != tag_stack)
      fail($sformatf(
           "stack changed: port %0d index %0d sent on stack %0d arrived on stack %0d",
           source,
           index,
           tag_stack,
           stack
           ));
    if (!tb_pkg::flit_crc_ok(flit))
      fail($sformatf(
           "CRC wrong on arrival: from port %0d stack %0d index %0d", source, tag_stack, index));
    if (!payload_equal(flit, make_payload(source, tag_stack, index)))
      fail($sformatf("payload changed: from port %0d stack %0d index %0d", source, tag_stack, index
           ));

    // in order, exactly once, skipping entries that were allowed to be lost
    while (expected[source][tag_stack].size() > 0 && expected[source][tag_stack][0].lossy &&
           expected[source][tag_stack][0].index != index) begin
      void'(expected[source][tag_stack].pop_front());
      lost[source][tag_stack]++;
    end
    if (expected[source][tag_stack].size() == 0) begin
      fail($sformatf(
           "port %0d stack %0d index %0d arrived but nothing is outstanding (duplicate)",
           source,
           tag_stack,
           index
           ));
      return;
    end
    if (expected[source][tag_stack][0].index != index) begin
      fail($sformatf(
           "port %0d stack %0d index %0d arrived while index %0d is next",
           source,
           tag_stack,
           index,
           expected[source][tag_stack][0].index
           ));
      // resynchronise on the arriving flit, if it is outstanding at all
      foreach (expected[source][tag_stack][k]) begin
        if (expected[source][tag_stack][k].index == index) begin
          for (int j = 0; j <= k; j++) void'(expected[source][tag_stack].pop_front());
          break;
        end
      end
      return;
    end
    void'(expected[source][tag_stack].pop_front());
    delivered[source][tag_stack]++;
  endfunction

  // everything sent so far toward or from a hop that lost its link-layer state may be lost
  function void lose_outstanding();
    for (int p = 0; p < 2; p++)
    for (int s = 0; s < 4; s++) foreach (expected[p][s][k]) expected[p][s][k].lossy = 1'b1;
  endfunction

  // A hop that lost its state may lose every flit on its way toward that hop, and of the flits
  // its neighbor sent only those the neighbor had not seen acknowledged (marked by mark_lossy).
  // Without a call of hop_down the flits toward the hop are marked when its neighbor clears,
  // which comes some hundred cycles after the retimer's link down.
  function void link_cleared(int port);
    if (!down_marked[port])
      for (int s = 0; s < 4; s++)
        foreach (expected[1-port][s][k]) expected[1-port][s][k].lossy = 1'b1;
    for (int s = 0; s < 4; s++) begin
      // The flush frees at most what was granted toward the hop, and the new count starts at 0.
      granted[port][s] = 0;
      acked[1-port][s] = 0;
      acked[port][s] = granted[1-port][s];
    end
  endfunction

  // The retimer discards its queue toward the hop to `port` at its own link down and gives the
  // entries back to the other hop's stacks at once, some hundred cycles before the neighbor
  // receives TRN_DOWN and clears. We count them as freed from that cycle, or a full queue
  // toward the downed hop shows up as an over-grant on the other hop.
  function void hop_flushed(int port);
    for (int s = 0; s < 4; s++) begin
      if (acked[port][s] < granted[1-port][s]) acked[port][s] = granted[1-port][s];
    end
  endfunction

  // The retimer took the hop to `port` down now. Only flits sent toward it so far may be lost.
  // The neighbor clears at TRN_DOWN and again at the DETECT step that follows, and neither clear
  // marks more flits until hop_up.
  function void hop_down(int port);
    for (int s = 0; s < 4; s++) foreach (expected[1-port][s][k]) expected[1-port][s][k].lossy = 1'b1;
    down_marked[port] = 1'b1;
  endfunction

  function void hop_up(int port);
    down_marked[port] = 1'b0;
  endfunction

  function void mark_lossy(int port, int stack, int index);
    foreach (expected[port][stack][k])
    if (expected[port][stack][k].index == index) expected[port][stack][k].lossy = 1'b1;
  endfunction

  function longint outstanding(int port, int stack);
    return longint'(expected[port][stack].size());
  endfunction

  function longint outstanding_all();
    longint total;
    total = 0;
    for (int p = 0; p < 2; p++) for (int s = 0; s < 4; s++) total += outstanding(p, s);
    return total;
  endfunction

  function longint delivered_all();
    longint total;
    total = 0;
    for (int p = 0; p < 2; p++) for (int s = 0; s < 4; s++) total += delivered[p][s];
    return total;
  endfunction

  function longint lost_all();
    longint total;
    total = 0;
    for (int p = 0; p < 2; p++) for (int s = 0; s < 4; s++) total += lost[p][s];
    return total;
  endfunction

  // Both numbers are taken as seen by the neighbors. The acknowledgments counted are those already
  // on the wire, so the retimer can only have freed fewer entries than that, and the check never
  // fails a retimer that holds the invariant.
  function void credit_update(int port, int stack, longint count);
    longint held;
    longint total;
    int cap;
    granted[port][stack] = count;
    if (!credit_check) return;
    cap = (pool_cap[stack] > sfb_depth - 4 * num_stacks) ? sfb_depth - 4 * num_stacks :
        pool_cap[stack];
    held = granted[port][stack] - acked[1-port][stack];
    if (held > worst_stack[port]) worst_stack[port] = held;
    if (held > 64'(4 + cap))
      fail($sformatf(
           "retimer granted port %0d stack %0d up to %0d while %0d are acknowledged downstream (limit %0d)",
           port,
           stack,
           granted[port][stack],
           acked[1-port][stack],
           4 + cap
           ));
    total = 0;
    for (int s = 0; s < num_stacks; s++) total += granted[port][s] - acked[1-port][s];
    if (total > worst_total[port]) worst_total[port] = total;
    if (total > longint'(sfb_depth))
      fail($sformatf(
           "retimer holds %0d entries granted or occupied for port %0d (SFB_DEPTH %0d)",
           total,
           port,
           sfb_depth
           ));
  endfunction

  function void ack_sent(int port, int stack);
    acked[port][stack]++;
  endfunction

  // end of test: every flit delivered, or lost only where that was allowed
  function void final_check(string what);
    for (int p = 0; p < 2; p++) begin
      for (int s = 0; s < num_stacks; s++) begin
        while (expected[p][s].size() > 0 && expected[p][s][0].lossy) begin
          void'(expected[p][s].pop_front());
          lost[p][s]++;
        end
        if (expected[p][s].size() > 0)
          fail($sformatf(
               "%s: %0d flits from port %0d stack %0d never arrived (first index %0d)",
               what,
               expected[p][s].size(),
               p,
               s,
               expected[p][s][0].index
               ));
      end
    end
  endfunction

  function void report();
    for (int p = 0; p < 2; p++)
    $display(
        "%s: from port %0d sent %0d %0d %0d %0d delivered %0d %0d %0d %0d lost %0d",
        name,
        p,
        sent_count[p][0],
        sent_count[p][1],
        sent_count[p][2],
        sent_count[p][3],
        delivered[p][0],
        delivered[p][1],
        delivered[p][2],
        delivered[p][3],
        lost[p][0] + lost[p][1] + lost[p][2] + lost[p][3]
    );
    if (credit_check)
      $display(
          "%s: credits held at most per stack %0d %0d, in total %0d %0d",
          name,
          worst_stack[0],
          worst_stack[1],
          worst_total[0],
          worst_total[1]
      );
  endfunction

endclass

// Passive decoder of one direction of a lane bundle: finds the SDS on the used lanes, descrambles,
// and returns whole flits with the time at which their first beat was complete. The caller feeds
// words already aligned across lanes and in transmit lane order, with the transmitter's idle mask.
class tb_port_mon;

  localparam int HUNT = 0;
  localparam int DATA = 1;

  typedef struct {
    bit [2047:0] flit;
    real time_first;  // word that completed beat 0
    longint word_first;
    bit skip_near;  // a skip set shortly before the flit
    real last_skip;  // the last skip set before the flit
  } flit_rec_t;

  string name;
  int state;
  int width;
  int lane_of[16];
  bit [17:0] used;
  bit [22:0] lfsr[16];
  int beat_index;
  bit [511:0] beat;
  bit second_half;
  bit swallow;
  bit [2047:0] flit;
  real time_first;
  longint word_first;
  longint words;
  longint last_skip_word;
  real last_skip_time;

  flit_rec_t flits[$];
  longint sds_count;
  longint skip_count;
  longint flit_count;
  longint nop_count;
  longint payload_count;
  bit keep;

  function new(string label = "mon");
    name = label;
    state = HUNT;
    width = 0;
    used = '0;
    beat_index = 0;
    second_half = 1'b0;
    swallow = 1'b0;
    words = 0;
    last_skip_word = -1000;
    last_skip_time = -1.0e9;
    sds_count = 0;
    skip_count = 0;
    flit_count = 0;
    nop_count = 0;
    payload_count = 0;
    keep = 1'b1;
  endfunction

  function int lane_matches(bit [575:0] data, bit [31:0] pattern, int lanes);
    int count;
    count = 0;
    for (int l = 0; l < lanes; l++) if (data[32*lane_of[l]+:32] == pattern) count++;
    return count;
  endfunction

  function void set_lanes(bit [17:0] idle);
    int n;
    used = ~idle;
    n = tb_pkg::popcount18(used);
    width = (n == 16 || n == 8) ? n : 0;
    for (int l = 0; l < 16; l++) lane_of[l] = 0;
    for (int l = 0; l < width; l++) lane_of[l] = tb_pkg::nth_lane(used, l);
  endfunction

  function void seed();
    for (int l = 0; l < 16; l++) lfsr[l] = tb_pkg::scr_seed(l);
    beat_index = 0;
    second_half = 1'b0;
    swallow = 1'b0;
  endfunction

  function void sample (bit [575:0] data, bit [17:0] idle, real now);
    int threshold;
    bit [22:0] register;
    bit [31:0] keys;
    words++;
    if (~idle != used) begin
      set_lanes(idle);
      state = HUNT;
    end
    if (width == 0) begin
      state = HUNT;
      return;
    end
    threshold = (width == 16) ? tb_pkg::MATCH_MIN_16 : tb_pkg::MATCH_MIN_8;

    if (swallow) begin
      swallow = 1'b0;
      return;
    end

    if (state == HUNT) begin
      if (lane_matches(data, tb_pkg::SDS_WORD, width) >= threshold) begin
        state = DATA;
        sds_count++;
        seed();
        swallow = (width == 8);
      end
      return;
    end

    // training sets of a retrain, which may cut a flit
    if (lane_matches(data, tb_pkg::TS_MARKER, width) >= threshold) begin
      state = HUNT;
      return;
    end

    // flit boundary: skip set or SDS
    if (beat_index == 0 && !second_half) begin
      if (lane_matches(data, tb_pkg::SKIP_WORD, width) >= threshold) begin
        skip_count++;
        last_skip_word = words;
        last_skip_time = now;
        swallow = (width == 8);
        return;
      end
      if (lane_matches(data, tb_pkg::SDS_WORD, width) >= threshold) begin
        sds_count++;
        seed();
        swallow = (width == 8);
        return;
      end
    end

    if (width == 16) begin
      for (int l = 0; l < 16; l++) beat[32*l+:32] = data[32*lane_of[l]+:32];
    end else if (!second_half) begin
      for (int l = 0; l < 8; l++) beat[32*l+:32] = data[32*lane_of[l]+:32];
      second_half = 1'b1;
      return;
    end else begin
      for (int l = 0; l < 8; l++) beat[32*(l+8)+:32] = data[32*lane_of[l]+:32];
      second_half = 1'b0;
    end

    for (int l = 0; l < 16; l++) begin
      register = lfsr[l];
      keys = tb_pkg::scr_word(register);
      lfsr[l] = register;
      beat[32*l+:32] = beat[32*l+:32] ^ keys;
    end
    flit[512*beat_index+:512] = beat;
    if (beat_index == 0) begin
      time_first = now;
      word_first = words;
    end
    if (beat_index == 3) begin
      flit_rec_t rec;
      int skip_span;
      skip_span  = 2 * (32 / width) + 1;
      beat_index = 0;
      flit_count++;
      if (flit[1:0] == tb_pkg::TYPE_NOP) nop_count++;
      else payload_count++;
      if (keep) begin
        rec.flit = flit;
        rec.time_first = time_first;
        rec.word_first = word_first;
        rec.skip_near = (word_first - last_skip_word) <= longint'(skip_span);
        rec.last_skip = last_skip_time;
        flits.push_back(rec);
      end
    end else begin
      beat_index++;
    end
  endfunction

endclass

// Undoes a channel's lane delays and routing from the receive side, so a tb_port_mon behind it
// sees the transmitter's words, each at the receive edge in which it is complete on every used
// lane. Delays and routes are copied in from the channel before link-up and must not change.
class tb_deskew;

  int delay[18];
  int route[18];
  int lag;
  bit [127:0] history[18];

  function new();
    lag = 0;
    for (int l = 0; l < 18; l++) begin
      delay[l]   = 0;
      route[l]   = l;
      history[l] = '0;
    end
  endfunction

  // lag in words from the largest delay over the lanes in use
  function void set_used(bit [17:0] used);
    int largest;
    largest = 0;
    for (int l = 0; l < 18; l++) if (used[l] && delay[l] > largest) largest = delay[l];
    lag = (largest + 31) / 32;
  endfunction

  function bit [575:0] push(bit [575:0] rx_word);
    bit [575:0] word;
    int start;
    for (int r = 0; r < 18; r++) history[r] = {rx_word[32*r+:32], history[r][127:32]};
    word = '0;
    for (int t = 0; t < 18; t++) begin
      start = 96 - 32 * lag + delay[t];
      if (start >= 0 && start <= 96) word[32*t+:32] = history[route[t]][start+:32];
    end
    return word;
  endfunction

endclass

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYMRSVDWORD */
/* verilator lint_on DECLFILENAME */
