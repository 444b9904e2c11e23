// Self-checking testbench for mrt_lrx against a cycle reference of the receive rules.
module tb_lrx;

  parameter int NUM_STACKS = 4;

  localparam int FLIT_W = 2048;
  localparam int BEAT_W = 512;
  localparam int BEATS = 4;
  localparam int VECTORS = 64;
  localparam int CRC_BYTES = 244;
  localparam int CRC_BYTE = 244;
  localparam int MAX_REPORTS = 20;
  localparam int MAX_STACKS = 4;
  localparam int CREDIT_CAP = 8;
  localparam int WINDOW = 100;
  localparam logic [31:0] SKIP_WORD = 32'h8E3B_55C1;
  localparam logic [1:0] TYPE_NOP = 2'd0;
  localparam logic [1:0] TYPE_PAYLOAD = 2'd1;

  // malformation kinds
  localparam int MAL_DROP_BEAT = 0;
  localparam int MAL_SKIP_INSIDE = 1;
  localparam int MAL_DROP_CLOSE = 2;
  localparam int MAL_LONE_CLOSE = 3;
  localparam int MAL_SWAP = 4;
  localparam int MAL_KINDS = 5;

  // shapes that give too-early closing beats: a flit that lost beats 0 and 1,
  // a run of lone closing beats after the flit, flit beats of any index
  // before it
  localparam int EARLY_HEAD_LOST = 0;
  localparam int EARLY_CLOSE_RUN = 1;
  localparam int EARLY_GARBAGE = 2;
  localparam int EARLY_KINDS = 3;
  localparam int EARLY_RUN_MAX = 8;
  localparam logic [2:0] TAG_EARLY_CLOSE = 3'b111;
  localparam int GATE_FULL = 3;

  // event bits, in the order of ev_names
  localparam int EV_GOOD = 0;
  localparam int EV_PROGRESS = 1;
  localparam int EV_CRC = 2;
  localparam int EV_UNCORR = 3;
  localparam int EV_GAP = 4;
  localparam int EV_NO_CREDIT = 5;
  localparam int EV_TYPE = 6;
  localparam int EV_STACK = 7;
  localparam int EV_CREDIT = 8;
  localparam int EV_NOP_SEQ = 9;
  localparam int EV_DUP = 10;
  localparam int EV_FRAMING = 11;
  localparam int EV_NULL = 12;
  localparam int EVENTS = 13;
  localparam int EV_ERROR_MASK = 11'b111_1111_1100;

  string ev_names[EVENTS] = '{
      "good",
      "progress",
      "crc",
      "uncorrectable",
      "gap",
      "no_credit",
      "type",
      "stack",
      "credit",
      "nop_seq",
      "duplicate",
      "framing",
      "nullified"
  };

  // run options
  string test = "random";
  int unsigned seed = 1;
  int flits = 2000;
  int gap_pct = 20;
  int skip_pct = 10;
  int crc_pct = 0;
  int unclean_pct = 0;
  int fix_pct = 0;
  int miscorrect_pct = 0;
  int hdr_fix_pct = 30;
  int malformed_pct = 0;
  int early_pct = 0;
  int lose_pct = 0;
  int dup_pct = 0;
  int nop_pct = 20;
  int type_pct = 0;
  int stack_pct = 0;
  int credit_err_pct = 0;
  int nop_seq_pct = 0;
  int null_pct = 0;
  int credit_rate = 300;  // per mille per cycle and stack
  int outage_rate = 0;  // per ten thousand per cycle
  int clear_pct = 0;
  int timeout_cfg = 40;
  int busy_pct = 50;
  int progress_rate = 20;  // per mille per cycle
  int vectors = 0;
  string vector_dir = "dv/tests/cases";

  // dut
  logic clk;
  /* verilator lint_off SYNCASYNCNET */  // the bound checker samples rst_n in disable iff
  logic rst_n = 1'b1;
  /* verilator lint_on SYNCASYNCNET */
  logic lrx_enable = 1'b0;
  logic lrx_clear = 1'b0;
  logic rxeb_rd_valid = 1'b0;
  logic [2:0] rxeb_rd_tag = '0;
  logic [BEAT_W-1:0] rxeb_rd_data = '0;
  logic fdec_verdict_valid = 1'b0;
  logic fdec_clean = 1'b0;
  logic fdec_fixable = 1'b0;
  logic fdec_fix_valid = 1'b0;
  logic [31:0] fdec_fix_bytes = '0;
  logic [31:0] fdec_fix_values = '0;
  logic [2:0] fdec_fix_count = '0;
  logic [NUM_STACKS-1:0] sfb_credit_ok = '0;
  logic sfb_commit_done = 1'b0;
  logic txs_nak_sent = 1'b0;
  logic [15:0] cfg_replay_timeout = 16'd40;
  logic rply_outstanding = 1'b0;
  logic rply_progress = 1'b0;

  logic lrx_commit_valid;
  logic lrx_commit_keep;
  logic [1:0] lrx_commit_stack;
  logic lrx_commit_fix;
  logic [31:0] lrx_commit_fix_bytes;
  logic [31:0] lrx_commit_fix_values;
  logic [31:0] lrx_commit_fix_hdr;
  logic [2:0] lrx_corrected_count;
  logic lrx_fix_lane_valid;
  logic [3:0] lrx_fix_lane;
  logic [7:0] lrx_ack_seq;
  logic lrx_nak_req;
  logic lrx_nak_state;
  logic lrx_cr_valid;
  logic [1:0] lrx_cr_stack;
  logic [7:0] lrx_cr_count;
  logic lrx_rxack_valid;
  logic [7:0] lrx_rxack_seq;
  logic lrx_rxack_nak;
  logic lrx_timeout;
  logic lrx_good_flit;
  logic lrx_progress;
  logic lrx_commit_progress;
  logic lrx_nak_sent;
  logic lrx_err_crc;
  logic lrx_err_uncorrectable;
  logic lrx_err_gap;
  logic lrx_err_no_credit;
  logic lrx_err_type;
  logic lrx_err_stack;
  logic lrx_err_credit;
  logic lrx_err_nop_seq;
  logic lrx_err_framing;
  logic lrx_duplicate;
  logic lrx_nullified;
  logic [31:0] lrx_err_hdr;

  mrt_lrx #(
      .NUM_STACKS(NUM_STACKS)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lrx_enable           (lrx_enable),
      .lrx_clear            (lrx_clear),
      .rxeb_rd_valid        (rxeb_rd_valid),
      .rxeb_rd_tag          (rxeb_rd_tag),
      .rxeb_rd_data         (rxeb_rd_data),
      .fdec_verdict_valid   (fdec_verdict_valid),
      .fdec_clean           (fdec_clean),
      .fdec_fixable         (fdec_fixable),
      .fdec_fix_valid       (fdec_fix_valid),
      .fdec_fix_bytes       (fdec_fix_bytes),
      .fdec_fix_values      (fdec_fix_values),
      .fdec_fix_count       (fdec_fix_count),
      .lrx_commit_valid     (lrx_commit_valid),
      .lrx_commit_keep      (lrx_commit_keep),
      .lrx_commit_stack     (lrx_commit_stack),
      .lrx_commit_fix       (lrx_commit_fix),
      .lrx_commit_fix_bytes (lrx_commit_fix_bytes),
      .lrx_commit_fix_values(lrx_commit_fix_values),
      .lrx_commit_fix_hdr   (lrx_commit_fix_hdr),
      .sfb_credit_ok        (sfb_credit_ok),
      .sfb_commit_done      (sfb_commit_done),
      .lrx_ack_seq          (lrx_ack_seq),
      .lrx_nak_req          (lrx_nak_req),
      .lrx_nak_state        (lrx_nak_state),
      .txs_nak_sent         (txs_nak_sent),
      .lrx_cr_valid         (lrx_cr_valid),
      .lrx_cr_stack         (lrx_cr_stack),
      .lrx_cr_count         (lrx_cr_count),
      .lrx_rxack_valid      (lrx_rxack_valid),
      .lrx_rxack_seq        (lrx_rxack_seq),
      .lrx_rxack_nak        (lrx_rxack_nak),
      .cfg_replay_timeout   (cfg_replay_timeout),
      .rply_outstanding     (rply_outstanding),
      .rply_progress        (rply_progress),
      .lrx_timeout          (lrx_timeout),
      .lrx_good_flit        (lrx_good_flit),
      .lrx_progress         (lrx_progress),
      .lrx_commit_progress  (lrx_commit_progress),
      .lrx_nak_sent         (lrx_nak_sent),
      .lrx_err_crc          (lrx_err_crc),
      .lrx_err_uncorrectable(lrx_err_uncorrectable),
      .lrx_err_gap          (lrx_err_gap),
      .lrx_err_no_credit    (lrx_err_no_credit),
      .lrx_err_type         (lrx_err_type),
      .lrx_err_stack        (lrx_err_stack),
      .lrx_err_credit       (lrx_err_credit),
      .lrx_err_nop_seq      (lrx_err_nop_seq),
      .lrx_err_framing      (lrx_err_framing),
      .lrx_duplicate        (lrx_duplicate),
      .lrx_nullified        (lrx_nullified),
      .lrx_err_hdr          (lrx_err_hdr),
      .lrx_corrected_count  (lrx_corrected_count),
      .lrx_fix_lane_valid   (lrx_fix_lane_valid),
      .lrx_fix_lane         (lrx_fix_lane)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int errors = 0;
  int cycle = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("FAIL %s at cycle %0d", what, cycle);
  endtask

  // random numbers, xorshift so runs repeat on every simulator
  int unsigned rng_state;

  function automatic int unsigned next_rand();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int below(input int unsigned limit);
    return int'(next_rand() % limit);
  endfunction

  function automatic bit chance(input int pct);
    return below(100) < pct;
  endfunction

  function automatic bit permille(input int rate);
    return below(1000) < rate;
  endfunction

  // CRC-32 as zlib computes it, one bit at a time
  function automatic logic [31:0] ref_crc(input logic [FLIT_W-1:0] flit);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int byte_index = 0; byte_index < CRC_BYTES; byte_index++) begin
      crc ^= {24'd0, flit[8*byte_index+:8]};
      for (int step = 0; step < 8; step++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  function automatic logic [FLIT_W-1:0] seal(input logic [FLIT_W-1:0] flit);
    logic [FLIT_W-1:0] sealed = flit;
    sealed[8*CRC_BYTE+:32] = ref_crc(flit);
    return sealed;
  endfunction

  // the CRC field complemented, as a cut-through sender marks a flit it drops
  function automatic logic [FLIT_W-1:0] nullify(input logic [FLIT_W-1:0] flit);
    logic [FLIT_W-1:0] marked = flit;
    marked[8*CRC_BYTE+:32] = ~ref_crc(flit);
    return marked;
  endfunction

  function automatic logic [31:0] make_hdr(
      input logic [1:0] kind, input logic [1:0] stack, input logic [7:0] seq, input logic [7:0] ack,
      input logic nak, input logic [1:0] cr_stack, input logic [7:0] cr_count);
    return {1'b0, cr_count, cr_stack, nak, ack, seq, stack, kind};
  endfunction

  // ---------------------------------------------------------------------
  // sender: builds flits, follows NAKs like a go-back-N neighbor
  // ---------------------------------------------------------------------
  // fix_kind of a closing beat: what the RS stub reports for its flit
  localparam int FIX_NONE = 0;
  localparam int FIX_UNCORRECTABLE = 1;
  localparam int FIX_TRUE = 2;
  localparam int FIX_WRONG = 3;

  typedef struct {
    logic [2:0] tag;
    logic [BEAT_W-1:0] data;
    bit unclean;
    int fix_kind;
    int fix_count;
    logic [31:0] fix_bytes;
    logic [31:0] fix_values;
  } beat_t;

  beat_t beat_queue[$];
  int flits_made = 0;
  logic [7:0] snd_next = 0;
  logic [7:0] snd_replay = 0;
  logic [1:0] snd_stack_of[256] = '{default: 2'd0};
  logic [7:0] snd_credit[MAX_STACKS];
  int rewind_at = -1;
  logic [7:0] rewind_ack;
  int stalled_flits = 0;
  logic [7:0] last_ack_seen = 8'hFF;

  // directed items: a header and what to do to the flit
  typedef struct {
    bit wait_only;
    int wait_cycles;
    string pattern;
    logic [31:0] hdr;
    logic [31:0] rx_hdr;
    bit symbol;
    bit lose;
    bit bad_crc;
    bit unclean;
    bit nullified;
    int fix;
  } item_t;

  item_t script[$];
  bit scripted = 0;
  int wait_until = 0;

  function automatic logic [FLIT_W-1:0] body(input logic [31:0] hdr);
    logic [FLIT_W-1:0] flit;
    for (int word = 0; word < FLIT_W / 32; word++) flit[32*word+:32] = next_rand();
    if (hdr[1:0] == TYPE_NOP) flit[8*CRC_BYTE-1:0] = '0;
    flit[31:0] = hdr;
    return seal(flit);
  endfunction

  // Skip beats take any index but 3, because a skip tag with index 3 is the
  // too-early closing beat that mrt_port sends on.
  function automatic void push_skip();
    beat_t beat;
    beat.tag = {1'b1, 2'(below(3))};
    beat.data = {(BEAT_W / 32) {SKIP_WORD}};
    beat.unclean = 0;
    beat.fix_kind = FIX_NONE;
    beat_queue.push_back(beat);
  endfunction

  // Symbol errors for a corrected flit: up to two per codeword, each in the
  // header, payload, CRC or parity bytes. The stub reports them as found, or
  // with one value changed on a byte the CRC covers (a miscorrection).
  int region_first[4] = '{0, 4, 244, 248};
  int region_last[4] = '{3, 243, 247, 255};
  int fixes_made = 0;
  int miscorrections_made = 0;
  int hdr_fixes_made = 0;

  function automatic int pick_position(input int cw, input bit header);
    int region = header ? 0 : below(4);
    int span = (region_last[region] - region_first[region] + 1) / 2;
    return region_first[region] + 2 * below(span) + cw;
  endfunction

  function automatic void add_errors(inout logic [FLIT_W-1:0] flit, output beat_t close,
                                     input bit wrong);
    int count = 0;
    bit covered = 0;
    int covered_slot = 0;
    close.fix_bytes  = '0;
    close.fix_values = '0;
    for (int cw = 0; cw < 2; cw++) begin
      int errors = below(3);
      int first = -1;
      if (cw == 1 && count == 0 && errors == 0) errors = 1;
      for (int error = 0; error < errors; error++) begin
        int position;
        logic [7:0] value = 8'(1 + below(255));
        do position = pick_position(cw, count == 0 && chance(hdr_fix_pct)); while (position == first);
        first = position;
        if (position < 4) hdr_fixes_made++;
        flit[8*position+:8] ^= value;
        close.fix_bytes[8*count+:8] = 8'(position);
        close.fix_values[8*count+:8] = value;
        if (position < CRC_BYTE + 4 && !covered) begin
          covered = 1;
          covered_slot = count;
        end
        count++;
      end
    end
    close.fix_count = count;
    close.fix_kind  = FIX_TRUE;
    fixes_made++;
    if (wrong) begin
      if (!covered) begin
        // move the first symbol onto a byte the CRC covers
        logic [7:0] position = 8'(pick_position(int'(close.fix_bytes[0]) % 2, 0) % (CRC_BYTE + 4));
        for (int slot = 1; slot < count; slot++)
          if (close.fix_bytes[8*slot+:8] == position) position = position ^ 8'd2;
        close.fix_bytes[7:0] = position;
        covered_slot = 0;
      end else begin
        close.fix_values[8*covered_slot+:8] ^= 8'(1 + below(255));
        if (close.fix_values[8*covered_slot+:8] == 0) close.fix_values[8*covered_slot+:8] = 8'h5A;
      end
      close.fix_kind = FIX_WRONG;
      miscorrections_made++;
    end
  endfunction

  function automatic beat_t raw_beat(input logic [2:0] tag);
    beat_t beat;
    beat.tag = tag;
    for (int word = 0; word < BEAT_W / 32; word++) beat.data[32*word+:32] = next_rand();
    beat.unclean = 0;
    beat.fix_kind = FIX_NONE;
    return beat;
  endfunction

  function automatic void push_flit(input logic [FLIT_W-1:0] flit, input bit unclean,
                                    input int malformed, input int fix = FIX_NONE,
                                    input int early = -1, input int run = 0);
    beat_t beats[$];
    beat_t close;
    logic [FLIT_W-1:0] sent = flit;
    close.fix_kind = FIX_NONE;
    close.fix_count = 0;
    close.fix_bytes = '0;
    close.fix_values = '0;
    if (fix != FIX_NONE) add_errors(sent, close, fix == FIX_WRONG);
    for (int index = 0; index < BEATS; index++) begin
      beat_t beat;
      beat.tag = {1'b0, 2'(index)};
      beat.data = sent[BEAT_W*index+:BEAT_W];
      beat.unclean = (index == BEATS - 1) ? unclean : 1'b0;
      beat.fix_kind = FIX_NONE;
      if (index == BEATS - 1 && fix != FIX_NONE) begin
        beat.fix_kind = close.fix_kind;
        beat.fix_count = close.fix_count;
        beat.fix_bytes = close.fix_bytes;
        beat.fix_values = close.fix_values;
      end
      beats.push_back(beat);
    end
    case (malformed)
      MAL_DROP_BEAT: beats.delete(below(3));
      MAL_SKIP_INSIDE: begin
        beat_t skip;
        skip.tag = {1'b1, 2'(below(3))};
        skip.data = {(BEAT_W / 32) {SKIP_WORD}};
        skip.unclean = 0;
        skip.fix_kind = FIX_NONE;
        beats.insert(1 + below(3), skip);
      end
      MAL_DROP_CLOSE: beats.delete(3);
      MAL_LONE_CLOSE: beats.push_front(beats[3]);
      MAL_SWAP: begin
        beat_t held = beats[1];
        beats[1] = beats[2];
        beats[2] = held;
      end
      default: ;
    endcase
    case (early)
      EARLY_HEAD_LOST: begin
        void'(beats.pop_front());
        void'(beats.pop_front());
      end
      EARLY_CLOSE_RUN: for (int count = 0; count < run; count++) beats.push_back(raw_beat(3'd3));
      EARLY_GARBAGE: for (int count = 0; count < run; count++) beats.push_front(raw_beat(3'(below(4))));
      default: ;
    endcase
    foreach (beats[index]) beat_queue.push_back(beats[index]);
  endfunction

  // The header arrives as rx_hdr, and the RS stub reports every header byte
  // that differs as one corrected symbol, and with symbol set one more in
  // payload byte PAYLOAD_SYMBOL.
  localparam int PAYLOAD_SYMBOL = 100;

  function automatic void push_corrupted(input logic [FLIT_W-1:0] flit, input logic [31:0] rx_hdr,
                                         input bit symbol);
    logic [FLIT_W-1:0] sent = flit;
    int count = 0;
    logic [31:0] fix_bytes = '0;
    logic [31:0] fix_values = '0;
    for (int position = 0; position < 4; position++) begin
      logic [7:0] value = flit[8*position+:8] ^ rx_hdr[8*position+:8];
      if (value != 0) begin
        fix_bytes[8*count+:8] = 8'(position);
        fix_values[8*count+:8] = value;
        count++;
      end
    end
    sent[31:0] = rx_hdr;
    if (count != 0) hdr_fixes_made++;
    if (symbol) begin
      logic [7:0] value = 8'(1 + below(255));
      sent[8*PAYLOAD_SYMBOL+:8] ^= value;
      fix_bytes[8*count+:8] = 8'(PAYLOAD_SYMBOL);
      fix_values[8*count+:8] = value;
      count++;
    end
    push_flit(sent, 0, -1);
    if (count != 0) begin
      beat_queue[$].fix_kind = FIX_TRUE;
      beat_queue[$].fix_count = count;
      beat_queue[$].fix_bytes = fix_bytes;
      beat_queue[$].fix_values = fix_values;
      fixes_made++;
    end
  endfunction

  // beats of a pattern string: 0 to 3 a flit beat of that index, s a skip beat
  function automatic void push_pattern(input string pattern);
    for (int index = 0; index < pattern.len(); index++) begin
      if (pattern[index] == "s") push_skip();
      else beat_queue.push_back(raw_beat(3'(pattern[index] - "0")));
    end
  endfunction

  function automatic logic [31:0] random_fields(input logic [31:0] hdr);
    logic [31:0] out = hdr;
    int cr_stack = below(NUM_STACKS);
    logic [7:0] count;
    if (chance(credit_err_pct)) begin
      if (NUM_STACKS < MAX_STACKS && chance(50)) begin
        cr_stack = NUM_STACKS + below(MAX_STACKS - NUM_STACKS);
        count = 8'(next_rand());
      end else begin
        count = snd_credit[cr_stack] - 8'(1 + below(100));
      end
    end else begin
      snd_credit[cr_stack] += 8'(below(4));
      count = snd_credit[cr_stack];
    end
    out[12+:8] = 8'(next_rand());
    out[20] = chance(20);
    out[21+:2] = 2'(cr_stack);
    out[23+:8] = count;
    return out;
  endfunction

  // A nullified flit takes no sequence number from the sender, so its
  // sequence field may be anything: the next one, E, or a stale one.
  int null_made = 0;

  task automatic make_null_flit();
    logic [31:0] hdr;
    logic [1:0] kind = chance(50) ? TYPE_PAYLOAD : TYPE_NOP;
    logic [7:0] seq = chance(50) ? snd_next : 8'(next_rand());
    if (chance(type_pct)) kind = 2'd2 + 2'(below(2));
    hdr = random_fields(make_hdr(kind, 2'(below(MAX_STACKS)), seq, 0, 0, 0, 0));
    flits_made++;
    null_made++;
    if (chance(skip_pct)) push_skip();
    begin
      logic [FLIT_W-1:0] flit = nullify(body(hdr));
      int fix = FIX_NONE;
      int malformed = chance(malformed_pct) ? below(MAL_KINDS) : -1;
      bit unclean = chance(unclean_pct);
      if (!unclean && chance(fix_pct)) fix = chance(miscorrect_pct) ? FIX_WRONG : FIX_TRUE;
      if (fix == FIX_NONE && chance(crc_pct)) flit[below(8*(CRC_BYTE+4))] ^= 1'b1;
      push_flit(flit, unclean, malformed, fix);
    end
  endtask

  // next flit of the random sender
  task automatic make_flit();
    logic [31:0] hdr;
    logic [1:0] stack;
    logic [7:0] seq;
    bit replaying = (snd_replay != snd_next);
    int outstanding = int'(8'(snd_next - (lrx_ack_seq + 8'd1)));
    int malformed = -1;

    if (null_pct > 0 && chance(null_pct)) begin
      make_null_flit();
      return;
    end

    // go back on a NAK after the round trip, or after a long silence
    if (rewind_at >= 0 && cycle >= rewind_at) begin
      if (int'(8'(snd_next - (rewind_ack + 8'd1))) <= WINDOW) snd_replay = rewind_ack + 8'd1;
      rewind_at = -1;
    end
    if (lrx_ack_seq != last_ack_seen) begin
      last_ack_seen = lrx_ack_seq;
      stalled_flits = 0;
    end else if (outstanding > 0) begin
      stalled_flits++;
      if (stalled_flits > 40) begin
        snd_replay = lrx_ack_seq + 8'd1;
        stalled_flits = 0;
      end
    end
    if (chance(dup_pct) && outstanding < WINDOW - 10) begin
      snd_replay = snd_next - 8'(1 + below(outstanding + 8));
    end
    replaying = (snd_replay != snd_next);

    if (replaying) begin
      seq   = snd_replay;
      stack = snd_stack_of[seq];
      snd_replay += 8'd1;
      hdr = make_hdr(TYPE_PAYLOAD, stack, seq, 0, 0, 0, 0);
    end else if (chance(nop_pct) || outstanding >= WINDOW) begin
      seq = snd_next;
      if (chance(nop_seq_pct)) seq = lrx_ack_seq - 8'(below(50));
      hdr = make_hdr(TYPE_NOP, 0, seq, 0, 0, 0, 0);
      if (chance(stack_pct)) hdr[3:2] = 2'(below(MAX_STACKS));
    end else begin
      seq   = snd_next;
      stack = 2'(below(NUM_STACKS));
      if (NUM_STACKS < MAX_STACKS && chance(stack_pct))
        stack = 2'(NUM_STACKS + below(MAX_STACKS - NUM_STACKS));
      snd_stack_of[seq] = stack;
      snd_next += 8'd1;
      snd_replay = snd_next;
      hdr = make_hdr(TYPE_PAYLOAD, stack, seq, 0, 0, 0, 0);
    end
    if (chance(type_pct)) hdr[1:0] = 2'd2 + 2'(below(2));
    hdr = random_fields(hdr);
    flits_made++;

    if (chance(lose_pct)) return;
    if (chance(skip_pct)) push_skip();
    if (chance(malformed_pct)) malformed = below(MAL_KINDS);
    begin
      logic [FLIT_W-1:0] flit = body(hdr);
      int fix = FIX_NONE;
      int early = -1;
      int run = 0;
      bit unclean = chance(unclean_pct);
      if (!unclean && chance(fix_pct)) fix = chance(miscorrect_pct) ? FIX_WRONG : FIX_TRUE;
      if (fix == FIX_NONE && chance(crc_pct)) flit[below(8*(CRC_BYTE+4))] ^= 1'b1;
      if (early_pct > 0 && chance(early_pct)) begin
        early = below(EARLY_KINDS);
        run   = 1 + below(EARLY_RUN_MAX);
      end
      push_flit(flit, unclean, malformed, fix, early, run);
    end
  endtask

  task automatic make_scripted();
    item_t item;
    if (script.size() == 0 || cycle < wait_until) return;
    item = script.pop_front();
    if (item.wait_only) begin
      wait_until = cycle + item.wait_cycles;
      return;
    end
    if (item.pattern != "") begin
      push_pattern(item.pattern);
      return;
    end
    flits_made++;
    if (item.lose) return;
    begin
      logic [FLIT_W-1:0] flit = body(item.hdr);
      if (item.nullified) flit = nullify(flit);
      if (item.bad_crc) flit[8*CRC_BYTE+3] ^= 1'b1;
      if (item.rx_hdr != item.hdr || item.symbol) push_corrupted(flit, item.rx_hdr, item.symbol);
      else push_flit(flit, item.unclean, -1, item.fix);
    end
  endtask

  // ---------------------------------------------------------------------
  // reference of the receive rules
  // ---------------------------------------------------------------------
  typedef struct {
    int due;
    int verdict_at;
    bit formed;
    bit cut;
    bit crc_good;
    bit crc_null;
    bit clean;
    bit wait_fix;
    bit rs_ok;
    int fix_count;
    logic [31:0] fix_bytes;
    logic [31:0] fix_values;
    logic [31:0] hdr;
    logic [31:0] rx_hdr;
    int slot;
  } record_t;

  typedef struct {
    bit flit;
    logic [1:0] index;
    logic [BEAT_W-1:0] data;
  } history_t;

  record_t records[$];
  history_t history[$];
  int last_due = 0;

  // A flit not decided in its verdict cycle waits in the pending queue of
  // mrt_lrx, whose slots are taken in turn.
  localparam int PEND_SLOTS = 8;
  int queue_pushes = 0;

  // A too-early closing beat gives its framing pulse two cycles after it,
  // and its NAK after the decisions of the flits that closed before it.
  int early_pulse_at[$];
  int early_nak_at[$];
  int exp_lanes[$];
  logic [2:0] exp_corrected = '0;
  int corrected_flits = 0;
  int miscorrected_flits = 0;
  bit started = 0;
  logic [7:0] ref_expected = 0;
  logic [7:0] ref_ack = 8'hFF;
  bit ref_nak_state = 0;
  bit ref_nak_req = 0;
  logic [7:0] ref_credit[MAX_STACKS];
  logic [EVENTS-1:0] exp_events = '0;
  logic [31:0] exp_hdr = '0;
  bit exp_nak_sent = 0;
  bit exp_timeout = 0;
  int timer_run = 0;
  int event_count[EVENTS];
  int nak_count = 0;
  int timeout_count = 0;
  int keep_count = 0;
  int malformed_count = 0;
  int wraps = 0;

  // sfb and txs stubs
  int credits[MAX_STACKS];
  logic [7:0] written[$];
  int done_due[$];
  int nak_send_at = -1;

  // what a closing beat leaves for the decision two cycles on
  function automatic void note_beat(input beat_t beat, input bit valid, input bit enable,
                                    input int when);
    history_t entry;
    if (valid && !beat.tag[2] && beat.tag[1:0] == 2'd3) begin
      record_t record;
      logic [FLIT_W-1:0] flit;
      record.verdict_at = when + 2;
      record.formed = (history.size() == 3);
      record.cut = !started;
      for (int index = 0; index < 3 && record.formed; index++) begin
        if (!history[index].flit || history[index].index != 2'(index)) record.formed = 0;
      end
      record.clean = !beat.unclean && beat.fix_kind == FIX_NONE;
      record.crc_good = 0;
      record.crc_null = 0;
      record.hdr = 'x;
      record.rx_hdr = 'x;
      record.fix_count = 0;
      record.fix_bytes = '0;
      record.fix_values = '0;
      // only a well-formed flit with errors waits for the RS result
      record.wait_fix = record.formed && !record.clean;
      record.rs_ok = record.clean;
      if (record.wait_fix && beat.fix_kind != FIX_NONE) begin
        record.rs_ok = 1;
        record.fix_count = beat.fix_count;
        record.fix_bytes = beat.fix_bytes;
        record.fix_values = beat.fix_values;
      end
      if (record.formed) begin
        for (int index = 0; index < 3; index++) flit[BEAT_W*index+:BEAT_W] = history[index].data;
        flit[BEAT_W*3+:BEAT_W] = beat.data;
        for (int slot = 0; slot < record.fix_count; slot++)
          flit[8*record.fix_bytes[8*slot+:8]+:8] ^= record.fix_values[8*slot+:8];
        record.crc_good = (ref_crc(flit) == flit[8*CRC_BYTE+:32]);
        record.crc_null = (~ref_crc(flit) == flit[8*CRC_BYTE+:32]);
        record.hdr = flit[31:0];
        record.rx_hdr = history[0].data[31:0];
      end
      // decided in arrival order, a waiting flit nine cycles after its verdict
      record.due = record.verdict_at + (record.wait_fix ? 9 : 0);
      if (last_due >= record.due) record.due = last_due + 1;
      last_due = record.due;
      record.slot = -1;
      if (record.due != record.verdict_at) begin
        record.slot = queue_pushes % PEND_SLOTS;
        queue_pushes++;
      end
      records.push_back(record);
    end
    if (valid && beat.tag == TAG_EARLY_CLOSE && enable && started) begin
      early_pulse_at.push_back(when + 2);
      early_nak_at.push_back((last_due > when + 2) ? last_due : when + 2);
    end
    if (!enable) begin
      history.delete();
      started = 0;
    end else if (valid) begin
      if (!beat.tag[2] && beat.tag[1:0] == 2'd0) started = 1;
      entry.flit  = !beat.tag[2];
      entry.index = beat.tag[1:0];
      entry.data  = beat.data;
      history.push_back(entry);
      if (history.size() > 3) void'(history.pop_front());
    end
  endfunction

  // credit field of a flit whose fields are read: news when 1 to 127 ahead
  function automatic void credit_field(input logic [1:0] cr_stack, input logic [7:0] cr_count,
                                       inout logic [EVENTS-1:0] events, output bit cr_news);
    cr_news = 0;
    if (int'(cr_stack) >= NUM_STACKS) events[EV_CREDIT] = 1;
    else begin
      int step = int'(8'(cr_count - ref_credit[cr_stack]));
      if (step >= 128) events[EV_CREDIT] = 1;
      else if (step > 0) cr_news = 1;
    end
  endfunction

  int null_fixed = 0;
  int null_nak = 0;
  int null_reserved = 0;

  // the decision of one flit, written from the rules as specified
  task automatic decide(input record_t record, output bit raise);
    bit nak = 0;
    bit clears = 0;
    bit keep = 0;
    bit fields = 0;
    bit cr_news = 0;
    logic [EVENTS-1:0] events = '0;
    logic [1:0] kind = record.hdr[1:0];
    logic [1:0] stack = record.hdr[3:2];
    logic [7:0] seq = record.hdr[11:4];
    logic [1:0] cr_stack = record.hdr[22:21];
    logic [7:0] cr_count = record.hdr[30:23];
    int distance;

    if (!lrx_commit_valid) fail("no commit decision for a closing beat");
    // a flit whose beat 0 came before the active period is not decided
    if (lrx_enable && !record.cut) begin
      if (!record.formed) begin
        nak = 1;
        malformed_count++;
      end else if (!record.rs_ok) begin
        nak = 1;
        events[EV_UNCORR] = 1;
      end else if (!record.crc_good && record.crc_null) begin
        // nullified: no NAK, E and NAK state kept, fields as from a NOP
        events[EV_NULL] = 1;
        if (record.wait_fix) null_fixed++;
        if (kind != TYPE_NOP && kind != TYPE_PAYLOAD) begin
          null_reserved++;
        end else begin
          fields = 1;
          events[EV_GOOD] = 1;
          if (record.hdr[20]) null_nak++;
          credit_field(cr_stack, cr_count, events, cr_news);
        end
      end else if (!record.crc_good) begin
        nak = 1;
        events[EV_CRC] = 1;
      end else if (kind != TYPE_NOP && kind != TYPE_PAYLOAD) begin
        nak = 1;
        events[EV_TYPE] = 1;
      end else begin
        fields = 1;
        events[EV_GOOD] = 1;
        credit_field(cr_stack, cr_count, events, cr_news);
        distance = int'(8'(seq - ref_expected));
        if (kind == TYPE_PAYLOAD && int'(stack) >= NUM_STACKS) begin
          nak = 1;
          events[EV_STACK] = 1;
        end else if (distance >= 128) begin
          if (kind == TYPE_PAYLOAD) events[EV_DUP] = 1;
          else events[EV_NOP_SEQ] = 1;
        end else if (distance > 0) begin
          nak = 1;
          events[EV_GAP] = 1;
        end else if (kind == TYPE_NOP) begin
          clears = 1;
        end else if (sfb_credit_ok[stack]) begin
          keep = 1;
          clears = 1;
          events[EV_PROGRESS] = 1;
        end else begin
          nak = 1;
          events[EV_NO_CREDIT] = 1;
        end
      end
    end

    if (record.formed && record.wait_fix && lrx_enable && !record.cut && record.rs_ok) begin
      if (record.crc_good || record.crc_null) corrected_flits++;
      else miscorrected_flits++;
    end
    if (lrx_commit_fix !== (record.wait_fix && record.rs_ok))
      fail($sformatf("commit_fix %0b, expected %0b", lrx_commit_fix, record.wait_fix && record.rs_ok));
    if (lrx_commit_fix === 1'b1 && (lrx_commit_fix_bytes !== record.fix_bytes ||
                                    lrx_commit_fix_values !== record.fix_values))
      fail("commit_fix pattern differs from the RS result");
    if (lrx_commit_fix === 1'b1 && lrx_commit_fix_hdr !== record.hdr)
      fail($sformatf("commit_fix header %08x, expected %08x", lrx_commit_fix_hdr, record.hdr));
    exp_corrected = '0;
    if (lrx_enable && !record.cut && record.wait_fix && record.rs_ok &&
        (record.crc_good || record.crc_null) && record.formed) begin
      exp_corrected = 3'(record.fix_count);
      for (int slot = 0; slot < record.fix_count; slot++)
        exp_lanes.push_back(int'(record.fix_bytes[8*slot+:8] % 64) / 4);
    end
    if (lrx_commit_keep !== keep)
      fail($sformatf("keep %0b, expected %0b (hdr %08h)", lrx_commit_keep, keep, record.hdr));
    if (keep && lrx_commit_stack !== stack) fail("commit stack");
    if (lrx_rxack_valid !== fields)
      fail($sformatf("rxack_valid %0b, expected %0b", lrx_rxack_valid, fields));
    if (fields && (lrx_rxack_seq !== record.hdr[19:12] || lrx_rxack_nak !== record.hdr[20]))
      fail("rxack fields");
    if (lrx_cr_valid !== cr_news)
      fail($sformatf("cr_valid %0b, expected %0b", lrx_cr_valid, cr_news));
    if (cr_news && (lrx_cr_stack !== cr_stack || lrx_cr_count !== cr_count)) fail("credit fields");

    exp_events = events;
    exp_hdr = record.hdr;
    if (cr_news) ref_credit[cr_stack] = cr_count;
    if (keep) begin
      written.push_back(ref_expected);
      done_due.push_back(((done_due.size() > 0) ? done_due[$] : cycle) + 1 + below(5));
      credits[stack]--;
      ref_expected += 8'd1;
      keep_count++;
      if (ref_expected == 0) wraps++;
    end
    raise = nak && !ref_nak_state;
    if (clears) ref_nak_state = 0;
    else if (nak) ref_nak_state = 1;
  endtask

  // Cycles in which two queued flits that stay undecided are at E by their
  // headers as received, on different stacks, with the older one in a higher
  // slot than the younger one.
  int wrapped_holds = 0;

  function automatic bit received_at_e(input record_t record);
    return record.formed && record.rx_hdr[1:0] == TYPE_PAYLOAD &&
        int'(record.rx_hdr[3:2]) < NUM_STACKS && record.rx_hdr[11:4] == ref_expected &&
        sfb_credit_ok[record.rx_hdr[3:2]];
  endfunction

  function automatic void count_wrapped_hold();
    int oldest = -1;
    foreach (records[index]) begin
      if (records[index].slot >= 0 && records[index].verdict_at < cycle &&
          records[index].due > cycle && received_at_e(records[index])) begin
        if (oldest < 0) begin
          oldest = index;
        end else if (records[index].slot < records[oldest].slot &&
                     records[index].rx_hdr[3:2] != records[oldest].rx_hdr[3:2]) begin
          wrapped_holds++;
          break;
        end
      end
    end
  endfunction

  bit busy_at_decision = 0;
  int busy_commits = 0;
  int idle_commits = 0;

  task automatic check_cycle();
    logic [EVENTS-1:0] seen;
    bit req_now = ref_nak_req;
    bit raise = 0;
    bit running;

    // registered events of the previous decision
    seen = {
      lrx_nullified,
      lrx_err_framing,
      lrx_duplicate,
      lrx_err_nop_seq,
      lrx_err_credit,
      lrx_err_stack,
      lrx_err_type,
      lrx_err_no_credit,
      lrx_err_gap,
      lrx_err_uncorrectable,
      lrx_err_crc,
      lrx_progress,
      lrx_good_flit
    };
    if (seen !== exp_events) fail($sformatf("events %b, expected %b", seen, exp_events));

    // a commit is progress only with no flit waiting for an ACK at its decision
    if (lrx_commit_progress !== (exp_events[EV_PROGRESS] && !busy_at_decision))
      fail($sformatf("commit progress %b, commit %b with replay ring busy %b", lrx_commit_progress,
                     exp_events[EV_PROGRESS], busy_at_decision));
    if (exp_events[EV_PROGRESS]) begin
      if (busy_at_decision) busy_commits++;
      else idle_commits++;
    end
    if (lrx_corrected_count !== exp_corrected)
      fail($sformatf("corrected count %0d, expected %0d", lrx_corrected_count, exp_corrected));
    exp_corrected = '0;
    if (lrx_fix_lane_valid === 1'b1) begin
      if (exp_lanes.size() == 0) fail("corrected lane pulse with nothing corrected");
      else if (int'(lrx_fix_lane) != exp_lanes.pop_front()) fail("corrected symbol on the wrong lane");
    end
    if ((exp_events & EV_ERROR_MASK) != 0 && lrx_err_hdr !== exp_hdr) fail("error header");
    for (int index = 0; index < EVENTS; index++) event_count[index] += int'(seen[index]);
    exp_events = '0;
    if (lrx_nak_sent !== exp_nak_sent) fail("nak_sent event");
    exp_nak_sent = txs_nak_sent;

    // levels
    if (lrx_nak_req !== ref_nak_req)
      fail($sformatf("nak_req %0b, expected %0b", lrx_nak_req, ref_nak_req));
    if (lrx_nak_state !== ref_nak_state)
      fail($sformatf("nak_state %0b, expected %0b", lrx_nak_state, ref_nak_state));
    if (lrx_ack_seq !== ref_ack) fail($sformatf("ack %0d, expected %0d", lrx_ack_seq, ref_ack));
    if (lrx_timeout !== exp_timeout)
      fail($sformatf("timeout %0b, expected %0b", lrx_timeout, exp_timeout));
    timeout_count += int'(lrx_timeout);

    count_wrapped_hold();

    // decision of this cycle
    if (records.size() > 0 && records[0].due == cycle) begin
      decide(records.pop_front(), raise);
    end else if (lrx_commit_valid || lrx_rxack_valid || lrx_cr_valid) begin
      fail("decision without a closing beat");
    end

    // too-early closing beats: a NAK as for a bad flit, behind this decision
    while (early_nak_at.size() > 0 && early_nak_at[0] == cycle) begin
      void'(early_nak_at.pop_front());
      if (lrx_enable) begin
        raise = raise || !ref_nak_state;
        ref_nak_state = 1;
      end
    end
    while (early_pulse_at.size() > 0 && early_pulse_at[0] == cycle) begin
      void'(early_pulse_at.pop_front());
      if (lrx_enable) exp_events[EV_FRAMING] = 1;
    end

    // NAK request: raised above, dropped by the send
    if (txs_nak_sent) begin
      if (!req_now) fail("stub sent a NAK nobody asked for");
      nak_count++;
    end
    ref_nak_req = raise || (req_now && !txs_nak_sent);
    if (lrx_clear) begin
      ref_nak_req   = 0;
      ref_nak_state = 0;
    end

    // ACK follows the stub writes
    if (sfb_commit_done) ref_ack = written.pop_front();
    if (lrx_clear) begin
      ref_expected = 0;
      ref_ack = 8'hFF;
      foreach (ref_credit[index]) ref_credit[index] = 0;
    end

    // replay timer: expires after REPLAY_TIMEOUT running cycles in a row
    running = lrx_enable && rply_outstanding && !rply_progress && !lrx_clear;
    exp_timeout = 0;
    if (running) begin
      timer_run++;
      if (timer_run >= ((cfg_replay_timeout == 0) ? 1 : int'(cfg_replay_timeout))) begin
        exp_timeout = 1;
        timer_run   = 0;
      end
    end else begin
      timer_run = 0;
    end
    busy_at_decision = rply_outstanding;
  endtask

  // ---------------------------------------------------------------------
  // stimulus, one call per cycle
  // ---------------------------------------------------------------------
  int outage_end = -1;
  int cut_index = -1;
  int gate_beats = GATE_FULL;
  bit clear_done = 0;
  bit hold_timer = 0;

  task automatic drive_next();
    beat_t beat;
    bit valid = 0;
    bit enable_next;
    bit clearing = 0;
    int next = cycle + 1;

    // enable and clear
    lrx_clear <= 1'b0;
    if (outage_end < 0 && outage_rate > 0 && below(10000) < outage_rate) begin
      outage_end = next + 5 + below(40);
      clear_done = 0;
    end
    enable_next = (outage_end < 0);
    if (outage_end >= 0) begin
      if (!clear_done && chance(clear_pct) && written.size() == 0 && next + 4 < outage_end) begin
        lrx_clear <= 1'b1;
        clearing = 1;
        clear_done = 1;
        nak_send_at = -1;
        snd_next = 0;
        snd_replay = 0;
        rewind_at = -1;
        foreach (snd_credit[index]) snd_credit[index] = 0;
      end
      if (next >= outage_end) outage_end = -1;
    end

    // beats
    if (beat_queue.size() == 0 && (scripted || flits_made < flits)) begin
      if (scripted) make_scripted();
      else make_flit();
    end
    if (beat_queue.size() > 0 && !chance(gap_pct)) begin
      beat  = beat_queue.pop_front();
      valid = 1;
    end else begin
      beat.tag = 3'(next_rand());
      for (int word = 0; word < BEAT_W / 32; word++) beat.data[32*word+:32] = next_rand();
      beat.unclean = 0;
      beat.fix_kind = FIX_NONE;
    end
    // the hop turns active in the middle of the first flit
    if (cut_index >= 0) begin
      if (valid && !beat.tag[2] && int'(beat.tag[1:0]) == cut_index) cut_index = -1;
      else enable_next = 0;
    end
    lrx_enable <= enable_next;

    // the closing beat gate of mrt_port: a closing beat ends a flit only
    // after three flit beats since the last one that did, and the count is
    // full while the hop is not active
    if (valid && !beat.tag[2]) begin
      if (beat.tag[1:0] == 2'd3 && gate_beats == GATE_FULL) begin
        gate_beats = 0;
      end else begin
        if (beat.tag[1:0] == 2'd3) beat.tag = TAG_EARLY_CLOSE;
        if (gate_beats < GATE_FULL) gate_beats++;
      end
    end
    if (!enable_next) gate_beats = GATE_FULL;

    rxeb_rd_valid <= valid;
    rxeb_rd_tag <= beat.tag;
    rxeb_rd_data <= beat.data;
    note_beat(beat, valid, enable_next, next);

    // verdict stub
    fdec_verdict_valid <= 1'b0;
    fdec_clean <= 1'b0;
    fdec_fixable <= 1'b0;
    fdec_fix_valid <= 1'b0;
    fdec_fix_count <= '0;
    fdec_fix_bytes <= '0;
    fdec_fix_values <= '0;
    foreach (records[index]) begin
      if (records[index].verdict_at == next) begin
        fdec_verdict_valid <= 1'b1;
        fdec_clean <= records[index].clean;
        fdec_fixable <= records[index].wait_fix;
      end
      if (records[index].wait_fix && records[index].verdict_at + 8 == next) begin
        fdec_fix_valid  <= 1'b1;
        fdec_fix_count  <= 3'(records[index].fix_count);
        fdec_fix_bytes  <= records[index].fix_bytes;
        fdec_fix_values <= records[index].fix_values;
      end
    end

    // sfb stub
    for (int stack = 0; stack < NUM_STACKS; stack++) begin
      if (credits[stack] < CREDIT_CAP && permille(credit_rate)) credits[stack]++;
      sfb_credit_ok[stack] <= (credits[stack] > 0);
    end
    sfb_commit_done <= 1'b0;
    if (done_due.size() > 0 && done_due[0] == next) begin
      void'(done_due.pop_front());
      sfb_commit_done <= 1'b1;
    end

    // txs stub: the NAK leaves a few cycles after the request
    txs_nak_sent <= 1'b0;
    if (lrx_nak_req && !txs_nak_sent && !lrx_clear && !clearing && nak_send_at < 0)
      nak_send_at = next + below(6);
    if (nak_send_at >= 0 && next >= nak_send_at) begin
      txs_nak_sent <= 1'b1;
      nak_send_at = -1;
      rewind_at   = next + 20 + below(30);
      rewind_ack  = lrx_ack_seq;
    end

    // rply stub
    if (!hold_timer) begin
      if (permille(20)) rply_outstanding <= chance(busy_pct);
      rply_progress <= permille(progress_rate);
    end
  endtask

  // ---------------------------------------------------------------------
  // directed cases
  // ---------------------------------------------------------------------
  function automatic void add_flit(input logic [1:0] kind, input logic [7:0] seq,
                                   input bit lose = 0, input bit bad_crc = 0,
                                   input int fix = FIX_NONE);
    item_t item;
    item.wait_only = 0;
    item.pattern = "";
    item.hdr = make_hdr(kind, 0, seq, 8'(next_rand()), 0, 0, 0);
    item.rx_hdr = item.hdr;
    item.symbol = 0;
    item.lose = lose;
    item.bad_crc = bad_crc;
    item.unclean = 0;
    item.nullified = 0;
    item.fix = fix;
    script.push_back(item);
  endfunction

  function automatic void add_null(input logic [1:0] kind, input logic [7:0] seq, input bit nak,
                                   input int fix = FIX_NONE);
    item_t item;
    item.wait_only = 0;
    item.pattern = "";
    item.hdr = make_hdr(kind, 0, seq, 8'(next_rand()), nak, 0, 0);
    item.rx_hdr = item.hdr;
    item.symbol = 0;
    item.lose = 0;
    item.bad_crc = 0;
    item.unclean = 0;
    item.nullified = 1;
    item.fix = fix;
    script.push_back(item);
  endfunction

  // A payload flit on any stack. Its header may arrive with another
  // sequence number, and it may carry one payload symbol to correct.
  function automatic void add_payload(input logic [1:0] stack, input logic [7:0] seq,
                                      input logic [7:0] rx_seq, input bit symbol);
    item_t item;
    item.wait_only = 0;
    item.pattern = "";
    item.hdr = make_hdr(TYPE_PAYLOAD, stack, seq, 8'(next_rand()), 0, 0, 0);
    item.rx_hdr = item.hdr;
    item.rx_hdr[11:4] = rx_seq;
    item.symbol = symbol;
    item.lose = 0;
    item.bad_crc = 0;
    item.unclean = 0;
    item.nullified = 0;
    item.fix = FIX_NONE;
    script.push_back(item);
  endfunction

  function automatic void add_wait(input int cycles);
    item_t item;
    item.wait_only   = 1;
    item.wait_cycles = cycles;
    item.pattern     = "";
    script.push_back(item);
  endfunction

  function automatic void add_pattern(input string pattern);
    item_t item;
    item.wait_only = 0;
    item.pattern   = pattern;
    script.push_back(item);
  endfunction

  // A bad NOP on an idle hop: one NAK, cleared by the next good NOP with
  // seq == E, and a fresh NAK for a payload flit lost afterwards.
  function automatic void build_idle_nak();
    for (int seq = 0; seq < 3; seq++) add_flit(TYPE_PAYLOAD, 8'(seq));
    add_flit(TYPE_NOP, 3);
    add_flit(TYPE_NOP, 3, 0, 1);
    add_wait(30);
    add_flit(TYPE_NOP, 3);
    add_flit(TYPE_NOP, 3);
    add_wait(30);
    add_flit(TYPE_PAYLOAD, 3, 1);
    add_flit(TYPE_NOP, 4);
    add_wait(30);
    add_flit(TYPE_PAYLOAD, 3);
    add_flit(TYPE_NOP, 4);
    add_flit(TYPE_NOP, 4);
  endfunction

  // a held NAK state swallows further losses until the expected flit commits
  function automatic void build_nak_state();
    add_flit(TYPE_PAYLOAD, 0);
    add_flit(TYPE_PAYLOAD, 1, 1);
    add_flit(TYPE_PAYLOAD, 2);
    add_flit(TYPE_PAYLOAD, 3);
    add_flit(TYPE_NOP, 4, 0, 1);
    add_wait(30);
    add_flit(TYPE_PAYLOAD, 1);
    add_flit(TYPE_PAYLOAD, 2);
    add_flit(TYPE_PAYLOAD, 3, 1);
    add_flit(TYPE_NOP, 4);
    add_wait(30);
    add_flit(TYPE_PAYLOAD, 3);
    add_flit(TYPE_NOP, 4);
  endfunction

  // reading starts inside a flit, whose tail is neither kept nor NAKed
  function automatic void build_start_cut();
    for (int index = 0; index < 3; index++) add_flit(TYPE_NOP, 0);
    for (int seq = 0; seq < 4; seq++) add_flit(TYPE_PAYLOAD, 8'(seq));
    add_flit(TYPE_NOP, 4);
  endfunction

  // Too-early closing beats of a truncated flit. The hop turns active on the
  // closing beat of a flit, which ends it, so the beats 2, 3 that follow
  // come before any beat 0 and are ignored. Later, beats 2, 3 and beats
  // 1, 2, 3 each end no flit and give one NAK, and the whole flit that
  // follows each of them is kept.
  function automatic void build_early_truncated();
    add_pattern("0123");
    add_pattern("23");
    add_flit(TYPE_PAYLOAD, 0);
    add_flit(TYPE_PAYLOAD, 1);
    add_pattern("23");
    add_wait(30);
    add_flit(TYPE_PAYLOAD, 2);
    add_flit(TYPE_NOP, 3);
    add_pattern("123");
    add_flit(TYPE_PAYLOAD, 3);
    add_flit(TYPE_NOP, 4);
  endfunction

  // Garbage beats between flits. After a flit end, the beats 1 3 0 3 2 3 3
  // hold three too-early closing beats and one that ends a malformed flit,
  // and later the beats s 3 s 3 hold two more too-early ones.
  function automatic void build_early_garbage();
    add_flit(TYPE_PAYLOAD, 0);
    add_flit(TYPE_PAYLOAD, 1);
    add_pattern("1303233");
    add_flit(TYPE_PAYLOAD, 2);
    add_wait(30);
    add_pattern("s3s3");
    add_flit(TYPE_PAYLOAD, 3);
    add_flit(TYPE_NOP, 4);
  endfunction

  // A run of 29 closing beats right behind a corrected flit: every fourth
  // ends a flit, so 7 malformed flits and 22 too-early closing beats, and the
  // flit after the run is corrected as well.
  localparam int BURST_CLOSES = 29;

  function automatic void build_early_burst();
    string run = "";
    for (int count = 0; count < BURST_CLOSES; count++) run = {run, "3"};
    add_flit(TYPE_PAYLOAD, 0);
    add_flit(TYPE_PAYLOAD, 1, 0, 0, FIX_TRUE);
    add_pattern(run);
    add_flit(TYPE_PAYLOAD, 2, 0, 0, FIX_TRUE);
    add_flit(TYPE_PAYLOAD, 3);
    add_flit(TYPE_NOP, 4);
  endfunction

  // Nullified flits between good ones are never kept and raise no NAK. One
  // carries a NAK for the sender, one is corrected first and one has a
  // reserved type. In NAK state, a nullified NOP with seq == E leaves the
  // state set and a nullified copy of the expected flit is not kept, so only
  // the good retransmission clears it.
  function automatic void build_nullified();
    add_flit(TYPE_PAYLOAD, 0);
    add_flit(TYPE_PAYLOAD, 1);
    add_null(TYPE_PAYLOAD, 2, 0);
    add_flit(TYPE_PAYLOAD, 2);
    add_null(TYPE_NOP, 3, 1);
    add_null(TYPE_PAYLOAD, 3, 0, FIX_TRUE);
    add_null(2'd2, 3, 1);
    add_flit(TYPE_PAYLOAD, 3, 1);
    add_flit(TYPE_PAYLOAD, 4);
    add_wait(30);
    add_null(TYPE_NOP, 3, 0);
    add_null(TYPE_PAYLOAD, 3, 1, FIX_TRUE);
    add_flit(TYPE_NOP, 4);
    add_wait(30);
    add_flit(TYPE_PAYLOAD, 3);
    add_flit(TYPE_PAYLOAD, 4);
    add_flit(TYPE_NOP, 5);
  endfunction

  // A nullified payload flit with seq E, then a NOP and the payload flit with the same seq. A
  // receiver that let the nullified flit advance E would take the NOP as behind E (0x0E) and
  // drop the payload flit as a duplicate.
  function automatic void build_null_seq();
    add_flit(TYPE_PAYLOAD, 0);
    add_flit(TYPE_PAYLOAD, 1);
    add_null(TYPE_PAYLOAD, 2, 0);
    add_flit(TYPE_NOP, 2);
    add_flit(TYPE_PAYLOAD, 2);
    add_flit(TYPE_NOP, 3);
    add_wait(30);
    add_null(TYPE_PAYLOAD, 3, 0, FIX_TRUE);
    add_flit(TYPE_NOP, 3);
    add_flit(TYPE_PAYLOAD, 3);
    add_flit(TYPE_NOP, 4);
  endfunction

  // Seven corrected flits take the pending queue to its last slot. The flit
  // with seq 7 on stack 0 then waits there for its correction, and seq 8 on
  // stack 1 arrives behind it with its header corrupted into seq 7 and lands
  // in slot 0. Until seq 7 is decided, both are at E by the header as
  // received, and the hold must name stack 0.
  function automatic void build_hold_wrap();
    for (int seq = 0; seq < PEND_SLOTS; seq++) add_payload(0, 8'(seq), 8'(seq), 1);
    add_payload(1, 8, 7, 0);
    add_payload(2, 9, 9, 0);
    add_flit(TYPE_NOP, 10);
  endfunction

  // the edges of the window: 127 ahead is a gap, 128 away is behind
  function automatic void build_bounds();
    for (int seq = 0; seq < 4; seq++) add_flit(TYPE_PAYLOAD, 8'(seq));
    add_flit(TYPE_NOP, 8'(4 + 127));
    add_wait(30);
    add_flit(TYPE_PAYLOAD, 8'(4 + 128));
    add_flit(TYPE_PAYLOAD, 8'(4 + 129));
    add_flit(TYPE_NOP, 8'(4 + 128));
    add_flit(TYPE_PAYLOAD, 8'(4 + 127));
    add_flit(TYPE_NOP, 4);
    add_flit(TYPE_PAYLOAD, 4);
    add_flit(TYPE_NOP, 5);
  endfunction

  // ---------------------------------------------------------------------
  // replay timer, driven on its own with the beat stream idle
  // ---------------------------------------------------------------------
  task automatic timer_phase(input int timeout, input int busy, input int progress_every,
                             input int expected);
    int start_count;
    @(posedge clk);
    rply_outstanding <= 1'b0;
    rply_progress <= 1'b0;
    cfg_replay_timeout <= 16'(timeout);
    repeat (4) @(posedge clk);
    start_count = timeout_count;
    rply_outstanding <= 1'b1;
    for (int step = 0; step < busy; step++) begin
      rply_progress <= (progress_every > 0 && step % progress_every == progress_every - 1);
      @(posedge clk);
    end
    rply_outstanding <= 1'b0;
    rply_progress <= 1'b0;
    repeat (4) @(posedge clk);
    if (timeout_count - start_count != expected) begin
      fail($sformatf(
           "timeout %0d over %0d cycles: %0d expiries, expected %0d",
           timeout,
           busy,
           timeout_count - start_count,
           expected
           ));
    end
  endtask

  // ---------------------------------------------------------------------
  // main
  // ---------------------------------------------------------------------
  bit running = 0;

  always @(posedge clk) begin
    if (running) begin
      cycle++;
      check_cycle();
      drive_next();
    end
  end

  task automatic check_vectors();
    logic [FLIT_W-1:0] table_flits[VECTORS];
    $readmemh({vector_dir, "/flit_vectors.hex"}, table_flits);
    for (int index = 0; index < VECTORS; index++) begin
      if ($isunknown(table_flits[index])) begin
        fail($sformatf("vector %0d missing", index));
        break;
      end
      if (ref_crc(table_flits[index]) != table_flits[index][8*CRC_BYTE+:32]) begin
        fail($sformatf("testbench CRC disagrees with vector %0d", index));
      end
      if (vectors != 0) push_flit(table_flits[index], 0, -1);
      // the same flit nullified: CRC field complemented from the vector
      if (vectors == 2) begin
        logic [FLIT_W-1:0] marked = table_flits[index];
        marked[8*CRC_BYTE+:32] = ~marked[8*CRC_BYTE+:32];
        push_flit(marked, 0, -1);
      end
    end
  endtask

  int max_cycles;

  initial begin
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("flits=%d", flits));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("skip_pct=%d", skip_pct));
    void'($value$plusargs("crc_pct=%d", crc_pct));
    void'($value$plusargs("unclean_pct=%d", unclean_pct));
    void'($value$plusargs("fix_pct=%d", fix_pct));
    void'($value$plusargs("miscorrect_pct=%d", miscorrect_pct));
    void'($value$plusargs("hdr_fix_pct=%d", hdr_fix_pct));
    void'($value$plusargs("malformed_pct=%d", malformed_pct));
    void'($value$plusargs("early_pct=%d", early_pct));
    void'($value$plusargs("lose_pct=%d", lose_pct));
    void'($value$plusargs("dup_pct=%d", dup_pct));
    void'($value$plusargs("nop_pct=%d", nop_pct));
    void'($value$plusargs("type_pct=%d", type_pct));
    void'($value$plusargs("stack_pct=%d", stack_pct));
    void'($value$plusargs("credit_err_pct=%d", credit_err_pct));
    void'($value$plusargs("nop_seq_pct=%d", nop_seq_pct));
    void'($value$plusargs("null_pct=%d", null_pct));
    void'($value$plusargs("credit_rate=%d", credit_rate));
    void'($value$plusargs("outage_rate=%d", outage_rate));
    void'($value$plusargs("clear_pct=%d", clear_pct));
    void'($value$plusargs("timeout=%d", timeout_cfg));
    void'($value$plusargs("busy_pct=%d", busy_pct));
    void'($value$plusargs("progress_rate=%d", progress_rate));
    void'($value$plusargs("vectors=%d", vectors));
    void'($value$plusargs("vector_dir=%s", vector_dir));
    rng_state  = seed * 32'h9E37_79B9 + 1;
    max_cycles = flits * 60 + 20000;
    foreach (credits[index]) credits[index] = 4;
    foreach (ref_credit[index]) ref_credit[index] = 0;
    foreach (snd_credit[index]) snd_credit[index] = 0;
    foreach (event_count[index]) event_count[index] = 0;
    cfg_replay_timeout = 16'(timeout_cfg);

    case (test)
      "idle_nak": begin
        scripted = 1;
        build_idle_nak();
      end
      "nak_state": begin
        scripted = 1;
        build_nak_state();
      end
      "bounds": begin
        scripted = 1;
        build_bounds();
      end
      "nullified": begin
        scripted = 1;
        build_nullified();
      end
      "null_seq": begin
        scripted = 1;
        build_null_seq();
      end
      "hold_wrap": begin
        scripted = 1;
        build_hold_wrap();
      end
      "start_cut": begin
        scripted  = 1;
        cut_index = 1 + int'(seed % 3);
        build_start_cut();
      end
      "early_truncated": begin
        scripted  = 1;
        cut_index = 3;
        build_early_truncated();
      end
      "early_garbage": begin
        scripted = 1;
        build_early_garbage();
      end
      "early_burst": begin
        scripted = 1;
        build_early_burst();
      end
      "timer", "random": ;
      default: begin
        $display("FAIL unknown test %s", test);
        $fatal(1);
      end
    endcase

    // every asynchronous reset sees an edge
    #1 rst_n = 1'b0;
    #10 rst_n = 1'b1;
    repeat (3) @(posedge clk);
    check_vectors();
    running = (test != "timer");

    if (test == "timer") begin
      hold_timer = 1;
      lrx_enable <= 1'b1;
      running = 1;
      timer_phase(10, 100, 0, 10);
      timer_phase(0, 20, 0, 20);
      timer_phase(1, 20, 0, 20);
      timer_phase(2, 21, 0, 10);
      timer_phase(7, 60, 5, 0);
      timer_phase(7, 60, 9, 6);
      timer_phase(1000, 999, 0, 0);
      timer_phase(1000, 1001, 0, 1);
      flits = 0;
    end

    fork
      begin
        wait ((scripted ? (script.size() == 0 && cycle >= wait_until) : flits_made >= flits) &&
              beat_queue.size() == 0);
        repeat (60) @(posedge clk);
      end
      begin
        repeat (max_cycles) @(posedge clk);
        fail("watchdog: stimulus did not finish");
      end
    join_any
    disable fork;
    running = 0;

    if (records.size() != 0) fail("closing beats left without a decision");
    if (early_nak_at.size() != 0 || early_pulse_at.size() != 0)
      fail("too-early closing beats left without their events");
    if (exp_lanes.size() != 0) fail("corrected symbols never reached their lanes");
    report();
  end

  task automatic report();
    string counts = "";
    for (int index = 0; index < EVENTS; index++)
      counts = {counts, $sformatf(" %s=%0d", ev_names[index], event_count[index])};
    $display("flits %0d, commits %0d, wraps %0d, NAKs %0d, timeouts %0d,%s", flits_made,
             keep_count, wraps, nak_count, timeout_count, counts);
    $display("commits with the replay ring busy %0d, idle %0d", busy_commits, idle_commits);
    $display("corrected flits %0d (%0d with a header byte), miscorrections caught %0d",
             corrected_flits, hdr_fixes_made, miscorrected_flits);
    $display("nullified flits %0d (made %0d), corrected %0d, with a NAK %0d, reserved type %0d",
             event_count[EV_NULL], null_made, null_fixed, null_nak, null_reserved);
    $display("cycles with two queued flits at E across the queue wrap %0d", wrapped_holds);
    if ($test$plusargs("need_null_fix") && null_fixed == 0) fail("no corrected nullified flit");
    if ($test$plusargs("need_null_nak") && null_nak == 0) fail("no nullified flit with a NAK");
    if ($test$plusargs("need_null_reserved") && null_reserved == 0)
      fail("no nullified flit of a reserved type");
    if ($test$plusargs("need_fix") && corrected_flits == 0) fail("no corrected flit decided");
    if ($test$plusargs("need_miscorrect") && miscorrected_flits == 0)
      fail("no miscorrection decided");

    // each case must have reached what it is about
    if (test == "idle_nak") begin
      if (nak_count != 2) fail($sformatf("idle hop: %0d NAKs, expected 2", nak_count));
      if (keep_count != 4 || ref_nak_state) fail("idle hop: did not recover");
    end
    if (test == "nak_state") begin
      if (nak_count != 2) fail($sformatf("NAK state: %0d NAKs, expected 2", nak_count));
      if (keep_count != 4) fail("NAK state: did not recover");
    end
    if (test == "bounds") begin
      if (nak_count != 1 || keep_count != 5)
        fail($sformatf("bounds: %0d NAKs and %0d commits, expected 1 and 5", nak_count, keep_count
             ));
      if (event_count[EV_GAP] != 2 || event_count[EV_DUP] != 2 || event_count[EV_NOP_SEQ] != 1)
        fail("bounds: wrong classes");
    end
    if (test == "nullified") begin
      if (nak_count != 1 || keep_count != 5 || event_count[EV_NULL] != 6 || ref_nak_state)
        fail($sformatf(
             "nullified: %0d NAKs, %0d commits, %0d nullified, expected 1, 5 and 6 with NAK state clear",
             nak_count, keep_count, event_count[EV_NULL]));
      if (null_fixed != 2 || null_nak != 2 || null_reserved != 1)
        fail($sformatf("nullified: %0d corrected, %0d with a NAK, %0d reserved, expected 2, 2 and 1",
                       null_fixed, null_nak, null_reserved));
    end
    if (test == "null_seq") begin
      if (nak_count != 0 || keep_count != 4 || event_count[EV_NULL] != 2 ||
          event_count[EV_NOP_SEQ] != 0 || event_count[EV_DUP] != 0 || ref_nak_state)
        fail($sformatf(
             "null seq: %0d NAKs, %0d commits, %0d nullified, %0d NOPs behind E, %0d duplicates, expected 0, 4, 2, 0 and 0",
             nak_count, keep_count, event_count[EV_NULL], event_count[EV_NOP_SEQ],
             event_count[EV_DUP]));
    end
    if (test == "hold_wrap") begin
      if (nak_count != 0 || keep_count != 10 || corrected_flits != 9 || wrapped_holds == 0)
        fail($sformatf(
             "hold wrap: %0d NAKs, %0d commits, %0d corrected, %0d cycles with two flits at E across the wrap, expected 0, 10, 9 and at least 1",
             nak_count, keep_count, corrected_flits, wrapped_holds));
    end
    if (test == "start_cut") begin
      if (nak_count != 0 || keep_count != 4)
        fail($sformatf(
             "start cut: %0d NAKs and %0d commits, expected 0 and 4", nak_count, keep_count));
    end
    // the counts below follow from the closing beat rule of the interface
    if (test == "early_truncated") begin
      if (nak_count != 2 || keep_count != 4 || event_count[EV_FRAMING] != 2)
        fail($sformatf(
             "early truncated: %0d NAKs, %0d commits, %0d framing events, expected 2, 4 and 2",
             nak_count, keep_count, event_count[EV_FRAMING]));
      if ((event_count[EV_CRC] | event_count[EV_UNCORR] | event_count[EV_GAP]) != 0)
        fail("early truncated: a flit error besides the framing events");
    end
    if (test == "early_garbage") begin
      if (nak_count != 2 || keep_count != 4 || event_count[EV_FRAMING] != 5 ||
          malformed_count != 1)
        fail($sformatf(
             "early garbage: %0d NAKs, %0d commits, %0d framing events, %0d malformed, expected 2, 4, 5 and 1",
             nak_count, keep_count, event_count[EV_FRAMING], malformed_count));
    end
    if (test == "early_burst") begin
      if (nak_count != 1 || keep_count != 4 || event_count[EV_FRAMING] != BURST_CLOSES - 7 ||
          malformed_count != 7 || corrected_flits != 2)
        fail($sformatf(
             "early burst: %0d NAKs, %0d commits, %0d framing events, %0d malformed, %0d corrected, expected 1, 4, %0d, 7 and 2",
             nak_count, keep_count, event_count[EV_FRAMING], malformed_count, corrected_flits,
             BURST_CLOSES - 7));
    end
    if ($test$plusargs("need_progress") && (busy_commits == 0 || idle_commits == 0))
      fail($sformatf("commits with the replay ring busy %0d and idle %0d, need both", busy_commits,
                     idle_commits));
    if ($test$plusargs("need_wrap") && wraps == 0) fail("sequence numbers never wrapped");
    if ($test$plusargs("need_timeout") && timeout_count == 0) fail("no replay timeout");
    for (int index = 0; index < EVENTS; index++) begin
      if ($test$plusargs({"need_", ev_names[index]}) && event_count[index] == 0) begin
        fail($sformatf("no %s event seen", ev_names[index]));
      end
    end

    if (errors == 0) begin
      $display("PASS tb_lrx %s seed %0d", test, seed);
      $finish;
    end else begin
      $display("FAIL tb_lrx %s seed %0d: %0d errors", test, seed, errors);
      $fatal(1);
    end
  endtask

endmodule
