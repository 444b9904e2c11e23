// Cut-through mode tests of tb_fwd

// registers
localparam bit [11:0] CT_CTRL = 12'h024;
localparam bit [11:0] CT_RETRAIN_CTRL = 12'h008;
localparam bit [11:0] CT_GOOD[2] = '{12'h184, 12'h194};
localparam bit [11:0] CT_NULL[2] = '{12'h188, 12'h198};
localparam bit [11:0] CT_NULLIFIED[2] = '{12'h180, 12'h190};
localparam bit [31:0] CT_RETRAIN[2] = '{32'h0000_0103, 32'h0000_0203};
localparam int CT_CNT_TIMEOUTS = 6;
localparam int CT_CNT_FLITS_TX = 11;

// cut-through latency goal of the specification, checked in ct_flow
localparam int CT_LIMIT_16 = 18;
localparam int CT_LIMIT_8 = 20;

// a store-and-forward flit may itself meet the goal, so only one under it counts as cut through
localparam int CT_CUT_16 = CT_LIMIT_16 - 1;
localparam int CT_CUT_8 = CT_LIMIT_8 - 1;

// A cleared enable still covers a flit whose first beat leaves up to this many cycles after
// the write, because the flit may have started before it.
localparam int CT_GRACE = 64;

// corrected flits alone: rounds, the most clean flits behind one, the fewest per phase and port
localparam int CT_SINGLE_ROUNDS = 64;
localparam int CT_SINGLE_BEHIND = 3;
localparam int CT_SINGLE_PHASE_MIN = 3;

// waits in cycles
localparam int CT_REPLAY_WAIT = 4000;
localparam int CT_SETTLE = 400;
localparam int CT_RING_WAIT = 1000;

// cases from the protocol models: rounds, offsets swept in cycles, and what counts as reached
localparam int CT_ROUNDS = 16;
localparam int CT_OFFSETS = 32;
localparam int CT_RING_ROUNDS = 3;
localparam int CT_HOLD_NEAR = 12;
localparam int CT_HOLD_HITS = 3;

// NAK against a timed copy: rounds and traffic rate
localparam int CT_NAK_ROUNDS = 128;
localparam int CT_NAK_RATE = 80;

// Lead of the timed flit in cycles before the NAK is due, indexed by the NAKing hop and then
// the timed flit's hop (0 at 16 lanes, 1 at 8), and the offset range beyond one slot of the
// timed flit's hop. A flit from 8 lanes is queued earlier, because it arrives at half pace and
// its copy waits for its last beat. A NAK from 8 lanes is taken later, and the negative lead
// queues the flit after the NAK is due. The values centre the arrivals on the window seen in
// trial runs of the four width pairs.
localparam int CT_NAK_LEAD[2][2] = '{'{4, 10}, '{-1, 4}};
localparam int CT_NAK_SPAN = 6;

// n + 1 behind n: rounds and NOP slots between the two
localparam int CT_COPY_ROUNDS = 60;
localparam int CT_COPY_GAP_LOW = 5;
localparam int CT_COPY_GAPS = 3;

// copy at the low-power check: rounds and the lead ahead of the last LP_CONFIRM in cycles
localparam int CT_LP_ROUNDS = 21;
localparam int CT_LP_LEAD = 40;
localparam int CT_LP_STEP = 2;

// A NAK whose flit began to arrive this many cycles ago has been taken by the replay ring
// (decision within 11 cycles of the closing beat, which comes 3 cycles after beat 0 at 16 lanes).
localparam int CT_NAK_TAKEN = 16;
localparam bit [11:0] CT_REPLAY_TIMEOUT = 12'h010;
localparam int CT_LONG_TIMEOUT = 20000;

// ------------------------------------------------------------------------------------------
// what the ports show of cut-through
// ------------------------------------------------------------------------------------------
// Enables by transmit port: port A sends direction B to A (BA_EN, bit 1) and port B direction
// A to B (AB_EN, bit 0). Each interval runs from the write that set the bit to the write that
// cleared it, or is still open (end below zero).
bit ct_watch = 1'b0;
bit [1:0] ct_value = 2'b00;
real ct_on_since[2][$];
real ct_off_since[2][$];

// first arrival of each payload flit, good or corrected, by tag
real ct_arrive[longint];
bit ct_arrive_skip[longint];
bit ct_arrive_fixed[longint];
bit ct_crc_tags[longint];
bit ct_null_tags[longint];

// counts per transmit port since the last counter read
longint ct_nulls[2];
longint ct_nulls_crc[2];
longint ct_nulls_fixed[2];
longint ct_nulls_null[2];
longint ct_first[2];
longint ct_fast[2];
longint ct_near[2];
longint ct_slow_skip[2];
longint ct_saf_fast[2];
longint ct_fixed_fast[2];
longint ct_bad_null[2];
longint ct_bad_seq[2];

// totals of the run, and nullified flits that reached each port intact or corrected
longint ct_null_in[2];
longint ct_nulls_total[2];
longint ct_nulls_crc_total[2];
longint ct_nulls_fixed_total[2];
longint ct_nulls_null_total[2];

// by tag: when a nullified copy and the first good transmission left the retimer, the latter's
// seq, and whether it was counted as cut through
real ct_null_time[longint];
real ct_first_time[longint];
real ct_again_time[longint];
real ct_nak_at[2];
bit [7:0] ct_first_seq[longint];
bit ct_first_fast[longint];

// latency of first transmissions per transmit port, in cycles from the arrival, for the report
longint ct_lat_hist[2][64];

// A port that goes to electrical idle in the middle of a payload flit. A NOP may be cut, since
// every flit in flight is dropped at low-power entry.
bit ct_watch_cut = 1'b0;
int ct_cut_faults = 0;
bit [17:0] ct_idle_before[2];

// last CT_GOOD read per port
bit [31:0] ct_good_read[2];

// next new sequence number each port must send
bit [7:0] ct_next_seq[2];
bit ct_next_valid[2];
int ct_clears_seen[2];

initial begin
  for (int p = 0; p < 2; p++) begin
    ct_nulls[p] = 0;
    ct_nulls_crc[p] = 0;
    ct_nulls_fixed[p] = 0;
    ct_nulls_null[p] = 0;
    ct_first[p] = 0;
    ct_fast[p] = 0;
    ct_near[p] = 0;
    ct_slow_skip[p] = 0;
    ct_saf_fast[p] = 0;
    ct_fixed_fast[p] = 0;
    ct_bad_null[p] = 0;
    ct_bad_seq[p] = 0;
    ct_null_in[p] = 0;
    ct_nulls_total[p] = 0;
    ct_nulls_crc_total[p] = 0;
    ct_nulls_fixed_total[p] = 0;
    ct_nulls_null_total[p] = 0;
    ct_next_valid[p] = 1'b0;
    ct_clears_seen[p] = 0;
    ct_nak_at[p] = -1.0;
  end
  #(1ns);
  if (test.substr(0, 2) == "ct_") ct_watch = 1'b1;
  if (test == "ct_fix_single") fix_watch = 1'b1;
  if (test == "ct_phase") land_watch = 1'b1;
end

function automatic int ct_enable_bit(input int port);
  return (port == 0) ? 1 : 0;
endfunction

// From a 16-lane hop to an 8-lane one the store-and-forward path comes within the 8-lane goal,
// so while the hops differ in width no flit is told as cut through by its latency. Nor is one
// after a neighbor clock outside the specified offset, whose elastic buffer may then run at a
// lower fill and take cycles off the store-and-forward path (ct_latency_off).
bit ct_latency_off = 1'b0;

function automatic int ct_limit(input int port);
  if (ct_latency_off || mon_out[port].width != mon_in[1-port].width) return 0;
  return (mon_out[port].width == 8) ? CT_LIMIT_8 : CT_LIMIT_16;
endfunction

// latency that only a cut-through flit meets, 0 where none is told
function automatic int ct_cut_limit(input int port);
  if (ct_limit(port) == 0) return 0;
  return (mon_out[port].width == 8) ? CT_CUT_8 : CT_CUT_16;
endfunction

function automatic bit ct_enabled_at(input int port, input real at);
  foreach (ct_on_since[port][k])
  if (ct_on_since[port][k] < at &&
      (ct_off_since[port][k] < 0.0 || at <= ct_off_since[port][k] + real'(CT_GRACE) * PERIOD))
    return 1'b1;
  return 1'b0;
endfunction

// A nullified flit, and a flit under the cut-through goal, may leave a port only toward a
// neighbor that sent NULL_OK 1 and with the direction enabled.
function automatic bit ct_allowed(input int port, input real at);
  return links[port].null_ok && ct_enabled_at(port, at);
endfunction

function automatic string ct_state(input int port);
  return $sformatf("CT_CTRL 0x%0h, NULL_OK %0d from neighbor %s", ct_value, links[port].null_ok,
                   port_name(port));
endfunction

// A nullified flit takes no sequence number, so it carries the next new one, and the next good
// new flit carries the same. Replays go back, and a fresh link-up starts again at 0.
function automatic void ct_check_seq(input int port, input bit [7:0] seq, input bit nullified,
                                     input bit [31:0] header);
  bit [7:0] ahead;
  if (links[port].clears != ct_clears_seen[port]) begin
    ct_clears_seen[port] = links[port].clears;
    ct_next_valid[port]  = 1'b0;
  end
  if (!ct_next_valid[port]) begin
    if (nullified) return;
    ct_next_seq[port]   = seq + 8'd1;
    ct_next_valid[port] = 1'b1;
    return;
  end
  ahead = seq - ct_next_seq[port];
  if (!nullified && ahead >= 8'd128) return;
  if (ahead != 0) begin
    ct_bad_seq[port]++;
    if (ct_bad_seq[port] <= 4)
      check(1'b0, $sformatf(
            "port %s sent %s flit with seq %0d while %0d was the next new one (header %h)",
            port_name(port), nullified ? "a nullified" : "a new", seq, ct_next_seq[port], header));
  end
  if (!nullified) ct_next_seq[port] = seq + 8'd1;
endfunction

// arrivals at the retimer that it must not send good as cut-through flits, and the first
// arrival of every payload flit
function automatic void ct_take_in(input int port, input tb_port_mon::flit_rec_t rec, input bit good);
  bit [2047:0] change;
  bit [2047:0] fixed;
  int symbols;
  longint key;
  if ((good || (rs_clean(rec.flit) && flit_nullified(rec.flit))) && rec.flit[20])
    ct_nak_at[port] = rec.time_first;
  if (good) begin
    if (rec.flit[1:0] != TYPE_PAYLOAD) return;
    key = tag_key(rec.flit);
    if (ct_arrive.exists(key)) return;
    ct_arrive[key] = rec.time_first;
    ct_arrive_skip[key] = rec.skip_near;
    ct_arrive_fixed[key] = 1'b0;
    return;
  end
  if (rs_clean(rec.flit)) begin
    if (flit_nullified(rec.flit)) ct_null_in[port]++;
    if (rec.flit[1:0] != TYPE_PAYLOAD) return;
    if (flit_nullified(rec.flit)) ct_null_tags[tag_key(rec.flit)] = 1'b1;
    else ct_crc_tags[tag_key(rec.flit)] = 1'b1;
    return;
  end
  if (flit_decode(rec.flit, change, symbols) != RS_FIXED) return;
  fixed = rec.flit ^ change;
  if (flit_nullified(fixed)) ct_null_in[port]++;
  if (!flit_crc_ok(fixed) || fixed[1:0] != TYPE_PAYLOAD) return;
  key = tag_key(fixed);
  if (ct_arrive.exists(key)) return;
  ct_arrive[key] = rec.time_first;
  ct_arrive_skip[key] = rec.skip_near;
  ct_arrive_fixed[key] = 1'b1;
endfunction

function automatic void ct_latency_restart();
  for (int p = 0; p < 2; p++) for (int c = 0; c < 64; c++) ct_lat_hist[p][c] = 0;
endfunction

// One line per transmit port with the latency histogram since the last restart, at the widths
// the hops have now.
function automatic void ct_report_latency(input string when);
  string line;
  for (int p = 0; p < 2; p++) begin
    line = "";
    for (int c = 0; c < 64; c++)
    if (ct_lat_hist[p][c] > 0) line = {line, $sformatf(" %0d:%0d", c, ct_lat_hist[p][c])};
    $display("%s: latency of first transmissions from %0d lanes to port %s at %0d lanes, histogram%s",
             when, mon_in[1-p].width, port_name(p), mon_out[p].width, line);
  end
  ct_latency_restart();
endfunction

function automatic void ct_take_null(input int port, input tb_port_mon::flit_rec_t rec);
  longint key;
  ct_nulls[port]++;
  ct_nulls_total[port]++;
  if (!ct_allowed(port, rec.time_first)) begin
    ct_bad_null[port]++;
    if (ct_bad_null[port] <= 4)
      check(1'b0, $sformatf(
            "port %s sent a nullified flit (header %h) with %s", port_name(port), rec.flit[31:0],
            ct_state(port)));
  end
  if (rec.flit[1:0] == TYPE_PAYLOAD) ct_check_seq(port, rec.flit[11:4], 1'b1, rec.flit[31:0]);
  key = tag_key(rec.flit);
  if (rec.flit[1:0] == TYPE_PAYLOAD && !ct_null_time.exists(key)) ct_null_time[key] = rec.time_first;
  if (ct_crc_tags.exists(key)) begin
    ct_nulls_crc[port]++;
    ct_nulls_crc_total[port]++;
  end
  if (ct_arrive.exists(key) && ct_arrive_fixed[key]) begin
    ct_nulls_fixed[port]++;
    ct_nulls_fixed_total[port]++;
  end
  if (ct_null_tags.exists(key)) begin
    ct_nulls_null[port]++;
    ct_nulls_null_total[port]++;
  end
endfunction

// First good transmission of a payload flit. A flit under the goal was cut through, and that
// must be allowed. A corrected flit under the goal fails, because it is never sent good as a
// cut-through flit. A flit at the goal itself may have been either, and a cut-through flit
// that met a skip set may take longer, so those are counted apart.
function automatic void ct_take_first(input int port, input tb_port_mon::flit_rec_t rec);
  longint key;
  int latency;
  bit skip;
  key = tag_key(rec.flit);
  ct_first[port]++;
  ct_first_time[key] = rec.time_first;
  ct_first_seq[key] = rec.flit[11:4];
  ct_first_fast[key] = 1'b0;
  if (!ct_arrive.exists(key)) return;
  latency = cycles_between(ct_arrive[key], rec.time_first);
  ct_lat_hist[port][(latency > 63) ? 63 : ((latency < 0) ? 0 : latency)]++;
  ct_first_fast[key] = latency <= ct_cut_limit(port) && !ct_arrive_fixed[key];
  skip = ct_arrive_skip[key] || interval_skip[4+port] >= ct_arrive[key];
  if (latency <= ct_cut_limit(port)) begin
    if (ct_arrive_fixed[key]) begin
      ct_fixed_fast[port]++;
      if (ct_fixed_fast[port] <= 4)
        check(1'b0, $sformatf(
              "port %s sent a corrected flit good %0d cycles after its arrival, as a cut-through flit (header %h)",
              port_name(port), latency, rec.flit[31:0]));
    end else if (ct_allowed(port, rec.time_first)) begin
      ct_fast[port]++;
    end else begin
      ct_saf_fast[port]++;
      if (ct_saf_fast[port] <= 4)
        check(1'b0, $sformatf(
              "port %s sent a flit %0d cycles after its arrival with %s, under the cut-through goal of %0d (header %h)",
              port_name(port), latency, ct_state(port), ct_limit(port), rec.flit[31:0]));
    end
  end else if (latency <= ct_limit(port)) begin
    if (!ct_arrive_fixed[key] && ct_allowed(port, rec.time_first)) ct_near[port]++;
  end else if (skip && ct_allowed(port, rec.time_first)) begin
    ct_slow_skip[port]++;
  end
  ct_arrive.delete(key);
  ct_arrive_skip.delete(key);
  ct_arrive_fixed.delete(key);
endfunction

/* verilator lint_off BLKSEQ */
always @(posedge clk) begin
  bit [17:0] idle_now[2];
  idle_now = '{a_tx_idle, b_tx_idle};
  for (int p = 0; p < 2; p++) begin
    if (ct_watch_cut && mon_out[p] != null && idle_now[p] == '1 && ct_idle_before[p] != '1 &&
        mon_out[p].beat_index != 0 && mon_out[p].flit[1:0] == TYPE_PAYLOAD) begin
      ct_cut_faults++;
      if (ct_cut_faults <= 4)
        check(1'b0, $sformatf("port %s went to electrical idle in the middle of a payload flit",
                              port_name(p)));
    end
    ct_idle_before[p] = idle_now[p];
  end
end
/* verilator lint_on BLKSEQ */

function automatic longint ct_tag(input int port, input int stack, input longint index);
  return tb_refmodel::tag_key(port, stack, int'(index));
endfunction

// ------------------------------------------------------------------------------------------
// tests
// ------------------------------------------------------------------------------------------
class ct_tests;
  static task automatic ct_write(input bit [1:0] value);
    bit on;
    ct_watch = 1'b1;
    for (int p = 0; p < 2; p++) begin
      on = value[ct_enable_bit(p)];
      if (on && !ct_value[ct_enable_bit(p)]) begin
        ct_on_since[p].push_back($realtime);
        ct_off_since[p].push_back(-1.0);
      end
    end
    $display("%0t CT_CTRL 0x%0h", $realtime, value);
    apb_write(CT_CTRL, {30'd0, value});
    for (int p = 0; p < 2; p++) begin
      on = value[ct_enable_bit(p)];
      if (!on && ct_value[ct_enable_bit(p)]) ct_off_since[p][ct_off_since[p].size()-1] = $realtime;
    end
    ct_value = value;
  endtask

  static task automatic ct_rates(input int rate_a, input int rate_b);
    for (int s = 0; s < 4; s++) begin
      la.send_limit[s] = -1;
      lb.send_limit[s] = -1;
    end
    for (int s = 0; s < NUM_STACKS; s++) begin
      la.rate[s] = rate_a;
      lb.rate[s] = rate_b;
    end
  endtask

  // Everything delivered and acknowledged, so every flit counted in the registers has been
  // seen at the ports.
  static task automatic ct_quiet();
    drain();
    ct_rates(0, 0);
  endtask

  // Reads CT_GOOD, CT_NULL and FLITS_TX of both ports (cleared on read) and compares them with
  // the ports. CT_NULL must equal the nullified flits seen, plus at most null_slack flits that a
  // retrain cut on the wire. CT_GOOD lies between the flits seen under the cut-through goal and
  // either those plus the ones over it that met a skip set (tight) or every first transmission.
  // FLITS_TX counts a good cut-through flit, and a nullified one only when it goes out again
  // from its queue, so it equals the first transmissions seen.
  static task automatic ct_read_counters(input string when, input int null_slack[2],
                                         input bit tight);
    for (int p = 0; p < 2; p++) ct_read_port(p, when, null_slack[p], tight);
  endtask

  static task automatic ct_read_port(input int p, input string when, input int null_slack,
                                     input bit tight);
    bit [31:0] good;
    bit [31:0] nulled;
    bit [31:0] sent;
    longint upper;
    apb_read(CT_GOOD[p], good);
    apb_read(CT_NULL[p], nulled);
    read_counter(p, CT_CNT_FLITS_TX, sent);
    ct_good_read[p] = good;
    upper = tight ? ct_fast[p] + ct_near[p] + ct_slow_skip[p] : ct_first[p];
    $display(
        "%0t %s: port %s CT_GOOD %0d CT_NULL %0d, seen %0d first transmissions, %0d within %0d cycles and %0d more within %0d, %0d over it after a skip set, %0d nullified (%0d of CRC errors, %0d of corrected flits, %0d of nullified ones)",
        $realtime, when, port_name(p), good, nulled, ct_first[p], ct_fast[p], ct_cut_limit(p),
        ct_near[p], ct_limit(p), ct_slow_skip[p], ct_nulls[p], ct_nulls_crc[p],
        ct_nulls_fixed[p], ct_nulls_null[p]);
    check(longint'(nulled) >= ct_nulls[p] && longint'(nulled) <= ct_nulls[p] + null_slack,
          $sformatf("%s: %s_CT_NULL %0d, port %s sent %0d nullified flits%s", when, port_name(p),
                    nulled, port_name(p), ct_nulls[p],
                    (null_slack > 0) ? $sformatf(" and had %0d retrains", null_slack) : ""));
    check(longint'(sent) == ct_first[p], $sformatf(
          "%s: FLITS_TX of port %s %0d, %0d first transmissions seen", when, port_name(p), sent,
          ct_first[p]));
    check(longint'(good) >= ct_fast[p] && longint'(good) <= upper, $sformatf(
          "%s: %s_CT_GOOD %0d, port %s sent %0d flits under the cut-through goal and at most %0d could be cut-through flits",
          when, port_name(p), good, port_name(p), ct_fast[p], upper));
    ct_nulls[p] = 0;
    ct_nulls_crc[p] = 0;
    ct_nulls_fixed[p] = 0;
    ct_nulls_null[p] = 0;
    ct_first[p] = 0;
    ct_fast[p] = 0;
    ct_near[p] = 0;
    ct_slow_skip[p] = 0;
  endtask

  static task automatic ct_no_slack(output int slack[2]);
    slack = '{0, 0};
  endtask

  // The neighbors saw nothing wrong from the retimer: no failed flit, no gap, no NAK.
  static task automatic ct_check_neighbors(input string when);
    for (int p = 0; p < 2; p++)
      check(links[p].rx_bad == 0 && links[p].gaps == 0 && links[p].naks_sent == 0, $sformatf(
            "%s: neighbor %s received %0d failing flits and %0d gaps and sent %0d NAKs", when,
            port_name(p), links[p].rx_bad, links[p].gaps, links[p].naks_sent));
  endtask

  // A burst meant for a payload flit can land on a nullified one, which then arrives as a CRC
  // failure, so the count is that of the nullified flits seen at the receive port.
  static task automatic ct_check_nullified_in();
    bit [31:0] word;
    for (int p = 0; p < 2; p++) begin
      apb_read(CT_NULLIFIED[p], word);
      check(longint'(word) == ct_null_in[p], $sformatf(
            "%s_NULLIFIED %0d, %0d nullified flits reached port %s (neighbor %s sent %0d)",
            port_name(p), word, ct_null_in[p], port_name(p), port_name(p), links[p].sent_null));
    end
  endtask

  // A CRC error the code can't see, on one payload flit and the flits after it
  static task automatic ct_crc_burst(input int port, input int count);
    bit [2047:0] mask;
    mask = '0;
    mask[8*CRC_BYTE+:8] = 8'(1 << prng_below(rng, 8));
    if (port == 0) u_nbr_a.inject(u_nbr_a.MATCH_PAYLOAD, 0, count, mask, '0);
    else u_nbr_b.inject(u_nbr_b.MATCH_PAYLOAD, 0, count, mask, '0);
  endtask

  // One or two symbol errors per codeword in the payload bytes behind the tag, on one payload
  // flit and the flits after it. Every one is corrected.
  static task automatic ct_symbol_burst(input int port, input int count);
    bit [2047:0] mask;
    int per_word;
    per_word = 1 + prng_below(rng, 2);
    mask = symbol_errors(0, per_word, tb_refmodel::FILL_BYTE, CRC_BYTE - 1) |
        symbol_errors(1, per_word, tb_refmodel::FILL_BYTE, CRC_BYTE - 1);
    if (port == 0) u_nbr_a.inject(u_nbr_a.MATCH_PAYLOAD, 0, count, '0, mask);
    else u_nbr_b.inject(u_nbr_b.MATCH_PAYLOAD, 0, count, '0, mask);
  endtask

  static task automatic ct_retrain(input int port, input bit from_retimer);
    int ups;
    longint since;
    ups = (port == 0) ? u_nbr_a.link_ups : u_nbr_b.link_ups;
    since = cycles;
    $display("%0t retrain of hop %s from the %s", $realtime, port_name(port),
             from_retimer ? "retimer" : "neighbor");
    if (from_retimer) apb_write(CT_RETRAIN_CTRL, CT_RETRAIN[port]);
    else if (port == 0) u_nbr_a.retrain();
    else u_nbr_b.retrain();
    while (((port == 0) ? u_nbr_a.link_ups : u_nbr_b.link_ups) == ups &&
           cycles - since < NL_RETRAIN_WAIT)
      @(posedge clk);
    check(((port == 0) ? u_nbr_a.link_ups : u_nbr_b.link_ups) > ups, $sformatf(
          "hop %s did not come back from its retrain", port_name(port)));
    wait_active();
    repeat (CT_SETTLE) @(posedge clk);
  endtask

  // ------------------------------------------------------------------------------------------
  // steady traffic with both directions cut through
  // ------------------------------------------------------------------------------------------
  // Light traffic first in store-and-forward mode, which must show no flit under the
  // cut-through goal and meet the limits of 24 and 28, then the same with CT_CTRL = 3, where
  // every clean flit must meet the goal at each slot phase, then saturating traffic. No flit
  // may be nullified, because nothing goes wrong on either hop.
  static task automatic run_ct_flow();
    int slack[2];
    int lat_over_start;
    bit [31:0] value;
    ct_no_slack(slack);
    null_tests::nl_check_offer("link-up");
    check(mon_out[0].width == mon_out[1].width, "ct_flow needs both hops at one width");
    apb_read(CT_CTRL, value);
    check(value == 0, $sformatf("CT_CTRL reads 0x%08h after reset", value));
    repeat (1000) @(posedge clk);
    gap_skips_on(1'b1);
    la.min_gap = 9;
    lb.min_gap = 9;
    phase_mode = 0;
    clean_limit = LATENCY_CLEAN;
    land_over = 0;
    check_latency = 1'b1;
    land_check_latency = 1'b1;
    ct_rates(25, 25);
    wait_delivered(flits / 4);
    ct_quiet();
    check_latency = 1'b0;
    land_check_latency = 1'b0;
    report_land_latency();
    check(land_over == 0, {"store-and-forward, ", latency_listed(land_over)});
    ct_read_counters("store-and-forward", slack, 1'b1);

    // cut-through at low load
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < LAND_PHASES; k++) begin
        land_count[p][k] = 0;
        land_min[p][k] = 0;
        land_max[p][k] = 0;
      end
      land_skip_count[p] = 0;
      land_skip_min[p] = 0;
      land_skip_max[p] = 0;
    end
    phase_mode = 1;
    ct_write(2'b11);
    apb_read(CT_CTRL, value);
    check(value == 32'h3, $sformatf("CT_CTRL reads 0x%08h after a write of 3", value));
    clean_limit = ct_limit(0);
    lat_over_start = lat_over;
    land_over = 0;
    check_latency = 1'b1;
    land_check_latency = 1'b1;
    ct_rates(25, 25);
    wait_delivered(int'(sb.delivered_all()) + flits);
    ct_quiet();
    check_latency = 1'b0;
    land_check_latency = 1'b0;
    report_land_latency();
    check(lat_over == lat_over_start && land_over == 0, $sformatf(
          "%0d flits over the cut-through goal of %0d cycles", land_over, clean_limit));
    for (int p = 0; p < 2; p++)
      for (int k = 0; k < LAND_PHASES; k++)
        check(land_count[p][k] >= LAND_PHASE_MIN, $sformatf(
              "%0d clean flits measured at slot phase %0d of port %s", land_count[p][k], k,
              port_name(p)));
    ct_read_counters("cut-through at low load", slack, 1'b1);
    for (int p = 0; p < 2; p++)
      check(ct_nulls_total[p] == 0, $sformatf(
            "port %s nullified %0d flits on clean hops", port_name(p), ct_nulls_total[p]));

    // under load
    la.min_gap = 0;
    lb.min_gap = 0;
    gap_skips_on(1'b0);
    set_saturate(1'b1);
    wait_delivered(int'(sb.delivered_all()) + flits / 2);
    drain();
    ct_read_counters("cut-through under load", slack, 1'b0);
    for (int p = 0; p < 2; p++) begin
      check(ct_nulls_total[p] == 0, $sformatf(
            "port %s nullified %0d flits on clean hops", port_name(p), ct_nulls_total[p]));
      check_quiet_counters(p);
    end
    ct_check_neighbors("ct_flow");
    ct_check_nullified_in();
  endtask

  // ------------------------------------------------------------------------------------------
  // corrected flits and the flits behind them with both directions cut through
  // ------------------------------------------------------------------------------------------
  // The bursts of fix_latency with CT_CTRL = 3. A corrected flit at the head of a burst is
  // started as a cut-through copy, nullified at its last beat and sent again from its queue,
  // and it and the flits behind it must still leave within 36 cycles, the others within 24
  // and 28. Each port must show a nullified copy of a corrected flit, so that the slow path
  // was taken, and a flit under the goal. With the hops at different widths no flit is told
  // as cut through by its latency, so there x_CT_GOOD must count some instead.
  static task automatic run_ct_fix_latency();
    int slack[2];
    ct_no_slack(slack);
    null_tests::nl_check_offer("link-up");
    phase_mode = 1;
    ct_write(2'b11);
    fix_tests::run_fix_latency();
    for (int p = 0; p < 2; p++) begin
      check(ct_nulls_fixed_total[p] > 0, $sformatf(
            "no cut-through copy of a corrected flit was seen nullified on port %s", port_name(p)));
      if (ct_limit(p) > 0)
        check(ct_fast[p] > 0, $sformatf("nothing was cut through toward %s", port_name(p)));
    end
    ct_read_counters("ct_fix_latency", slack, 1'b0);
    for (int p = 0; p < 2; p++)
      if (ct_limit(p) == 0)
        check(ct_good_read[p] > 0, $sformatf(
              "%s_CT_GOOD is 0 with the hops at different widths", port_name(p)));
    ct_check_neighbors("ct_fix_latency");
    ct_check_nullified_in();
  endtask

  // ------------------------------------------------------------------------------------------
  // corrected flits one at a time with both directions cut through
  // ------------------------------------------------------------------------------------------
  // In each round both neighbors send one payload flit with symbol errors behind the tag, a
  // short while apart, and nothing else is under way. The flit has one symbol error, one in
  // each codeword or two in each, and in every fourth round one to three clean flits follow
  // right behind it. Its cut-through copy goes out nullified, and the good transmission from
  // the queue must still leave within 36 cycles, as must the flits behind it, at every slot
  // phase of both ports. The latency is that of the good transmission, since the nullified
  // copy does not deliver the flit.
  static task automatic run_ct_fix_single();
    int slack[2];
    int rounds;
    int slot;
    int pace[2];
    int behind;
    int corrected;
    bit [2047:0] mask;
    ct_no_slack(slack);
    if (!$value$plusargs("rounds=%d", rounds)) rounds = CT_SINGLE_ROUNDS;
    null_tests::nl_check_offer("link-up");
    slot = (u_nbr_a.width8 || u_nbr_b.width8) ? 8 : 4;
    pace[0] = (!u_nbr_a.width8 && u_nbr_b.width8) ? 2 : 1;
    pace[1] = (!u_nbr_b.width8 && u_nbr_a.width8) ? 2 : 1;
    phase_mode = 1;
    ct_write(2'b11);
    set_rates(0);
    repeat (1000) @(posedge clk);
    gap_skips_on(1'b1);
    fix_check_latency = 1'b1;
    corrected = 0;
    for (int round = 0; round < rounds; round++) begin
      for (int p = 0; p < 2; p++) begin
        case (round % 4)
          0: mask = symbol_errors(prng_below(rng, 2), 1, tb_refmodel::FILL_BYTE, CRC_BYTE - 1);
          1, 3: mask = symbol_errors(0, 1, tb_refmodel::FILL_BYTE, CRC_BYTE - 1) |
              symbol_errors(1, 1, tb_refmodel::FILL_BYTE, CRC_BYTE - 1);
          default: mask = symbol_errors(0, 2, tb_refmodel::FILL_BYTE, CRC_BYTE - 1) |
              symbol_errors(1, 2, tb_refmodel::FILL_BYTE, CRC_BYTE - 1);
        endcase
        behind = (round % 4 == 3) ? 1 + prng_below(rng, CT_SINGLE_BEHIND) : 0;
        if (p == 0) u_nbr_a.inject(u_nbr_a.MATCH_PAYLOAD, 0, 1, '0, mask);
        else u_nbr_b.inject(u_nbr_b.MATCH_PAYLOAD, 0, 1, '0, mask);
        links[p].min_gap = pace[p] - 1;
        links[p].add_payloads(prng_below(rng, NUM_STACKS), 1);
        for (int k = 0; k < behind; k++) links[p].add_payloads(prng_below(rng, NUM_STACKS), 1);
        corrected++;
        repeat (prng_below(rng, 4 * slot)) @(posedge clk);
      end
      while (!(fix_tests::nothing_pending(la) && fix_tests::nothing_pending(lb) &&
               sb.outstanding_all() == 0))
        @(posedge clk);
      repeat ((LATENCY_CORRECTED / slot + 2 + prng_below(rng, 12)) * slot) @(posedge clk);
    end
    drain();
    gap_skips_on(1'b0);
    fix_check_latency = 1'b0;
    fix_tests::report_fix_latency();
    check(fix_over == 0, {"corrected flits alone, ", latency_listed(fix_over)});
    check(fix_count[LAT_CORRECTED] == corrected, $sformatf(
          "%0d corrected flits measured of %0d sent", fix_count[LAT_CORRECTED], corrected));
    check(fix_count[LAT_BEHIND] > 0, "no flit measured behind a corrected one");
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < LAND_PHASES; k++)
        check(phase_flits[1][p][LAT_CORRECTED][k] >= CT_SINGLE_PHASE_MIN, $sformatf(
              "%0d corrected flits measured at slot phase %0d of port %s",
              phase_flits[1][p][LAT_CORRECTED][k], k, port_name(p)));
      check(ct_nulls_fixed_total[p] > 0, $sformatf(
            "no cut-through copy of a corrected flit was seen nullified on port %s", port_name(p)));
    end
    fix_tests::check_no_nak();
    ct_read_counters("ct_fix_single", slack, 1'b0);
    ct_check_neighbors("ct_fix_single");
    ct_check_nullified_in();
  endtask

  // ------------------------------------------------------------------------------------------
  // bursts of CRC errors and of corrected flits from both neighbors
  // ------------------------------------------------------------------------------------------
  // The retimer must nullify the cut-through copy of every flit it drops or corrects, and send
  // the kept flit good later, from its queue or after the neighbor's replay. The neighbors also
  // nullify a share of their payload flits (plusargs), and a copy of one of those must go out
  // nullified as well.
  static task automatic run_ct_errors();
    int slack[2];
    int bursts[2][2];
    int port;
    int kind;
    ct_no_slack(slack);
    bursts = '{'{0, 0}, '{0, 0}};
    null_tests::nl_check_offer("link-up");
    ct_write(2'b11);
    la.min_gap = 3;
    lb.min_gap = 3;
    ct_rates(60, 60);
    while (sb.delivered_all() < longint'(flits)) begin
      repeat (300 + prng_below(rng, 1200)) @(posedge clk);
      port = prng_below(rng, 2);
      kind = prng_below(rng, 2);
      bursts[port][kind]++;
      if (kind == 0) ct_crc_burst(port, 1 + prng_below(rng, 4));
      else ct_symbol_burst(port, 1 + prng_below(rng, 3));
    end
    drain();
    ct_read_counters("ct_errors", slack, 1'b0);
    for (int p = 0; p < 2; p++) begin
      $display("neighbor %s: %0d bursts of CRC errors and %0d of symbol errors", port_name(p),
               bursts[p][0], bursts[p][1]);
      check(ct_nulls_crc_total[1-p] > 0, $sformatf(
            "no cut-through copy of a flit with a CRC error from neighbor %s was seen nullified",
            port_name(p)));
      check(ct_nulls_fixed_total[1-p] > 0, $sformatf(
            "no cut-through copy of a corrected flit from neighbor %s was seen nullified",
            port_name(p)));
      if (links[p].nullify_percent > 0)
        check(ct_nulls_null_total[1-p] > 0, $sformatf(
              "no cut-through copy of a nullified flit from neighbor %s was seen nullified",
              port_name(p)));
    end
    ct_check_neighbors("ct_errors");
    ct_check_nullified_in();
  endtask

  // ------------------------------------------------------------------------------------------
  // neighbor B sends NULL_OK 0, then 1 after a retrain
  // ------------------------------------------------------------------------------------------
  // With CT_CTRL = 3 and CRC errors and corrected flits from A, nothing toward B may be cut
  // through or nullified while B's last TRN_DETECT carried NULL_OK 0, and B must never NAK. B
  // then offers 1 at a retrain and cut-through toward B starts.
  static task automatic run_ct_null_ok_off();
    int slack[2];
    ct_no_slack(slack);
    check(!links[1].null_ok, "ct_null_ok_off needs +nbr_b_null_ok=0");
    repeat (CT_SETTLE) @(posedge clk);
    null_tests::nl_check_status(1, "link-up");
    ct_write(2'b11);
    la.min_gap = 3;
    lb.min_gap = 3;
    ct_rates(40, 40);
    while (sb.delivered_all() < longint'(flits / 2)) begin
      repeat (500 + prng_below(rng, 1000)) @(posedge clk);
      if (prng_below(rng, 2) == 0) ct_crc_burst(prng_below(rng, 2), 1 + prng_below(rng, 3));
      else ct_symbol_burst(prng_below(rng, 2), 1 + prng_below(rng, 3));
    end
    ct_quiet();
    check(lb.naks_sent == 0, $sformatf("neighbor B sent %0d NAKs with NULL_OK 0", lb.naks_sent));
    check(ct_fast[0] > 0, "nothing was cut through toward A");
    ct_read_port(0, "NULL_OK 0 from B", 0, 1'b0);

    // B_CT_GOOD and B_CT_NULL must read 0, which the tight bounds give with nothing allowed
    ct_read_port(1, "NULL_OK 0 from B", 0, 1'b1);

    u_nbr_b.set_null_ok(1'b1);
    ct_retrain(1, 1'b0);
    null_tests::nl_check_status(1, "retrain with NULL_OK 1");
    ct_rates(40, 40);
    while (sb.delivered_all() < longint'(flits)) begin
      repeat (500 + prng_below(rng, 1000)) @(posedge clk);
      ct_crc_burst(prng_below(rng, 2), 1 + prng_below(rng, 3));
    end
    drain();
    check(ct_fast[1] > 0, "nothing was cut through toward B after it sent NULL_OK 1");
    ct_read_counters("NULL_OK 1 from B", slack, 1'b0);
    ct_check_neighbors("ct_null_ok_off");
    ct_check_nullified_in();
  endtask

  // ------------------------------------------------------------------------------------------
  // CT_CTRL changed at random in mid-traffic
  // ------------------------------------------------------------------------------------------
  static task automatic run_ct_toggle();
    int slack[2];
    int writes;
    bit [1:0] value;
    ct_no_slack(slack);
    writes = 0;
    ct_write(2'b11);
    la.min_gap = 2;
    lb.min_gap = 2;
    ct_rates(50, 50);
    while (sb.delivered_all() < longint'(flits)) begin
      repeat (100 + prng_below(rng, 1400)) @(posedge clk);
      do value = 2'(prng_below(rng, 4)); while (value == ct_value);
      ct_write(value);
      writes++;
      if (prng_below(rng, 3) == 0) ct_crc_burst(prng_below(rng, 2), 1 + prng_below(rng, 2));
    end
    drain();
    $display("ct_toggle: %0d writes of CT_CTRL", writes);
    check(writes >= 10, $sformatf("only %0d writes of CT_CTRL", writes));
    for (int p = 0; p < 2; p++) check(ct_on_since[p].size() >= 3, $sformatf(
          "cut-through toward %s was turned on only %0d times", port_name(p), ct_on_since[p].size()));
    ct_read_counters("ct_toggle", slack, 1'b0);
    ct_check_neighbors("ct_toggle");
    ct_check_nullified_in();
  endtask

  // ------------------------------------------------------------------------------------------
  // NAKs from the downstream neighbor while flits are cut through toward it
  // ------------------------------------------------------------------------------------------
  // In each round one neighbor drops a flit of the retimer and NAKs it. A NAK that comes while
  // a cut-through flit is on the wire must nullify that flit, and the replay follows within
  // the bound checked at the ports. Under random traffic a NAK meets a copy too seldom, so the
  // other neighbor also sends one flit timed against the NAK, queued a lead before the NAK is
  // due to leave the dropping neighbor plus an offset swept over the rounds, both taken from
  // the widths of the two hops. Over the run each port must send at least one nullified flit.
  //
  // The neighbors send random skip sets after their payload flits, which moves the slot grid
  // of one neighbor against the other's. Without them a NAK toward a 16-lane hop fed from 8
  // lanes keeps one phase against the timed flit, because the retimer lines its transmit up
  // with the 8-lane arrivals, and that phase missed the copy in every round.
  static task automatic run_ct_nak();
    int slack[2];
    int port;
    int stack;
    int offset;
    int slot_link;
    int slot_other;
    int lead;
    int span;
    int lead_slots;
    longint seq;
    longint since;
    longint slot_at;
    longint key;
    real nak_at;
    bit [31:0] value;
    tb_nbr_link link;
    tb_nbr_link other;
    ct_no_slack(slack);
    ct_write(2'b11);
    la.min_gap = 2;
    lb.min_gap = 2;
    ct_rates(CT_NAK_RATE, CT_NAK_RATE);
    gap_skips_on(1'b1);
    repeat (2000) @(posedge clk);
    for (int round = 0; round < CT_NAK_ROUNDS; round++) begin
      port = round % 2;
      link = links[port];
      other = links[1-port];
      stack = prng_below(rng, NUM_STACKS);

      // lead and offset in cycles
      slot_link = ((port == 0) ? u_nbr_a.width8 : u_nbr_b.width8) ? 8 : 4;
      slot_other = ((port == 0) ? u_nbr_b.width8 : u_nbr_a.width8) ? 8 : 4;
      lead = CT_NAK_LEAD[slot_link / 8][slot_other / 8];
      span = slot_other + CT_NAK_SPAN;
      lead_slots = (lead > 0) ? (lead + slot_link - 1) / slot_link : 0;
      offset = (round / 2) % span;
      seq = link.expect_seq + 2 + prng_below(rng, 6);
      link.drop_arrival_of(seq, 1);
      since = cycles;
      while (!link.arrivals.exists(seq) && cycles - since < CT_REPLAY_WAIT) @(posedge clk);

      // The other neighbor stops its own traffic, so that the timed flit leaves on time and
      // the NAKed port has nothing queued ahead of it.
      for (int s = 0; s < NUM_STACKS; s++) begin
        other.rate[s] = 0;
        other.pending[s] = 0;
      end
      slot_at = link.slot;
      while (link.slot < slot_at + link.ack_delay - lead_slots && cycles - since < CT_REPLAY_WAIT)
        @(posedge clk);
      repeat (lead_slots * slot_link - lead + offset) @(posedge clk);
      key = ct_tag(1 - port, stack, other.tag_index[stack]);
      other.add_payloads(stack, 1);
      for (int s = 0; s < NUM_STACKS; s++) other.rate[s] = CT_NAK_RATE;

      while (!(link.arrivals.exists(seq) && link.arrivals[seq] >= 2) &&
             cycles - since < CT_REPLAY_WAIT)
        @(posedge clk);
      check(link.arrivals.exists(seq) && link.arrivals[seq] >= 2, $sformatf(
            "round %0d: seq %0d not replayed to neighbor %s within %0d cycles", round, seq,
            port_name(port), CT_REPLAY_WAIT));
      nak_at = ct_nak_at[port];
      repeat (50 + prng_below(rng, 300)) @(posedge clk);
      if (ct_null_time.exists(key))
        $display("%0t round %0d: offset %0d, the timed flit nullified on port %s %0d cycles after the NAK flit",
                 $realtime, round, offset, port_name(port), cycles_between(nak_at, ct_null_time[key]));
      else if (ct_first_time.exists(key))
        $display("%0t round %0d: offset %0d, the timed flit sent good on port %s %0d cycles after the NAK flit",
                 $realtime, round, offset, port_name(port), cycles_between(nak_at, ct_first_time[key]));
    end
    gap_skips_on(1'b0);
    drain();
    $display("ct_nak: %0d rounds, %0d and %0d replays timed at ports A and B", CT_NAK_ROUNDS,
             replay_checked[0], replay_checked[1]);
    for (int p = 0; p < 2; p++) begin
      check(ct_nulls_total[p] > 0, $sformatf(
            "no NAK from neighbor %s met a cut-through flit on the wire in %0d rounds",
            port_name(p), CT_NAK_ROUNDS / 2));
      check(replay_checked[p] > 0, $sformatf("no replay timed at port %s", port_name(p)));
      read_counter(p, CT_CNT_TIMEOUTS, value);
      check(value == 0, $sformatf("port %s: TIMEOUTS %0d", port_name(p), value));
      check(links[p].rx_bad == 0, $sformatf(
            "neighbor %s received %0d failing flits", port_name(p), links[p].rx_bad));
    end
    ct_read_counters("ct_nak", slack, 1'b0);
    ct_check_nullified_in();
  endtask

  // ------------------------------------------------------------------------------------------
  // retrains of either hop while flits are cut through
  // ------------------------------------------------------------------------------------------
  // Each hop is retrained by the retimer (CTRL.x_RETRAIN) and by its neighbor, twice over. A
  // flit cut through toward the retraining hop may be cut on the wire, so CT_NULL may count it
  // without the port showing it. A flit cut through from the retraining hop must be nullified.
  static task automatic run_ct_retrain();
    int slack[2];
    int port;
    ct_no_slack(slack);
    ct_write(2'b11);
    la.min_gap = 2;
    lb.min_gap = 2;
    ct_rates(80, 80);
    for (int round = 0; round < 8; round++) begin
      repeat (500 + prng_below(rng, 1500)) @(posedge clk);
      port = (round / 2) % 2;
      ct_retrain(port, round % 2 == 0);
      slack[port]++;
      check(la.clears == 1 && lb.clears == 1, $sformatf(
            "round %0d: a hop lost its link-layer state in the retrain", round));
    end
    wait_delivered(flits);
    drain();
    for (int p = 0; p < 2; p++)
      check(ct_fast[p] > 0, $sformatf("nothing was cut through toward %s", port_name(p)));
    ct_read_counters("ct_retrain", slack, 1'b0);
    ct_check_nullified_in();
  endtask

  // ------------------------------------------------------------------------------------------
  // cut-through toward a neighbor that grants little credit
  // ------------------------------------------------------------------------------------------
  // Neighbor B grants 1 or 2 entries per stack and frees them slowly, so flits toward B often
  // wait for credit and a cut-through flit often takes the last one. The run sets a short
  // round trip on hop B, so credit comes back about as fast as A sends. A flit held out of its
  // queue while it is cut through must still go out exactly once.
  static task automatic run_ct_credit();
    int slack[2];
    ct_no_slack(slack);
    for (int s = 0; s < NUM_STACKS; s++) lb.buffer_size[s] = 1 + prng_below(rng, 2);
    lb.drain_delay = 12;
    ct_write(2'b11);
    la.min_gap = 1;
    ct_rates(60, 20);
    while (sb.delivered_all() < longint'(flits)) begin
      repeat (500 + prng_below(rng, 1500)) @(posedge clk);
      lb.drain_delay = 2 + prng_below(rng, 30);
      if (prng_below(rng, 4) == 0) ct_crc_burst(0, 1);
    end
    drain();
    check(ct_fast[1] > 0, "nothing was cut through toward B");
    ct_read_counters("ct_credit", slack, 1'b0);
    ct_check_neighbors("ct_credit");
    ct_check_nullified_in();
  endtask

  // ------------------------------------------------------------------------------------------
  // cases from the protocol models
  // ------------------------------------------------------------------------------------------
  // waits until both neighbors have nothing queued or unacknowledged
  static task automatic ct_wait_idle(input string when);
    longint since;
    since = cycles;
    while (!(la.idle() && lb.idle()) && cycles - since < CT_REPLAY_WAIT) @(posedge clk);
    check(la.idle() && lb.idle(), $sformatf("%s: flits still unacknowledged after %0d cycles",
                                            when, CT_REPLAY_WAIT));
    repeat (CT_SETTLE) @(posedge clk);
  endtask

  // A NAK of the retimer that rides in a nullified cut-through flit. In each round neighbor X
  // sends a flit with a CRC error to port X, and neighbor Y one with a CRC error that port X cuts
  // through and must nullify. The second leaves 0 to 31 cycles after the first over the rounds,
  // so that the NAK of port X is due just as the copy starts. Neighbor X must see exactly one
  // NAK and replay without its timer, and at each port at least one NAK must come in a
  // nullified flit.
  static task automatic run_ct_nak_in_null();
    int port;
    int hits[2];
    longint naks_at;
    longint timeouts_at;
    longint null_naks_at;
    tb_nbr_link link;
    tb_nbr_link other;
    hits = '{0, 0};
    ct_write(2'b11);
    for (int round = 0; round < 2 * CT_OFFSETS; round++) begin
      port = round % 2;
      link = links[port];
      other = links[1-port];
      repeat (CT_SETTLE) @(posedge clk);
      naks_at = link.naks_received;
      timeouts_at = link.timeouts;
      null_naks_at = link.rx_null_naks;
      link.bad_payloads = 1;
      link.add_payloads(0, 1);
      repeat (round / 2) @(posedge clk);
      other.bad_payloads = 1;
      other.add_payloads(1 % NUM_STACKS, 1);
      ct_wait_idle($sformatf("round %0d", round));
      check(link.naks_received == naks_at + 1, $sformatf(
            "round %0d: neighbor %s received %0d NAKs for one bad flit", round, port_name(port),
            link.naks_received - naks_at));
      check(link.timeouts == timeouts_at, $sformatf(
            "round %0d: neighbor %s replayed on its timer", round, port_name(port)));
      if (link.rx_null_naks > null_naks_at) hits[port]++;
    end
    for (int p = 0; p < 2; p++) begin
      $display("port %s: %0d of %0d NAKs went out in a nullified flit", port_name(p), hits[p],
               CT_OFFSETS);
      check(hits[p] > 0, $sformatf("no NAK of port %s rode in a nullified flit", port_name(p)));
    end
    ct_read_counters("ct_nak_in_null", '{0, 0}, 1'b0);
  endtask

  // A nullified flit from the upstream neighbor, cut through on an idle port. Neighbor A and B
  // in turn nullify one payload flit and send it again. The copy must reach the far neighbor
  // nullified and count 1 in x_NULLIFIED and 1 in CT_NULL of the far port, and the flit sent
  // again is delivered once.
  static task automatic run_ct_null_upstream();
    bit [31:0] word;
    bit [31:0] nullified;
    bit [31:0] nulled;
    bit [31:0] good;
    int port;
    int stack;
    longint key;
    longint seen_at;
    tb_nbr_link link;
    ct_write(2'b11);
    for (int p = 0; p < 2; p++) begin
      apb_read(CT_NULLIFIED[p], word);
      apb_read(CT_NULL[p], word);
      apb_read(CT_GOOD[p], word);
    end
    for (int round = 0; round < CT_ROUNDS; round++) begin
      port = round % 2;
      link = links[port];
      stack = (round / 2) % NUM_STACKS;
      repeat (CT_SETTLE) @(posedge clk);
      key = ct_tag(port, stack, link.tag_index[stack]);
      seen_at = longint'(links[1-port].rx_nullified);
      link.null_payloads = 1;
      link.add_payloads(stack, 1);
      ct_wait_idle($sformatf("round %0d", round));
      apb_read(CT_NULLIFIED[port], nullified);
      apb_read(CT_NULL[1-port], nulled);
      apb_read(CT_GOOD[1-port], good);
      $display("%0t round %0d: %s_NULLIFIED %0d, %s_CT_NULL %0d, %s_CT_GOOD %0d", $realtime,
               round, port_name(port), nullified, port_name(1 - port), nulled, port_name(1 - port),
               good);
      check(link.null_payloads == 0, $sformatf(
            "round %0d: neighbor %s nullified nothing", round, port_name(port)));
      check(nullified == 1 && nulled == 1 && good <= 1, $sformatf(
            "round %0d: %s_NULLIFIED %0d and %s_CT_NULL %0d, expected 1 each, %s_CT_GOOD %0d",
            round, port_name(port), nullified, port_name(1 - port), nulled, port_name(1 - port),
            good));
      check(ct_null_time.exists(key), $sformatf(
            "round %0d: no nullified copy of the flit reached neighbor %s", round,
            port_name(1 - port)));
      check(longint'(links[1-port].rx_nullified) == seen_at + 1, $sformatf(
            "round %0d: neighbor %s received %0d nullified flits, expected 1", round,
            port_name(1 - port), longint'(links[1-port].rx_nullified) - seen_at));
    end
    ct_check_neighbors("ct_null_upstream");
  endtask

  // A NAK from neighbor B while a cut-through flit is on port B. Port B streams one copy at a
  // time, so n + 1 must reach port A after port B has sent n. Neighbor B drops the first
  // arrival of n and NAKs it, and A sends n + 1 a number of NOP slots after n, swept over the
  // rounds, so that in some rounds the NAK comes while the copy of n + 1 is on the wire. That
  // copy must then go out nullified, n is replayed, and n + 1 follows good with seq n + 1. In
  // even rounds n goes right behind another flit, so it leaves from its queue, and in odd
  // rounds it comes alone and is cut through. Both kinds must meet the NAK at least once.
  static task automatic run_ct_nak_copy();
    int behind;
    int gap;
    int hits_queue;
    int hits_cut;
    longint first;
    longint dropped;
    longint key_n;
    longint key_next;
    longint since;
    longint sent_at;
    longint slot_at;
    real nak_at;
    bit [31:0] value;
    hits_queue = 0;
    hits_cut = 0;
    la.min_gap = 0;
    lb.ack_delay = 0;
    ct_write(2'b01);
    for (int round = 0; round < CT_COPY_ROUNDS; round++) begin
      repeat (CT_SETTLE) @(posedge clk);
      behind = (round % 2 == 0) ? 1 : 0;
      gap = CT_COPY_GAP_LOW + (round / 2) % CT_COPY_GAPS;
      first = la.tag_index[0];
      key_n = ct_tag(0, 0, first + behind);
      key_next = ct_tag(0, 0, first + behind + 1);
      dropped = lb.expect_seq + behind;
      lb.drop_arrival_of(dropped, 1);

      // n, alone or behind another flit, then n + 1 after gap NOP slots
      sent_at = la.sent_new;
      la.add_payloads(0, 1 + behind);
      since = cycles;
      while (la.sent_new < sent_at + 1 + behind && cycles - since < CT_REPLAY_WAIT) @(posedge clk);
      slot_at = la.slot;
      while (la.slot < slot_at + gap && cycles - since < CT_REPLAY_WAIT) @(posedge clk);
      la.add_payloads(0, 1);

      while (!(lb.arrivals.exists(dropped) && lb.arrivals[dropped] >= 2) &&
             cycles - since < CT_REPLAY_WAIT)
        @(posedge clk);
      check(lb.arrivals.exists(dropped) && lb.arrivals[dropped] >= 2, $sformatf(
            "round %0d: seq %0d not replayed to neighbor B", round, dropped));
      nak_at = ct_nak_at[1];
      ct_wait_idle($sformatf("round %0d", round));
      if (!ct_first_time.exists(key_n) || !ct_first_time.exists(key_next)) begin
        check(1'b0, $sformatf("round %0d: n or n + 1 was never sent good", round));
        continue;
      end
      $display("%0t round %0d: %0d NOP slots, n %s, NAK flit %0d cycles after n, n + 1 %s %0d cycles after the NAK flit",
               $realtime, round, gap, ct_first_fast[key_n] ? "cut through" : "from its queue",
               cycles_between(ct_first_time[key_n], nak_at),
               ct_null_time.exists(key_next) ? "nullified" : "good",
               ct_null_time.exists(key_next) ? cycles_between(nak_at, ct_null_time[key_next]) :
               cycles_between(nak_at, ct_first_time[key_next]));
      if (ct_again_time.exists(key_n) && nak_at > 0.0 &&
          ct_first_time[key_next] >= nak_at + CT_NAK_TAKEN * PERIOD)
        check(ct_first_time[key_next] > ct_again_time[key_n], $sformatf(
              "round %0d: n + 1 went out good %0d cycles after the NAK flit reached port B, ahead of the replay of n",
              round, cycles_between(nak_at, ct_first_time[key_next])));
      if (!ct_null_time.exists(key_next)) continue;
      check(ct_first_time[key_next] > ct_null_time[key_next], $sformatf(
            "round %0d: the nullified copy of n + 1 came after its good transmission", round));
      check(ct_first_seq[key_next] == ct_first_seq[key_n] + 8'd1, $sformatf(
            "round %0d: n + 1 went out good with seq %0d after n with seq %0d", round,
            ct_first_seq[key_next], ct_first_seq[key_n]));
      if (ct_first_fast[key_n]) hits_cut++;
      else hits_queue++;
    end
    $display("ct_nak_copy: n + 1 nullified by the NAK in %0d rounds with n from its queue and %0d with n cut through",
             hits_queue, hits_cut);
    check(hits_queue > 0, "the NAK never met n + 1 on the wire with n sent from its queue");
    check(hits_cut > 0, "the NAK never met n + 1 on the wire with n cut through");
    read_counter(1, CT_CNT_TIMEOUTS, value);
    check(value == 0, $sformatf("port B: TIMEOUTS %0d", value));
    check(lb.rx_bad == 0, $sformatf("neighbor B received %0d failing flits", lb.rx_bad));
    ct_read_counters("ct_nak_copy", '{0, 0}, 1'b0);
  endtask

  // No new flit is chosen while a cut-through flit is on the wire. Stack 1 of neighbor B is
  // stalled with one entry, so a stack 1 flit (f2) waits at port B for credit, and a stack 0
  // flit (f1) is cut through. B's grant for stack 1 is released 0 to 31 cycles before A sends
  // f1, so in some rounds it reaches port B while f1 is on the wire. f1 must go out good with
  // seq n and f2 after it with seq n + 1, and nothing may be nullified. A round counts when f1
  // was cut through and f2 followed within CT_HOLD_NEAR cycles of its first beat.
  static task automatic run_ct_hold();
    int hits;
    longint key_f1;
    longint key_f2;
    longint spare;
    longint nulls_at;
    longint since;
    int apart;
    hits = 0;
    lb.ack_delay = 2;
    lb.buffer_size[1] = 1;
    ct_write(2'b01);
    for (int round = 0; round < 2 * CT_OFFSETS; round++) begin
      repeat (CT_SETTLE) @(posedge clk);
      nulls_at = ct_nulls_total[1];

      // use up the stack 1 credit, then queue f2 without one
      lb.stall[1] = 1'b1;
      repeat (CT_SETTLE) @(posedge clk);
      spare = lb.granted[1] - lb.committed[1];
      la.add_payloads(1, spare);
      since = cycles;
      while (lb.committed[1] < lb.granted[1] && cycles - since < CT_REPLAY_WAIT) @(posedge clk);
      ct_wait_idle($sformatf("round %0d", round));
      check(lb.committed[1] == lb.granted[1], $sformatf(
            "round %0d: stack 1 of neighbor B still has %0d credits", round,
            lb.granted[1] - lb.committed[1]));
      key_f2 = ct_tag(0, 1, la.tag_index[1]);
      la.add_payloads(1, 1);
      since = cycles;
      while (!la.idle() && cycles - since < CT_REPLAY_WAIT) @(posedge clk);
      repeat (20) @(posedge clk);
      check(!ct_first_time.exists(key_f2), $sformatf(
            "round %0d: f2 left port B without a credit", round));

      key_f1 = ct_tag(0, 0, la.tag_index[0]);
      lb.stall[1] = 1'b0;
      repeat (round % CT_OFFSETS) @(posedge clk);
      la.add_payloads(0, 1);
      ct_wait_idle($sformatf("round %0d", round));
      check(ct_nulls_total[1] == nulls_at, $sformatf(
            "round %0d: port B nullified %0d flits", round, ct_nulls_total[1] - nulls_at));
      if (!ct_first_time.exists(key_f1) || !ct_first_time.exists(key_f2)) begin
        check(1'b0, $sformatf("round %0d: f1 or f2 not sent", round));
        continue;
      end
      if (ct_first_time[key_f1] > ct_first_time[key_f2]) continue;
      check(ct_first_seq[key_f2] == ct_first_seq[key_f1] + 8'd1, $sformatf(
            "round %0d: f2 went out with seq %0d after f1 with seq %0d", round,
            ct_first_seq[key_f2], ct_first_seq[key_f1]));
      apart = cycles_between(ct_first_time[key_f1], ct_first_time[key_f2]);
      if (ct_first_fast[key_f1] && apart <= CT_HOLD_NEAR) hits++;
    end
    $display("ct_hold: f2 right behind a cut-through f1 in %0d rounds", hits);
    check(hits >= CT_HOLD_HITS, $sformatf(
          "f2 followed a cut-through f1 within %0d cycles in %0d rounds, fewer than %0d",
          CT_HOLD_NEAR, hits, CT_HOLD_HITS));
    ct_check_neighbors("ct_hold");
    ct_read_counters("ct_hold", '{0, 0}, 1'b0);
  endtask

  // No cut-through start with the replay ring full. Neighbor B holds its ACK, so port B sends
  // RPLY_DEPTH flits and stops. A then sends one clean flit, which must not leave port B until
  // B's ACK moves again, and then only from its queue. B_CT_GOOD and B_CT_NULL stay 0 from the
  // time the ring is full.
  static task automatic run_ct_ring_full();
    bit [31:0] word;
    bit [31:0] good;
    bit [31:0] nulled;
    longint committed;
    longint firsts_at;
    longint nulls_at;
    longint key;
    longint since;
    apb_write(CT_REPLAY_TIMEOUT, CT_LONG_TIMEOUT);
    ct_write(2'b01);
    for (int round = 0; round < CT_RING_ROUNDS; round++) begin
      repeat (CT_SETTLE) @(posedge clk);
      lb.ack_freeze = 1'b1;
      committed = lb.committed_total;
      for (int s = 0; s < NUM_STACKS; s++) la.add_payloads(s, RPLY_DEPTH / NUM_STACKS);
      since = cycles;
      while (lb.committed_total < committed + RPLY_DEPTH && cycles - since < CT_REPLAY_WAIT)
        @(posedge clk);
      check(lb.committed_total == committed + RPLY_DEPTH, $sformatf(
            "round %0d: neighbor B committed %0d flits, expected %0d", round,
            lb.committed_total - committed, RPLY_DEPTH));
      while (!la.idle() && cycles - since < CT_REPLAY_WAIT) @(posedge clk);
      repeat (CT_SETTLE) @(posedge clk);
      apb_read(CT_GOOD[1], word);
      apb_read(CT_NULL[1], word);

      firsts_at = ct_first[1];
      nulls_at = ct_nulls_total[1];
      key = ct_tag(0, 0, la.tag_index[0]);
      la.add_payloads(0, 1);
      repeat (CT_RING_WAIT) @(posedge clk);
      check(ct_first[1] == firsts_at && ct_nulls_total[1] == nulls_at, $sformatf(
            "round %0d: port B sent %0d flits and %0d nullified ones with its replay ring full",
            round, ct_first[1] - firsts_at, ct_nulls_total[1] - nulls_at));
      check(lb.committed_total == committed + RPLY_DEPTH, $sformatf(
            "round %0d: neighbor B committed a flit past a full replay ring", round));

      lb.ack_freeze = 1'b0;
      ct_wait_idle($sformatf("round %0d", round));
      check(ct_first_time.exists(key) && !ct_first_fast[key], $sformatf(
            "round %0d: the flit %s", round, ct_first_time.exists(key) ? "was cut through" :
            "never left port B"));
      apb_read(CT_GOOD[1], good);
      apb_read(CT_NULL[1], nulled);
      check(good == 0 && nulled == 0, $sformatf(
            "round %0d: B_CT_GOOD %0d and B_CT_NULL %0d from a full replay ring on", round, good,
            nulled));
    end
    ct_check_neighbors("ct_ring_full");
  endtask

  // A cut-through copy at the second low-power check. The retimer never cuts through a
  // duplicate, so we use the other flit that leaves nothing held behind its copy, a nullified
  // one. B asks first and A second, both confirm, and then A sends one nullified payload flit
  // so that it leaves 40 down to 0 cycles before the last LP_CONFIRM has crossed the
  // sideband. A nullified flit delivers nothing, so A may send it while held for low power.
  // A copy on port B at the check counts as a flit held, so the retimer must cancel, and the
  // lanes never go idle in the middle of a payload flit. At least one round must end in
  // LP_CANCEL with a copy seen.
  static task automatic run_ct_lp_copy();
    int hits;
    int lead;
    longint key;
    longint since;
    realtime confirmed[2];
    realtime last;
    realtime answer;
    bit cancelled;
    bit copy;
    hits = 0;
    apb_write(LP_REG_CTRL, LP_CTRL_ENABLED);
    ct_write(2'b01);
    ct_watch_cut = 1'b1;
    for (int round = 0; round < CT_LP_ROUNDS; round++) begin
      lead = CT_LP_LEAD - CT_LP_STEP * round;
      repeat (CT_SETTLE) @(posedge clk);
      lp_tests::lp_mark_counts();
      for (int p = 0; p < 2; p++) confirmed[p] = lp_tests::lp_sent_at(p, SB_LP, LP_CONFIRM);

      lp_tests::lp_ask(1);
      lp_tests::lp_wait_status(LP_B_PENDING, "with B pending");
      lp_tests::lp_ask(0);
      since = cycles;
      while ((lp_tests::lp_sent_at(0, SB_LP, LP_CONFIRM) == confirmed[0] ||
              lp_tests::lp_sent_at(1, SB_LP, LP_CONFIRM) == confirmed[1]) &&
             cycles - since < LP_ANSWER_WAIT)
        @(posedge clk);
      last = lp_tests::lp_sent_at(0, SB_LP, LP_CONFIRM);
      if (lp_tests::lp_sent_at(1, SB_LP, LP_CONFIRM) > last)
        last = lp_tests::lp_sent_at(1, SB_LP, LP_CONFIRM);
      while ($realtime < last + (SB_MESSAGE_CYCLES - lead) * PERIOD) @(posedge clk);

      // the nullified flit, sent again as usual once A may send payload
      key = ct_tag(0, 0, la.tag_index[0]);
      la.null_held = 1'b1;
      la.null_payloads = 1;
      la.add_payloads(0, 1);
      since = cycles;
      while (lp_tests::lp_new(0, LP_CANCEL) + lp_tests::lp_new(0, LP_ENTER) == 0 ||
             lp_tests::lp_new(1, LP_CANCEL) + lp_tests::lp_new(1, LP_ENTER) == 0)
      begin
        if (cycles - since >= LP_ANSWER_WAIT) break;
        @(posedge clk);
      end
      la.null_held = 1'b0;
      check(la.null_payloads == 0, $sformatf("round %0d: neighbor A sent no nullified flit",
                                             round));
      cancelled = lp_tests::lp_new(0, LP_CANCEL) > 0 || lp_tests::lp_new(1, LP_CANCEL) > 0;
      copy = ct_null_time.exists(key);
      answer = lp_tests::lp_received_at(1, cancelled ? LP_CANCEL : LP_ENTER);
      $display("%0t round %0d: nullified flit %0d cycles ahead of the last LP_CONFIRM, %s at B %0d cycles after that confirm ended, %s",
               $realtime, round, lead, cancelled ? "LP_CANCEL" : "LP_ENTER",
               cycles_between(last + SB_MESSAGE_CYCLES * PERIOD, answer),
               copy ? $sformatf("copy on port B %0d cycles after it", cycles_between(
               last + SB_MESSAGE_CYCLES * PERIOD, ct_null_time[key])) : "no copy on port B");
      check(lp_tests::lp_new(0, LP_CANCEL) == lp_tests::lp_new(1, LP_CANCEL) &&
            lp_tests::lp_new(0, LP_ENTER) == lp_tests::lp_new(1, LP_ENTER) &&
            lp_tests::lp_new(0, LP_CANCEL) + lp_tests::lp_new(0, LP_ENTER) == 1, $sformatf(
            "round %0d: LP_CANCEL %0d and %0d, LP_ENTER %0d and %0d at A and B", round,
            lp_tests::lp_new(0, LP_CANCEL), lp_tests::lp_new(1, LP_CANCEL),
            lp_tests::lp_new(0, LP_ENTER), lp_tests::lp_new(1, LP_ENTER)));
      check(!cancelled || copy, $sformatf(
            "round %0d: LP_CANCEL with nothing held and no copy on port B", round));
      if (cancelled && copy) hits++;
      if (!cancelled) begin
        lp_tests::lp_wake(2);
        lp_watch_idle = 1'b0;
      end else begin
        lp_tests::lp_wait_status(0, "after the cancel");
      end
      ct_null_time.delete(key);
      ct_wait_idle($sformatf("round %0d", round));
    end
    ct_watch_cut = 1'b0;
    $display("ct_lp_copy: %0d rounds cancelled for a copy on port B", hits);
    check(hits > 0, "no round met the second low-power check with a copy on port B");
    ct_check_neighbors("ct_lp_copy");
    ct_read_counters("ct_lp_copy", '{0, 0}, 1'b0);
  endtask

  static task automatic run_ct_group(input string name, output bit found);
    found = 1'b1;
    case (name)
      "ct_flow": run_ct_flow();
      "ct_fix_latency": run_ct_fix_latency();
      "ct_fix_single": run_ct_fix_single();
      "ct_errors": run_ct_errors();
      "ct_null_ok_off": run_ct_null_ok_off();
      "ct_toggle": run_ct_toggle();
      "ct_nak": run_ct_nak();
      "ct_retrain": run_ct_retrain();
      "ct_credit": run_ct_credit();
      "ct_nak_in_null": run_ct_nak_in_null();
      "ct_null_upstream": run_ct_null_upstream();
      "ct_nak_copy": run_ct_nak_copy();
      "ct_hold": run_ct_hold();
      "ct_ring_full": run_ct_ring_full();
      "ct_lp_copy": run_ct_lp_copy();
      default: found = 1'b0;
    endcase
  endtask
endclass

// ------------------------------------------------------------------------------------------
// faults in mid-flit, stalls and long runs with cut-through on
// ------------------------------------------------------------------------------------------
// mid-flit faults: rounds, and the sweep of the fault time after beat 0 reached the pins
localparam int CT_FAULT_ROUNDS = 40;
localparam int CT_FAULT_FROM = 4;
localparam int CT_FAULT_SPAN = 10;
localparam int CT_RX_RESET_CYCLES = 20;
localparam int CT_DOWN_WAIT = 20000;
localparam bit [31:0] CT_RETRAIN_LIMIT_ZERO = 32'h1000_0008;

// buffer restarts aimed at copies: the sweep of the lead of a flit's beat 0 at the pins over the
// next restart as irq shows it, in cycles
localparam int CT_AIM_FROM = 8;
localparam int CT_AIM_SPAN = 16;

// traffic per 1,000 slots per stack, and the lanes that die in the degrade
localparam int CT_FAULT_RATE = 40;
localparam int CT_EB_RATE = 80;
localparam int CT_BER_RATE = 60;
localparam int CT_STALL_RATE = 60;
localparam int CT_BER_PHASES = 10;
localparam int CT_DEGRADE_LANES[3] = '{3, 9, 12};

// Link down of the hop at ct_down_port, as irq shows it with only its link-down bit enabled.
// Between the retimer's link down and the TRN_DOWN reaching the neighbor, the entries given
// back show as credit at the other neighbor while the model still counts the dropped flits, so
// the credit check waits, as in the link_down runs.
bit ct_down_on = 1'b0;
bit ct_down_armed = 1'b0;
int ct_down_port = 0;
longint ct_down_at = -1;

/* verilator lint_off BLKSEQ */
always @(posedge clk) begin
  bit quiet;
  if (ct_down_armed && irq) begin
    ct_down_armed = 1'b0;
    ct_down_at = cycles;
    sb.hop_down(ct_down_port);
  end
  if (ct_down_on) begin
    quiet = (ct_down_port == 0) ? a_tx_idle == '1 : b_tx_idle == '1;
    if (quiet && nbr_state(ct_down_port) == ST_ACTIVE) sb.credit_check = 1'b0;
    else if (nbr_state(ct_down_port) != ST_ACTIVE) sb.credit_check = 1'b1;
  end
end
/* verilator lint_on BLKSEQ */

// rising edges of irq while restarts are aimed at, and the flits aimed with the time their
// beat 0 was complete at the pins
bit ct_aim_on = 1'b0;
bit ct_aim_irq_before = 1'b0;
real ct_aim_irqs[$];
longint ct_aim_keys[$];
real ct_aim_at[$];

always @(posedge clk) begin
  if (ct_aim_on && irq && !ct_aim_irq_before) ct_aim_irqs.push_back($realtime);
  ct_aim_irq_before = irq;
end

class ct_fault_tests;
  static task automatic ct_start(input int rate);
    ct_tests::ct_write(2'b11);
    la.min_gap = 2;
    lb.min_gap = 2;
    ct_tests::ct_rates(rate, rate);
  endtask

  // neighbor check of one hop, for runs that disturb the other
  static task automatic ct_check_neighbor(input int p, input string when);
    check(links[p].rx_bad == 0 && links[p].gaps == 0 && links[p].naks_sent == 0, $sformatf(
          "%s: neighbor %s received %0d failing flits and %0d gaps and sent %0d NAKs", when,
          port_name(p), links[p].rx_bad, links[p].gaps, links[p].naks_sent));
  endtask

  // Nullified copies on port p of flits seen at the pins with no CRC error, correction or
  // nullification. Without errors on the wires those were broken inside the retimer.
  static function automatic longint ct_inner_nulls(input int p);
    return ct_nulls_total[p] - ct_nulls_crc_total[p] - ct_nulls_fixed_total[p] -
        ct_nulls_null_total[p];
  endfunction

  static task automatic ct_report_nulls(input string when);
    for (int p = 0; p < 2; p++)
      $display("%s: port %s nullified %0d copies, %0d of flits with a CRC error, %0d of corrected flits, %0d of nullified ones, %0d others",
               when, port_name(p), ct_nulls_total[p], ct_nulls_crc_total[p],
               ct_nulls_fixed_total[p], ct_nulls_null_total[p], ct_inner_nulls(p));
  endtask

  // Waits for the next new payload flit whose beat 0 is complete at the receive pins of port.
  static task automatic ct_arrival_wait(input int port, output longint key, output real at,
                                        output bit found);
    real seen;
    longint since;
    seen = mon_in[port].time_first;
    since = cycles;
    found = 1'b0;
    key = 0;
    at = 0.0;
    while (cycles - since < CT_REPLAY_WAIT) begin
      @(posedge clk);
      if (mon_in[port].state != tb_port_mon::DATA || mon_in[port].beat_index == 0 ||
          mon_in[port].time_first == seen)
        continue;
      seen = mon_in[port].time_first;
      if (mon_in[port].flit[1:0] != TYPE_PAYLOAD) continue;
      key = tag_key(mon_in[port].flit);
      if (ct_first_time.exists(key) || ct_null_time.exists(key)) continue;
      at = seen;
      found = 1'b1;
      return;
    end
  endtask

  // what became of the flit that was arriving at the fault
  static function automatic string ct_outcome(input longint key, input real at);
    if (ct_null_time.exists(key))
      return $sformatf("copy nullified %0d cycles after beat 0 reached the pins",
                       cycles_between(at, ct_null_time[key]));
    if (ct_first_time.exists(key))
      return $sformatf("sent good %0d cycles after beat 0 reached the pins%s",
                       cycles_between(at, ct_first_time[key]),
                       ct_first_fast[key] ? ", under the cut-through goal" : "");
    return "not sent yet";
  endfunction

  static task automatic ct_wait_back(input int port, input int ups, input string when);
    longint since;
    since = cycles;
    while (((port == 0) ? u_nbr_a.link_ups : u_nbr_b.link_ups) == ups &&
           cycles - since < NL_RETRAIN_WAIT)
      @(posedge clk);
    check(((port == 0) ? u_nbr_a.link_ups : u_nbr_b.link_ups) > ups, $sformatf(
          "%s: hop %s not up again after %0d cycles", when, port_name(port), NL_RETRAIN_WAIT));
    wait_active();
    repeat (CT_SETTLE) @(posedge clk);
  endtask

  // ------------------------------------------------------------------------------------------
  // elastic buffer errors of one port under traffic both ways
  // ------------------------------------------------------------------------------------------
  // The neighbor's clock runs far off for a while, as in frame_eb, so the elastic buffer of
  // its port overflows or underflows again and again. A restart drops or delays beats of the
  // flit in flight. The port decoder sees that flit intact at the pins, so a nullified copy of
  // it on the far port shows the break, and at least one must be seen. Under traffic a restart
  // seldom meets a copy, so for a second stretch with the clock still off the neighbor sends
  // only flits aimed at the restarts (ct_aim_restarts). The counters are read once before the
  // clock moves, with the bounds of ct_errors, and after it with the loose ones, because the
  // buffer fill left by the restarts changes the store-and-forward latency.
  static task automatic run_ct_eb();
    int port;
    int swing;
    int aim;
    int aim_from;
    int aim_span;
    int ppm;
    int grace;
    int slack[2];
    real back;
    longint naks_start;
    longint timeouts_start;
    bit [31:0] eb_err[2];
    bit [31:0] proto_err;
    bit [31:0] nak_sent;
    bit [31:0] word;
    ct_tests::ct_no_slack(slack);
    if (!$value$plusargs("ct_port=%d", port)) port = 0;
    if (!$value$plusargs("swing=%d", swing)) swing = 12000;
    if (!$value$plusargs("swing_ppm=%d", ppm)) ppm = 10000;
    if (!$value$plusargs("aim=%d", aim)) aim = swing / 2;
    if (!$value$plusargs("aim_from=%d", aim_from)) aim_from = CT_AIM_FROM;
    if (!$value$plusargs("aim_span=%d", aim_span)) aim_span = CT_AIM_SPAN;
    grace = 2 * (frame_tests::frame_skip_interval(port) + 4) * (frame_width8(port) ? 2 : 1);
    ct_start(CT_EB_RATE);
    wait_delivered(flits / 8);
    ct_tests::ct_quiet();
    for (int p = 0; p < 2; p++)
      check(ct_fast[p] > 0, $sformatf("nothing was cut through toward %s", port_name(p)));
    ct_tests::ct_read_counters("ct_eb before the clock moves", slack, 1'b0);
    for (int p = 0; p < 2; p++) begin
      read_counter(p, FRAME_CNT_EB_ERR, word);
      read_counter(p, CNT_PROTO_ERR, word);
      read_counter(p, CNT_NAK_SENT, word);
    end
    naks_start = links[port].naks_received;
    timeouts_start = links[port].timeouts;

    // far off for swing cycles, then back where the run started
    ct_tests::ct_rates(CT_EB_RATE, CT_EB_RATE);
    repeat (CT_SETTLE) @(posedge clk);
    ct_latency_off = 1'b1;
    back = ppm_offset[port];
    swing_port = port;
    swing_back = back;
    swing_end = cycles + longint'(swing + aim);
    ppm_offset[port] = real'(ppm);
    swing_on = 1'b1;
    $display("%0t neighbor %s clock at %0d ppm for %0d cycles, the last %0d with flits aimed at restarts",
             $realtime, port_name(port), ppm, swing + aim, aim);
    repeat (swing) @(posedge clk);
    ct_report_nulls("ct_eb under traffic");
    ct_aim_restarts(port, aim, aim_from, aim_span);
    repeat (grace) @(posedge clk);

    wait_delivered(flits);
    drain();
    ct_aim_report(port);
    for (int p = 0; p < 2; p++) read_counter(p, FRAME_CNT_EB_ERR, eb_err[p]);
    read_counter(port, CNT_PROTO_ERR, proto_err);
    read_counter(port, CNT_NAK_SENT, nak_sent);
    $display("port %s: EB_ERR %0d PROTO_ERR %0d NAK_SENT %0d", port_name(port), eb_err[port],
             proto_err, nak_sent);
    ct_report_nulls("ct_eb");
    check(eb_err[port] > 0, $sformatf("no elastic buffer error at port %s", port_name(port)));
    check(eb_err[1-port] == 0, $sformatf(
          "%0d elastic buffer errors at port %s", eb_err[1-port], port_name(1 - port)));
    check(nak_sent <= eb_err[port] && proto_err <= eb_err[port], $sformatf(
          "port %s: NAK_SENT %0d and PROTO_ERR %0d with %0d buffer errors", port_name(port),
          nak_sent, proto_err, eb_err[port]));
    check(links[port].naks_received - naks_start == longint'(nak_sent), $sformatf(
          "neighbor %s received %0d NAKs, NAK_SENT %0d", port_name(port),
          links[port].naks_received - naks_start, nak_sent));
    check(links[port].timeouts == timeouts_start, $sformatf(
          "neighbor %s fell back on its replay timer %0d times", port_name(port),
          links[port].timeouts - timeouts_start));
    check(ct_inner_nulls(1 - port) > 0, $sformatf(
          "no copy on port %s of a flit broken by an elastic buffer error of port %s was nullified",
          port_name(1 - port), port_name(port)));
    for (int p = 0; p < 2; p++) begin
      ct_read_loose(p, "ct_eb", 0, 0, word);
      check(word > 0, $sformatf("%s_CT_GOOD is 0 with the clock moved", port_name(p)));
    end
    ct_tests::ct_check_neighbors("ct_eb");
    ct_tests::ct_check_nullified_in();
  endtask

  // Restarts of the buffer of port aimed at copies, for length cycles with the neighbor clock
  // far off. The buffer then restarts at a steady interval, which irq shows with only the buffer
  // error bit of port enabled. After each restart the neighbor queues one payload flit so that
  // its beat 0 reaches the pins a lead of cycles before the next restart is due, and the far
  // port, with nothing else from that neighbor to send, cuts it through. A restart breaks the
  // copy only in a cycle or two, so the lead is swept over the restarts. The restarts keep in
  // step with the neighbor's words while its flits start only every 4 words, so the neighbor
  // also sends 0 to 3 skip sets after a restart, in turn for each sweep of the lead. The buffer
  // deletes them, which moves the next restart by part of a slot, so the interval is taken from
  // the last one with as many skip sets.
  static task automatic ct_aim_restarts(input int port, input int length, input int from,
                                        input int span);
    longint stop;
    longint key;
    longint skips_at;
    longint skips;
    int seen;
    int interval[4];
    int extra;
    int send;
    int lead;
    real due;
    real queued;
    real at;
    bit found;
    for (int s = 0; s < NUM_STACKS; s++) links[port].rate[s] = 0;
    apb_write(RT_IRQ_STATUS, 32'h0000_3FFF);
    apb_write(RT_IRQ_ENABLE, 32'h1 << (FRAME_IRQ_EB + port));
    ct_aim_irqs.delete();
    ct_aim_on = 1'b1;
    stop = cycles + longint'(length);
    interval = '{0, 0, 0, 0};
    seen = 0;
    send = 0;
    extra = 0;
    skips_at = 0;
    while (cycles < stop) begin
      @(posedge clk);
      if (ct_aim_irqs.size() == seen) continue;
      seen = ct_aim_irqs.size();
      skips = (port == 0) ? u_nbr_a.tx_skips : u_nbr_b.tx_skips;

      // the interval just ended counts for its own skip sets unless the neighbor sent one more
      if (seen >= 2 && skips - skips_at == longint'(extra))
        interval[extra] = cycles_between(ct_aim_irqs[seen-2], ct_aim_irqs[seen-1]);
      extra = (ct_aim_keys.size() / span) % 4;
      if (port == 0) u_nbr_a.add_lead_skips(extra);
      else u_nbr_b.add_lead_skips(extra);
      skips_at = skips;
      apb_write(RT_IRQ_STATUS, 32'h0000_3FFF);
      if (interval[extra] == 0) continue;

      lead = from + ct_aim_keys.size() % span;
      due = ct_aim_irqs[seen-1] + real'(interval[extra] - lead - send) * PERIOD;
      while ($realtime < due) @(posedge clk);
      queued = $realtime;
      links[port].add_payloads(prng_below(rng, NUM_STACKS), 1);
      ct_arrival_wait(port, key, at, found);
      if (!found) continue;
      send = cycles_between(queued, at);
      ct_aim_keys.push_back(key);
      ct_aim_at.push_back(at);
    end
    ct_aim_on = 1'b0;
    apb_write(RT_IRQ_ENABLE, 32'h0);
    apb_write(RT_IRQ_STATUS, 32'h0000_3FFF);
    for (int s = 0; s < NUM_STACKS; s++) links[port].rate[s] = CT_EB_RATE;
  endtask

  // Once the aimed flits have left, how many had their copy nullified, by the lead they met:
  // the cycles from beat 0 at the pins to the irq of the next restart.
  static task automatic ct_aim_report(input int port);
    int hits;
    int met;
    int aims[64];
    int nulls[64];
    string line;
    hits = 0;
    for (int k = 0; k < 64; k++) begin
      aims[k]  = 0;
      nulls[k] = 0;
    end
    foreach (ct_aim_keys[i]) begin
      met = 63;
      foreach (ct_aim_irqs[k])
      if (ct_aim_irqs[k] > ct_aim_at[i]) begin
        met = cycles_between(ct_aim_at[i], ct_aim_irqs[k]);
        break;
      end
      if (met > 63) met = 63;
      aims[met]++;
      if (ct_null_time.exists(ct_aim_keys[i])) begin
        nulls[met]++;
        hits++;
      end
    end
    line = "";
    for (int k = 0; k < 64; k++)
    if (aims[k] > 0) line = {line, $sformatf(" %0d:%0d/%0d", k, nulls[k], aims[k])};
    $display("ct_eb: %0d flits aimed at restarts of port %s, %0d copies nullified, by lead met (nullified/aimed):%s",
             ct_aim_keys.size(), port_name(port), hits, line);
  endtask

  // ------------------------------------------------------------------------------------------
  // receive resets and link downs in mid-flit
  // ------------------------------------------------------------------------------------------
  // Counters of port p as in ct_read_port, for runs in which that check does not hold as it
  // stands. A link down can cut a first transmission on the wire, which FLITS_TX counts but the
  // port never shows whole, so FLITS_TX may exceed the first transmissions by sent_slack. With
  // the hops at different widths no flit is told as cut through by its latency, so CT_GOOD is
  // bounded by the first transmissions alone.
  static task automatic ct_read_loose(input int p, input string when, input int null_slack,
                                      input int sent_slack, output bit [31:0] good);
    bit [31:0] nulled;
    bit [31:0] sent;
    apb_read(CT_GOOD[p], good);
    apb_read(CT_NULL[p], nulled);
    read_counter(p, CT_CNT_FLITS_TX, sent);
    $display(
        "%0t %s: port %s CT_GOOD %0d CT_NULL %0d FLITS_TX %0d, seen %0d first transmissions, %0d under the cut-through goal, %0d nullified",
        $realtime, when, port_name(p), good, nulled, sent, ct_first[p], ct_fast[p], ct_nulls[p]);
    check(longint'(nulled) >= ct_nulls[p] && longint'(nulled) <= ct_nulls[p] + null_slack,
          $sformatf("%s: %s_CT_NULL %0d, port %s sent %0d nullified flits and had %0d faults",
                    when, port_name(p), nulled, port_name(p), ct_nulls[p], null_slack));
    check(longint'(sent) >= ct_first[p] && longint'(sent) <= ct_first[p] + sent_slack,
          $sformatf("%s: FLITS_TX of port %s %0d, %0d first transmissions seen and %0d link downs",
                    when, port_name(p), sent, ct_first[p], sent_slack));
    check(longint'(good) >= ct_fast[p] && longint'(good) <= ct_first[p], $sformatf(
          "%s: %s_CT_GOOD %0d, port %s sent %0d flits under the cut-through goal and %0d first transmissions",
          when, port_name(p), good, port_name(p), ct_fast[p], ct_first[p]));
    ct_nulls[p] = 0;
    ct_nulls_crc[p] = 0;
    ct_nulls_fixed[p] = 0;
    ct_nulls_null[p] = 0;
    ct_first[p] = 0;
    ct_fast[p] = 0;
    ct_slow_skip[p] = 0;
  endtask

  static function automatic longint ct_lost_from(input int p);
    return sb.lost[p][0] + sb.lost[p][1] + sb.lost[p][2] + sb.lost[p][3];
  endfunction

  // One fault of port in mid-flit: a new payload flit reaches the pins, and offset cycles after
  // its beat 0 was complete there the port's receive front end is reset, or its hop taken down.
  static task automatic ct_fault_round(input bit down, input int round, input int port,
                                       input int offset, inout int hits[2]);
    int ups;
    int clears_at;
    longint key;
    longint since;
    real at;
    bit found;
    // Both ports drain first, so that the far port is idle and cuts the flit through. The
    // backlog of a retrain or link down keeps it busy for several hundred cycles.
    ct_tests::ct_rates(0, 0);
    ct_tests::ct_wait_idle($sformatf("round %0d", round));
    ct_tests::ct_rates(CT_FAULT_RATE, CT_FAULT_RATE);
    repeat (CT_SETTLE) @(posedge clk);

    ups = (port == 0) ? u_nbr_a.link_ups : u_nbr_b.link_ups;
    clears_at = links[port].clears;
    if (down) begin
      ct_down_port = port;
      apb_write(RT_IRQ_ENABLE, 32'h1 << (IRQ_LINK_DOWN + port));
      apb_write(RT_RETRAIN_CFG, CT_RETRAIN_LIMIT_ZERO);
    end
    ct_arrival_wait(port, key, at, found);
    check(found, $sformatf("round %0d: no new payload flit reached port %s", round,
                           port_name(port)));
    if (!found) return;
    repeat (offset) @(posedge clk);

    if (down) begin
      // RETRAIN_LIMIT 0 takes the hop down at the retrain request
      ct_down_armed = 1'b1;
      apb_write(RT_CTRL, CT_RETRAIN[port]);
      since = cycles;
      while (ct_down_armed && cycles - since < CT_DOWN_WAIT) @(posedge clk);
      check(!ct_down_armed, $sformatf("round %0d: no link down of hop %s", round,
                                      port_name(port)));
      ct_down_armed = 1'b0;
      out_high_valid[port] = 1'b0;
      apb_write(RT_RETRAIN_CFG, RT_RETRAIN_CFG_DEFAULT);
      apb_write(RT_IRQ_ENABLE, 32'h0);
      apb_write(RT_IRQ_STATUS, 32'h0000_3FFF);
      while (links[port].clears == clears_at && cycles - since < CT_DOWN_WAIT) @(posedge clk);
      check(links[port].clears > clears_at, $sformatf(
            "round %0d: neighbor %s kept its state after the link down", round, port_name(port)));
    end else begin
      // at a point of the clk cycle that moves from round to round, never on a rising edge
      @(posedge clk);
      #((1 + ((cycles + seed) * 7919) % 2220) * 1ps);
      if (port == 0) a_rx_rst_n = 1'b0;
      else b_rx_rst_n = 1'b0;
      repeat (CT_RX_RESET_CYCLES) @(negedge clk);
      if (port == 0) a_rx_rst_n = 1'b1;
      else b_rx_rst_n = 1'b1;
    end
    ct_wait_back(port, ups, $sformatf("round %0d", round));
    if (down) sb.hop_up(port);
    else
      check(la.clears == 1 && lb.clears == 1, $sformatf(
            "round %0d: a hop lost its link-layer state at a receive reset", round));
    if (ct_null_time.exists(key)) hits[port]++;
    $display("%0t round %0d: %s of port %s %0d cycles after beat 0 reached the pins, %s",
             $realtime, round, down ? "link down" : "receive reset", port_name(port), offset,
             ct_outcome(key, at));
  endtask

  // Receive resets of port A and B in turn, or link downs of hop A and then of hop B, each in
  // mid-flit. The fault time is swept over the rounds from beat 0 at the pins to past the
  // copy's last beat. A copy on the far port whose flit lost beats, or that is on the wire when
  // the fault comes, must be nullified, and every port must nullify at least one. A fault can
  // also cut a flit on the wire of its own hop, which then counts in CT_NULL at most once per
  // fault. Flits may be lost only at a link down, and toward the downed hop only from the
  // retimer's queue and replay ring, so each hop's link downs are drained apart.
  static task automatic run_ct_mid_fault(input bit down);
    int rounds;
    int from;
    int span;
    int port;
    int hits[2];
    int faults[2];
    longint since;
    longint lost_at;
    longint lost;
    string name;
    bit [31:0] word;
    bit [31:0] dropped;
    name = down ? "ct_link_down" : "ct_rx_reset";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = CT_FAULT_ROUNDS;
    if (!$value$plusargs("fault_from=%d", from)) from = CT_FAULT_FROM;
    if (!$value$plusargs("fault_span=%d", span)) span = CT_FAULT_SPAN;
    hits = '{0, 0};
    faults = '{0, 0};
    for (int p = 0; p < 2; p++) begin
      read_counter(p, CNT_RETRAINS, word);
      read_counter(p, CNT_DROPPED, word);
    end
    if (down) begin
      apb_write(RT_IRQ_STATUS, 32'h0000_3FFF);
      ct_down_on = 1'b1;
    end
    ct_start(CT_FAULT_RATE);
    repeat (2000) @(posedge clk);

    if (!down) begin
      for (int round = 0; round < rounds; round++) begin
        port = round % 2;
        ct_fault_round(1'b0, round, port, from + (round / 2) % span, hits);
        faults[port]++;
      end
      wait_delivered(flits);
      drain();
    end else begin
      for (int phase = 0; phase < 2; phase++) begin
        ct_down_port = phase;
        lost_at = ct_lost_from(1 - phase);
        for (int round = 0; round < rounds / 2; round++) begin
          ct_fault_round(1'b1, round, phase, from + round % span, hits);
          faults[phase]++;
        end

        // everything that was not allowed to be lost has arrived
        stop_traffic();
        since = cycles;
        while (!(la.idle() && lb.idle() &&
                 sb.outstanding_all() == retrain_tests::lossy_total()) &&
               cycles - since < NL_RETRAIN_WAIT)
          @(posedge clk);
        repeat (400) @(posedge clk);
        sb.final_check("drain");
        read_counter(phase, CNT_DROPPED, dropped);
        lost = ct_lost_from(1 - phase) - lost_at;
        $display("%s: %0d flits toward %s lost at its link downs, DROPPED %0d", name, lost,
                 port_name(phase), dropped);
        check(lost <= longint'(dropped), $sformatf(
              "%0d flits toward %s lost at its link downs with DROPPED %0d", lost,
              port_name(phase), dropped));
        if (phase == 0) ct_tests::ct_rates(CT_FAULT_RATE, CT_FAULT_RATE);
      end
      ct_down_on = 1'b0;
      sb.credit_check = 1'b1;
    end

    for (int p = 0; p < 2; p++) begin
      $display("%s: %0d faults of port %s, %0d with a nullified copy on port %s", name,
               faults[p], port_name(p), hits[p], port_name(1 - p));
      check(hits[p] > 0, $sformatf(
            "no copy on port %s of a flit in mid-arrival at port %s was nullified in %0d faults",
            port_name(1 - p), port_name(p), faults[p]));
      check(ct_fast[p] > 0, $sformatf("nothing was cut through toward %s", port_name(p)));
      read_counter(p, CNT_RETRAINS, word);
      if (!down)
        check(word == 32'(faults[p]), $sformatf(
              "RETRAINS of port %s is %0d after %0d receive resets", port_name(p), word,
              faults[p]));
      read_counter(p, CNT_PROTO_ERR, word);
      check(word == 0, $sformatf("PROTO_ERR %0d at port %s", word, port_name(p)));
      if (!down) begin
        read_counter(p, CNT_DROPPED, word);
        check(word == 0, $sformatf("DROPPED %0d at port %s", word, port_name(p)));
      end
    end
    ct_report_nulls(name);
    if (!down) check(sb.lost_all() == 0, "flits lost at a receive reset");
    for (int p = 0; p < 2; p++) ct_read_loose(p, name, faults[p], down ? faults[p] : 0, word);
    ct_tests::ct_check_nullified_in();
  endtask

  // ------------------------------------------------------------------------------------------
  // hop B degrades from 16 to 8 lanes in mid-traffic
  // ------------------------------------------------------------------------------------------
  // Three receive lanes of hop B lose detect at once, so the retrain finds 15 good lanes and the
  // hop comes back at 8. With the hops at different widths the ports cannot tell a cut-through
  // flit, so after the degrade B_CT_GOOD must just count some. Flits from the 8-lane hop toward
  // A are left to ct_mixed, which checks clean traffic across the two widths.
  static task automatic run_ct_degrade8();
    bit [31:0] good;
    longint left_at;
    longint back_at;
    bit [17:0] dead;
    int slack[2];
    ct_tests::ct_no_slack(slack);
    ct_start(CT_BER_RATE);
    wait_delivered(flits / 4);
    ct_tests::ct_quiet();
    for (int p = 0; p < 2; p++)
      check(ct_fast[p] > 0, $sformatf("nothing was cut through toward %s at 16 lanes",
                                      port_name(p)));
    ct_tests::ct_read_counters("ct_degrade8 at 16 lanes", slack, 1'b0);
    ct_report_latency("ct_degrade8 at 16 lanes");

    // the degrade under traffic
    ct_tests::ct_rates(CT_BER_RATE, CT_BER_RATE);
    wait_delivered(int'(sb.delivered_all()) + flits / 8);
    retrain_tests::retrain_prepare(1);
    retrain_kind = "degrade";
    dead = '0;
    foreach (CT_DEGRADE_LANES[k]) dead[CT_DEGRADE_LANES[k]] = 1'b1;
    u_ch_b_rx.set_dead(dead, 0);
    $display("%0t lanes %0d, %0d and %0d of hop B fail", $realtime, CT_DEGRADE_LANES[0],
             CT_DEGRADE_LANES[1], CT_DEGRADE_LANES[2]);
    retrain_tests::follow_retrain(1, 1'b1, 200000, left_at, back_at);
    retrain_tests::retrain_report(1, 1);
    retrain_tests::expect_lanes(1, 18'h3FFFF & ~dead, 1'b1);
    retrain_tests::watch_stop();
    ct_tests::ct_quiet();
    ct_report_nulls("ct_degrade8 through the degrade");
    ct_latency_restart();
    ct_read_loose(0, "ct_degrade8 through the degrade", 0, 0, good);
    ct_read_loose(1, "ct_degrade8 through the degrade", 1, 0, good);

    // 8 lanes on hop B
    ct_tests::ct_rates(CT_BER_RATE, CT_BER_RATE);
    wait_delivered(int'(sb.delivered_all()) + flits / 2);
    drain();
    check(mon_out[1].width == 8 && mon_in[1].width == 8, $sformatf(
          "hop B runs at %0d lanes out and %0d in after the degrade", mon_out[1].width,
          mon_in[1].width));
    ct_read_loose(0, "ct_degrade8 at 8 lanes", 0, 0, good);
    ct_read_loose(1, "ct_degrade8 at 8 lanes", 0, 0, good);
    check(good > 0, "B_CT_GOOD is 0 with hop B at 8 lanes");
    ct_report_nulls("ct_degrade8");
    ct_report_latency("ct_degrade8 at 8 lanes");
    ct_check_neighbor(0, "ct_degrade8");
    ct_tests::ct_check_nullified_in();
    retrain_tests::credits_back();
  endtask

  // ------------------------------------------------------------------------------------------
  // one stack of neighbor B stalled beside three flowing ones
  // ------------------------------------------------------------------------------------------
  // Neighbor B grants no more credit on stack 1, so flits of stack 1 wait in the retimer toward
  // B. A stack without credit does not hold the port, so flits of the other stacks must still
  // be cut through toward B and delivered while stack 1 waits.
  static task automatic run_ct_stall();
    int slack[2];
    int share;
    longint held;
    longint from_index[4];
    longint upto_index[4];
    longint fast;
    longint total;
    longint key;
    ct_tests::ct_no_slack(slack);
    ct_start(CT_STALL_RATE);
    lb.stall[1] = 1'b1;
    wait_delivered_from(0, flits / 8);
    check(sb.outstanding(0, 1) > 0, "no stack 1 flit waits in the retimer toward B");
    for (int s = 0; s < NUM_STACKS; s++) from_index[s] = la.tag_index[s];
    held = sb.delivered[0][1];

    wait_delivered_from(0, flits / 2);
    for (int s = 0; s < NUM_STACKS; s++) upto_index[s] = la.tag_index[s];
    check(sb.outstanding(0, 1) > 0, "stack 1 no longer waits in the retimer toward B");
    check(sb.delivered[0][1] == held, $sformatf(
          "stack 1 delivered %0d flits to B without credit", sb.delivered[0][1] - held));
    check(held <= longint'(lb.buffer_size[1]), $sformatf(
          "stack 1 delivered %0d with %0d credits", held, lb.buffer_size[1]));
    share = flits / (8 * NUM_STACKS);
    fast = 0;
    total = 0;
    for (int s = 0; s < NUM_STACKS; s++) begin
      if (s == 1) continue;
      check(sb.delivered[0][s] > longint'(share), $sformatf(
            "stack %0d held up behind the stalled stack (%0d delivered)", s, sb.delivered[0][s]));
      for (longint i = from_index[s]; i < upto_index[s]; i++) begin
        key = ct_tag(0, s, i);
        if (!ct_first_time.exists(key)) continue;
        total++;
        if (ct_first_fast[key]) fast++;
      end
    end
    $display("ct_stall: stack 1 held at %0d delivered, %0d of %0d flits of the other stacks cut through toward B meanwhile",
             held, fast, total);
    check(fast > 0, "no flit of a flowing stack was cut through toward B while stack 1 waited");

    lb.stall[1] = 1'b0;
    wait_delivered(flits);
    drain();
    ct_report_nulls("ct_stall");
    ct_tests::ct_read_counters("ct_stall", slack, 1'b0);
    ct_tests::ct_check_neighbors("ct_stall");
    ct_tests::ct_check_nullified_in();
  endtask

  // ------------------------------------------------------------------------------------------
  // payload share of the transmit slots under saturating traffic
  // ------------------------------------------------------------------------------------------
  // The flow test with CT_CTRL = 3. Both hops are clean, so nothing may be nullified and the
  // payload share must meet the same target as in store-and-forward mode.
  static task automatic run_ct_throughput();
    int slack[2];
    ct_tests::ct_no_slack(slack);
    ct_tests::ct_write(2'b11);
    forwarding_tests::run_flow();
    for (int p = 0; p < 2; p++) begin
      $display("ct_throughput: %0d of %0d first transmissions to %s under the cut-through goal",
               ct_fast[p], ct_first[p], port_name(p));
      check(ct_nulls_total[p] == 0, $sformatf(
            "port %s nullified %0d flits on clean hops", port_name(p), ct_nulls_total[p]));
      check_quiet_counters(p);
    end
    ct_tests::ct_read_counters("ct_throughput", slack, 1'b0);
    ct_tests::ct_check_neighbors("ct_throughput");
    ct_tests::ct_check_nullified_in();
  endtask

  // ------------------------------------------------------------------------------------------
  // random bit errors and bursts on hop A
  // ------------------------------------------------------------------------------------------
  // The errors test with CT_CTRL = 3. Saturating traffic would leave little to cut through,
  // so it alternates with light traffic in CT_BER_PHASES phases. Hop B is clean, so neighbor B
  // must see nothing wrong, and flits must be cut through both ways.
  static task automatic run_ct_ber();
    int slack[2];
    int phase;
    ct_tests::ct_no_slack(slack);
    ct_tests::ct_write(2'b11);
    watch_corrections();
    la.min_gap = 0;
    lb.min_gap = 0;
    phase = 0;
    while (sb.delivered_all() < longint'(flits)) begin
      if (phase % 2 == 0) set_saturate(1'b1);
      else begin
        set_saturate(1'b0);
        ct_tests::ct_rates(CT_BER_RATE, CT_BER_RATE);
      end
      wait_delivered(int'(sb.delivered_all()) + flits / CT_BER_PHASES);
      phase++;
    end
    drain();
    check_corrections();
    check(u_ch_a_rx.bit_errors + u_ch_a_tx.bit_errors > 0, "no bit error was injected");
    $display("ct_ber: %0d and %0d bit errors on hop A in and out, %0d phases", u_ch_a_rx.bit_errors,
             u_ch_a_tx.bit_errors, phase);
    for (int p = 0; p < 2; p++) begin
      $display("ct_ber: %0d of %0d first transmissions to %s under the cut-through goal",
               ct_fast[p], ct_first[p], port_name(p));
      check(ct_fast[p] > 0, $sformatf("nothing was cut through toward %s", port_name(p)));
    end
    ct_report_nulls("ct_ber");
    ct_tests::ct_read_counters("ct_ber", slack, 1'b0);
    ct_check_neighbor(1, "ct_ber");
    ct_tests::ct_check_nullified_in();
  endtask

  // ------------------------------------------------------------------------------------------
  // hops at different widths from link-up
  // ------------------------------------------------------------------------------------------
  // Light traffic and then saturating traffic on clean hops, hop B at 8 lanes and hop A at 16.
  // As in ct_flow nothing may be nullified, and flits must be cut through both ways.
  static task automatic run_ct_mixed();
    bit [31:0] good;
    check(mon_out[0].width != mon_out[1].width, "ct_mixed needs the hops at different widths");
    ct_tests::ct_write(2'b11);
    la.min_gap = 9;
    lb.min_gap = 9;
    ct_tests::ct_rates(25, 25);
    wait_delivered(flits / 2);
    ct_tests::ct_quiet();
    ct_report_nulls("ct_mixed at low load");
    ct_report_latency("ct_mixed at low load");
    for (int p = 0; p < 2; p++) begin
      ct_read_loose(p, "ct_mixed at low load", 0, 0, good);
      check(good > 0, $sformatf("%s_CT_GOOD is 0 at low load", port_name(p)));
    end

    la.min_gap = 0;
    lb.min_gap = 0;
    set_saturate(1'b1);
    wait_delivered(int'(sb.delivered_all()) + flits / 2);
    drain();
    ct_report_nulls("ct_mixed");
    for (int p = 0; p < 2; p++) begin
      check(ct_nulls_total[p] == 0, $sformatf(
            "port %s nullified %0d flits on clean hops", port_name(p), ct_nulls_total[p]));
      ct_read_loose(p, "ct_mixed under load", 0, 0, good);
      check_quiet_counters(p);
    end
    ct_tests::ct_check_neighbors("ct_mixed");
    ct_tests::ct_check_nullified_in();
  endtask

  // ------------------------------------------------------------------------------------------
  // clean flits at every slot phase with the hops at different widths
  // ------------------------------------------------------------------------------------------
  // The light traffic of ct_flow with CT_CTRL = 3 from link-up, hop A or B at 8 lanes and the
  // other at 16. The cut-through goal is given for hops of one width only, so here every clean
  // flit must meet the limit of 24 cycles at each slot phase and one meeting a skip set 28.
  // Both x_CT_GOOD must count some flits, because a flit is still cut through across the
  // widths.
  static task automatic run_ct_phase();
    bit [31:0] good;
    check(mon_out[0].width != mon_out[1].width, "ct_phase needs the hops at different widths");
    null_tests::nl_check_offer("link-up");
    repeat (1000) @(posedge clk);
    gap_skips_on(1'b1);
    la.min_gap = 9;
    lb.min_gap = 9;
    phase_mode = 1;
    ct_tests::ct_write(2'b11);
    clean_limit = LATENCY_CLEAN;
    land_over = 0;
    check_latency = 1'b1;
    land_check_latency = 1'b1;
    ct_tests::ct_rates(25, 25);
    wait_delivered(flits);
    ct_tests::ct_quiet();
    check_latency = 1'b0;
    land_check_latency = 1'b0;
    report_land_latency();
    ct_report_latency("ct_phase");
    check(lat_over == 0 && land_over == 0, {"cut-through across the widths, ",
                                            latency_listed(land_over)});
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < LAND_PHASES; k++)
        check(land_count[p][k] >= LAND_PHASE_MIN, $sformatf(
              "%0d clean flits measured at slot phase %0d of port %s", land_count[p][k], k,
              port_name(p)));
      check(land_skip_count[p] > 0, $sformatf("no flit to port %s met a skip set", port_name(p)));
      check(ct_nulls_total[p] == 0, $sformatf(
            "port %s nullified %0d flits on clean hops", port_name(p), ct_nulls_total[p]));
      ct_read_loose(p, "ct_phase", 0, 0, good);
      check(good > 0, $sformatf("%s_CT_GOOD is 0 at low load", port_name(p)));
      check_quiet_counters(p);
    end
    ct_tests::ct_check_neighbors("ct_phase");
    ct_tests::ct_check_nullified_in();
  endtask

  static task automatic run_ct_fault_group(input string name, output bit found);
    found = 1'b1;
    case (name)
      "ct_eb": run_ct_eb();
      "ct_rx_reset": run_ct_mid_fault(1'b0);
      "ct_link_down": run_ct_mid_fault(1'b1);
      "ct_degrade8": run_ct_degrade8();
      "ct_mixed": run_ct_mixed();
      "ct_phase": run_ct_phase();
      "ct_stall": run_ct_stall();
      "ct_throughput": run_ct_throughput();
      "ct_ber": run_ct_ber();
      default: found = 1'b0;
    endcase
  endtask
endclass
