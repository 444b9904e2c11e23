// Transaction-level reference model of the retimer, its scoreboard, and a passive lane decoder.

/* verilator lint_off DECLFILENAME */  // the port decoders belong with the model that uses them
/* verilator lint_off SYMRSVDWORD */  // "stack" is the protocol's own term
/* verilator lint_off UNUSEDSIGNAL */  // int arguments carry small values

// Payload flits carry a tag (source port, stack, index) in payload bytes 4 to 9, and the rest of
// the payload follows from the tag, so a flit can be checked on arrival without keeping a copy.
// Every first transmission by a neighbor is pushed on the queue of its direction and stack, and
// every commit by the far neighbor must match the head of that queue. Entries that may be lost
// legally (a link down) are marked and can be skipped, but never reordered or repeated.
// A nullified flit is no transmission: it is never queued, counted as sent or delivered, and
// its tag goes out again later in an ordinary flit.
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
  longint null_sent[2];
  bit null_tags[longint];

  // credit invariants of the retimer, one set per receiving port
  bit credit_check;
  int sfb_depth;
  int pool_cap[4];
  longint granted[2][4];  // count the retimer granted to neighbor p, as p accepted it
  longint worst_stack[2];
  longint worst_total[2];

  // Entries are counted by flit index per source and stack. The retimer releases the entries of
  // a stack in index order, so the first released[p][s] flits of stack s from neighbor p hold
  // no entry any more. Neighbor p's current link starts at index epoch[p][s].
  longint next_index[2][4];
  longint epoch[2][4];
  longint released[2][4];
  int commit_source[2][$];
  int commit_stack[2][$];
  longint commit_index[2][$];

  // A link down gives back every entry committed before it, a number we learn only when the
  // first later commit reaches the far neighbor, so the checks of that window wait until then.
  bit open[2][4];
  longint open_limit[2][4];
  longint open_peak[2][4];
  longint open_peak_grant[2][4];
  real open_peak_time[2][4];
  longint total_peak[2];
  real total_peak_time[2];
  bit old_window[2];
  bit cleared_since_commit[2];
  real flush_time[2];
  int settled_by_commit[2];
  int settled_by_sent[2];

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
      null_sent[p] = 0;
      worst_stack[p] = 0;
      worst_total[p] = 0;
      old_window[p] = 1'b0;
      flush_time[p] = -1.0e9;
      settled_by_commit[p] = 0;
      settled_by_sent[p] = 0;
      cleared_since_commit[p] = 1'b1;
      total_peak[p] = 0;
      total_peak_time[p] = 0.0;
      for (int s = 0; s < 4; s++) begin
        sent_count[p][s] = 0;
        delivered[p][s] = 0;
        lost[p][s] = 0;
        granted[p][s] = 0;
        next_index[p][s] = 0;
        epoch[p][s] = 0;
        released[p][s] = 0;
        open[p][s] = 1'b0;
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
    if (longint'(index) + 1 > next_index[port][stack])
      next_index[port][stack] = longint'(index) + 1;
  endfunction

  // neighbor `port` sends a payload flit nullified, which the retimer must drop
  function void nullified(int port, int stack, int index);
    null_sent[port]++;
    null_tags[tag_key(port, stack, index)] = 1'b1;
  endfunction

  static function longint tag_key(int port, int stack, int index);
    return (longint'(port) << 40) | (longint'(stack) << 32) | longint'(unsigned'(index));
  endfunction

  function string null_note(int port, int stack, int index);
    return null_tags.exists(tag_key(port, stack, index)) ? ", and a nullified copy was sent" : "";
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
    note_commit(port, source, tag_stack, index,
                (mark & 8'hFC) == TAG_MARK && source <= 1 && tag_stack < num_stacks);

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
           "port %0d stack %0d index %0d arrived but nothing is outstanding (duplicate)%s",
           source,
           tag_stack,
           index,
           null_note(
               source, tag_stack, index
           )
           ));
      return;
    end
    if (expected[source][tag_stack][0].index != index) begin
      fail($sformatf(
           "port %0d stack %0d index %0d arrived while index %0d is next%s",
           source,
           tag_stack,
           index,
           expected[source][tag_stack][0].index,
           null_note(
               source, tag_stack, index
           )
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
    // A new link starts its credit count at 0. Its own flits still held in the retimer are not
    // counted against the new grants, which keeps the check on the safe side.
    settle_all(port);
    for (int s = 0; s < 4; s++) begin
      granted[port][s] = 0;
      epoch[port][s]   = next_index[port][s];
    end
    commit_source[port].delete();
    commit_stack[port].delete();
    commit_index[port].delete();
    old_window[port] = 1'b0;
    cleared_since_commit[port] = 1'b1;
  endfunction

  // The retimer discards its queue toward the hop to `port` at its own link down and gives back
  // the entries of every flit it committed from the other neighbor before that cycle, and no
  // other. Flits committed later wait for the hop, so the first of them to reach the neighbor
  // of `port` on a new link tells how many were given back. Until then at most the flits sent
  // so far can have been committed.
  function void hop_flushed(int port);
    int source;
    source = 1 - port;
    settle_all(source);
    // flits still in flight toward the neighbor arrive before it clears, and are not later ones
    old_window[port]   = !cleared_since_commit[port];
    flush_time[port]   = $realtime;
    total_peak[source] = -1;
    for (int s = 0; s < num_stacks; s++) begin
      open[source][s] = 1'b1;
      open_limit[source][s] = next_index[source][s];
      open_peak[source][s] = -1;
      open_peak_grant[source][s] = 0;
    end
    credit_sample(source, 0);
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
  // on the wire, so the retimer can only have released fewer entries than that, and the check
  // never fails a retimer that holds the invariant.
  function int stack_cap(int stack);
    return (pool_cap[stack] > sfb_depth - 4 * num_stacks) ? sfb_depth - 4 * num_stacks :
        pool_cap[stack];
  endfunction

  // granted but unused, plus committed and not released
  function longint held(int port, int stack, longint gone);
    if (gone < epoch[port][stack]) return granted[port][stack];
    return granted[port][stack] + epoch[port][stack] - gone;
  endfunction

  function void check_stack(int port, int stack, longint value, longint count, real at);
    if (value > worst_stack[port]) worst_stack[port] = value;
    if (value > 64'(4 + stack_cap(stack)))
      fail($sformatf(
           "retimer granted port %0d stack %0d up to %0d at %0t while it held %0d (limit %0d)",
           port,
           stack,
           count,
           at,
           value,
           4 + stack_cap(
               stack
           )
           ));
  endfunction

  function void check_total(int port, longint value, real at);
    if (value > worst_total[port]) worst_total[port] = value;
    if (value > longint'(sfb_depth))
      fail($sformatf(
           "retimer holds %0d entries granted or occupied for port %0d at %0t (SFB_DEPTH %0d)",
           value,
           port,
           at,
           sfb_depth
           ));
  endfunction

  function bit any_open(int port);
    for (int s = 0; s < 4; s++) if (open[port][s]) return 1'b1;
    return 1'b0;
  endfunction

  // Stacks in an open window keep the largest grant plus epoch start, from which the entries
  // given back are taken once known.
  function void credit_sample(int port, int stack);
    longint total;
    if (!credit_check) return;
    total = 0;
    for (int s = 0; s < num_stacks; s++) begin
      if (open[port][s]) begin
        total += granted[port][s] + epoch[port][s];
      end else begin
        total += held(port, s, released[port][s]);
      end
    end
    if (open[port][stack]) begin
      if (granted[port][stack] + epoch[port][stack] > open_peak[port][stack]) begin
        open_peak[port][stack] = granted[port][stack] + epoch[port][stack];
        open_peak_grant[port][stack] = granted[port][stack];
        open_peak_time[port][stack] = $realtime;
      end
    end else begin
      check_stack(port, stack, held(port, stack, released[port][stack]), granted[port][stack],
                  $realtime);
    end
    if (any_open(port)) begin
      if (total > total_peak[port]) begin
        total_peak[port] = total;
        total_peak_time[port] = $realtime;
      end
    end else begin
      check_total(port, total, $realtime);
    end
  endfunction

  // close the window of one stack, `count` flits of which were committed before the link down
  function void settle(int port, int stack, longint count, bit by_commit);
    longint gone;
    longint value;
    if (!open[port][stack]) return;
    open[port][stack] = 1'b0;
    if (by_commit) settled_by_commit[port]++;
    else settled_by_sent[port]++;
    if (count > open_limit[port][stack]) count = open_limit[port][stack];
    if (count > released[port][stack]) released[port][stack] = count;
    gone = (released[port][stack] > epoch[port][stack]) ? released[port][stack] : epoch[port][stack];
    if (open_peak[port][stack] >= 0) begin
      value = open_peak[port][stack] - gone;
      check_stack(port, stack, value, open_peak_grant[port][stack], open_peak_time[port][stack]);
    end
    if (total_peak[port] >= 0) total_peak[port] -= gone;
    if (!any_open(port) && total_peak[port] >= 0) begin
      check_total(port, total_peak[port], total_peak_time[port]);
      total_peak[port] = -1;
    end
  endfunction

  function void settle_all(int port);
    for (int s = 0; s < 4; s++) settle(port, s, open_limit[port][s], 1'b0);
  endfunction

  function void credit_update(int port, int stack, longint count);
    granted[port][stack] = count;
    credit_sample(port, stack);
  endfunction

  // neighbor `port` committed a flit, from the other neighbor's stack and index
  function void note_commit(int port, int source, int stack, int index, bit valid);
    commit_source[port].push_back(valid ? source : -1);
    commit_stack[port].push_back(stack);
    commit_index[port].push_back(longint'(index));
    cleared_since_commit[port] = 1'b0;
    // A new link takes microseconds to train, so a commit soon after the flush is an old flit.
    if (valid && source != port && !old_window[port] && $realtime - flush_time[port] > 1000.0)
      settle(source, stack, longint'(index), 1'b1);
  endfunction

  // Neighbor `port` acknowledged its oldest unacknowledged commit, of `stack`. Flits of a stack
  // leave the retimer in order, so every earlier index of that stack is released too.
  function void ack_sent(int port, int stack);
    int source;
    longint index;
    if (commit_source[port].size() == 0) return;
    source = commit_source[port].pop_front();
    index  = commit_index[port].pop_front();
    if (commit_stack[port].pop_front() != stack)
      fail($sformatf("neighbor %0d acknowledged stack %0d out of its commit order", port, stack));
    if (source < 0 || source == port) return;
    if (index + 1 > released[source][stack]) released[source][stack] = index + 1;
  endfunction

  // end of test: every flit delivered, or lost only where that was allowed
  function void final_check(string what);
    for (int p = 0; p < 2; p++) settle_all(p);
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
    if (null_sent[0] + null_sent[1] > 0)
      $display("%s: nullified flits sent by port 0 %0d, by port 1 %0d, none counted as sent", name,
               null_sent[0], null_sent[1]);
    if (credit_check)
      $display(
          "%s: credits held at most per stack %0d %0d, in total %0d %0d",
          name,
          worst_stack[0],
          worst_stack[1],
          worst_total[0],
          worst_total[1]
      );
    if (credit_check && settled_by_commit[0] + settled_by_commit[1] + settled_by_sent[0] +
                            settled_by_sent[1] > 0)
      $display(
          "%s: stacks after a link down settled by a later commit %0d %0d, by the flits sent %0d %0d",
          name,
          settled_by_commit[0],
          settled_by_commit[1],
          settled_by_sent[0],
          settled_by_sent[1]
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
