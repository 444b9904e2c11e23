// Link receive of one port. We check the framing of every closing beat, run
// the CRC beside mrt_fdec and, in the cycle of the RS verdict (two cycles
// after the closing beat), decide the flit against the expected sequence
// number E: commit, drop as duplicate, or drop with a NAK. The ACK sent back
// follows the flits the sfb has written, and the ACK, NAK and credit fields of
// every good flit go to this port's replay ring and transmit scheduler.
module mrt_lrx (
    clk,
    rst_n,
    lrx_enable,
    lrx_clear,
    rxeb_rd_valid,
    rxeb_rd_tag,
    rxeb_rd_data,
    fdec_verdict_valid,
    fdec_clean,
    fdec_fixable,
    lrx_commit_valid,
    lrx_commit_keep,
    lrx_commit_stack,
    sfb_credit_ok,
    sfb_commit_done,
    lrx_ack_seq,
    lrx_nak_req,
    lrx_nak_state,
    txs_nak_sent,
    lrx_cr_valid,
    lrx_cr_stack,
    lrx_cr_count,
    lrx_rxack_valid,
    lrx_rxack_seq,
    lrx_rxack_nak,
    cfg_replay_timeout,
    rply_outstanding,
    rply_progress,
    lrx_timeout,
    lrx_good_flit,
    lrx_progress,
    lrx_nak_sent,
    lrx_err_crc,
    lrx_err_uncorrectable,
    lrx_err_gap,
    lrx_err_no_credit,
    lrx_err_type,
    lrx_err_stack,
    lrx_err_credit,
    lrx_err_nop_seq,
    lrx_duplicate,
    lrx_err_hdr
);

  parameter NUM_STACKS = 4;

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "mrt_defs.vh"
  `include "mrt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = MRT_TAG_SKIP;
  localparam [IDX_W-1:0] IDX_FIRST = 2'd0;
  localparam [IDX_W-1:0] IDX_CLOSE = 2'd3;
  localparam [MRT_SEQ_W-1:0] ACK_AFTER_CLEAR = 8'hFF;
  localparam [MRT_MAX_STACKS-1:0] STACK_LEGAL = (1 << NUM_STACKS) - 1;
  localparam TIMER_W = MRT_REPLAY_TIMEOUT_W;

  input wire clk;
  input wire rst_n;
  input wire lrx_enable;
  input wire lrx_clear;

  // beat stream
  input wire rxeb_rd_valid;
  input wire [MRT_TAG_W-1:0] rxeb_rd_tag;
  input wire [MRT_BEAT_W-1:0] rxeb_rd_data;

  // verdict
  input wire fdec_verdict_valid;
  input wire fdec_clean;
  /* verilator lint_off UNUSEDSIGNAL */  // correction path not connected, unclean is uncorrectable
  input wire fdec_fixable;
  /* verilator lint_on UNUSEDSIGNAL */

  // sfb
  output wire lrx_commit_valid;
  output wire lrx_commit_keep;
  output wire [MRT_STACK_W-1:0] lrx_commit_stack;
  input wire [NUM_STACKS-1:0] sfb_credit_ok;
  input wire sfb_commit_done;

  // txs and rply of this port
  output reg [MRT_SEQ_W-1:0] lrx_ack_seq;
  output reg lrx_nak_req;
  output reg lrx_nak_state;
  input wire txs_nak_sent;
  output wire lrx_cr_valid;
  output wire [MRT_STACK_W-1:0] lrx_cr_stack;
  output wire [MRT_HDR_CRCOUNT_W-1:0] lrx_cr_count;
  output wire lrx_rxack_valid;
  output wire [MRT_SEQ_W-1:0] lrx_rxack_seq;
  output wire lrx_rxack_nak;
  input wire [TIMER_W-1:0] cfg_replay_timeout;
  input wire rply_outstanding;
  input wire rply_progress;
  output reg lrx_timeout;

  // events for mrt_trn and mrt_csr, one cycle after the decision
  output reg lrx_good_flit;
  output reg lrx_progress;
  output reg lrx_nak_sent;
  output reg lrx_err_crc;
  output reg lrx_err_uncorrectable;
  output reg lrx_err_gap;
  output reg lrx_err_no_credit;
  output reg lrx_err_type;
  output reg lrx_err_stack;
  output reg lrx_err_credit;
  output reg lrx_err_nop_seq;
  output reg lrx_duplicate;
  output reg [MRT_HDR_W-1:0] lrx_err_hdr;

  // beat decode
  wire             lrx_flit_beat;
  wire [IDX_W-1:0] lrx_beat_idx;
  wire             lrx_first;
  wire             lrx_close;

  assign lrx_flit_beat = rxeb_rd_valid & ~rxeb_rd_tag[MRT_TAG_SKIP];
  assign lrx_beat_idx  = rxeb_rd_tag[IDX_W-1:0];
  assign lrx_first     = lrx_flit_beat & (lrx_beat_idx == IDX_FIRST);
  assign lrx_close     = lrx_flit_beat & (lrx_beat_idx == IDX_CLOSE);

  // framing
  // lrx_frame_run counts the flit beats 0, 1, 2 seen in order since the last
  // skip beat, closing beat or break, so a closing beat is well formed
  // exactly when it finds the count at 3.
  reg [IDX_W-1:0] lrx_frame_run;
  reg [MRT_HDR_W-1:0] lrx_hdr_held;

  // The beat stream starts wherever the elastic buffer head is when the hop
  // turns active, so closing beats before the first beat 0 of the active
  // period end a flit whose start was drained and are not decided.
  reg lrx_started;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_started <= 1'b0;
    end else if (!lrx_enable) begin
      lrx_started <= 1'b0;
    end else if (lrx_first) begin
      lrx_started <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_frame_run <= {IDX_W{1'b0}};
    end else if (!lrx_enable) begin
      lrx_frame_run <= {IDX_W{1'b0}};
    end else if (rxeb_rd_valid) begin
      if (lrx_first) begin
        lrx_frame_run <= 2'd1;
      end else if (lrx_flit_beat && !lrx_close && (lrx_beat_idx == lrx_frame_run)) begin
        lrx_frame_run <= lrx_frame_run + 1'b1;
      end else begin
        lrx_frame_run <= {IDX_W{1'b0}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_hdr_held <= {MRT_HDR_W{1'b0}};
    end else if (lrx_first) begin
      lrx_hdr_held <= rxeb_rd_data[MRT_HDR_W-1:0];
    end
  end

  // CRC, in step with the verdict
  wire lrx_crc_ok_s2;

  mrt_lrx_crc u_crc (
      .clk          (clk),
      .rst_n        (rst_n),
      .lrx_crc_beat (lrx_flit_beat),
      .lrx_crc_first(lrx_first),
      .lrx_crc_close(lrx_close),
      .lrx_crc_data (rxeb_rd_data),
      .lrx_crc_ok_s2(lrx_crc_ok_s2)
  );

  // closing beat to the decision
  reg                 lrx_close_s1;
  reg                 lrx_formed_s1;
  reg                 lrx_cut_s1;
  reg [MRT_HDR_W-1:0] lrx_hdr_s1;
  reg                 lrx_close_s2;
  reg                 lrx_formed_s2;
  reg                 lrx_cut_s2;
  reg [MRT_HDR_W-1:0] lrx_hdr_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_close_s1  <= 1'b0;
      lrx_formed_s1 <= 1'b0;
      lrx_cut_s1    <= 1'b0;
      lrx_hdr_s1    <= {MRT_HDR_W{1'b0}};
      lrx_close_s2  <= 1'b0;
      lrx_formed_s2 <= 1'b0;
      lrx_cut_s2    <= 1'b0;
      lrx_hdr_s2    <= {MRT_HDR_W{1'b0}};
    end else begin
      lrx_close_s1 <= lrx_close;
      lrx_close_s2 <= lrx_close_s1;
      if (lrx_close) begin
        lrx_formed_s1 <= (lrx_frame_run == IDX_CLOSE);
        lrx_cut_s1    <= ~lrx_started;
        lrx_hdr_s1    <= lrx_hdr_held;
      end
      if (lrx_close_s1) begin
        lrx_formed_s2 <= lrx_formed_s1;
        lrx_cut_s2    <= lrx_cut_s1;
        lrx_hdr_s2    <= lrx_hdr_s1;
      end
    end
  end

  // header fields
  wire [   MRT_HDR_TYPE_W-1:0] lrx_type_s2;
  wire [      MRT_STACK_W-1:0] lrx_stack_s2;
  wire [        MRT_SEQ_W-1:0] lrx_seq_s2;
  wire [        MRT_SEQ_W-1:0] lrx_ack_field_s2;
  wire                         lrx_nak_field_s2;
  wire [      MRT_STACK_W-1:0] lrx_cr_stack_s2;
  wire [MRT_HDR_CRCOUNT_W-1:0] lrx_cr_count_s2;

  assign lrx_type_s2      = lrx_hdr_s2[MRT_HDR_TYPE_LSB+:MRT_HDR_TYPE_W];
  assign lrx_stack_s2     = lrx_hdr_s2[MRT_HDR_STACK_LSB+:MRT_HDR_STACK_W];
  assign lrx_seq_s2       = lrx_hdr_s2[MRT_HDR_SEQ_LSB+:MRT_HDR_SEQ_W];
  assign lrx_ack_field_s2 = lrx_hdr_s2[MRT_HDR_ACK_LSB+:MRT_HDR_ACK_W];
  assign lrx_nak_field_s2 = lrx_hdr_s2[MRT_HDR_NAK_BIT];
  assign lrx_cr_stack_s2  = lrx_hdr_s2[MRT_HDR_CRSTACK_LSB+:MRT_HDR_CRSTACK_W];
  assign lrx_cr_count_s2  = lrx_hdr_s2[MRT_HDR_CRCOUNT_LSB+:MRT_HDR_CRCOUNT_W];

  // per-stack state, padded to four stacks
  reg  [                       MRT_SEQ_W-1:0] lrx_expected;
  wire [MRT_MAX_STACKS*MRT_HDR_CRCOUNT_W-1:0] lrx_cr_held;
  wire [                  MRT_MAX_STACKS-1:0] lrx_credit_ok_all;

  genvar stack;
  generate
    for (stack = 0; stack < MRT_MAX_STACKS; stack = stack + 1) begin : g_stack
      if (stack < NUM_STACKS) begin : g_used
        assign lrx_credit_ok_all[stack] = sfb_credit_ok[stack];
      end else begin : g_unused
        assign lrx_credit_ok_all[stack] = 1'b0;
      end
    end
  endgenerate

  // decision
  wire                         lrx_decide_s2;
  wire                         lrx_good_s2;
  wire                         lrx_known_s2;
  wire                         lrx_nop_s2;
  wire                         lrx_payload_s2;
  wire                         lrx_stack_ok_s2;
  wire [        MRT_SEQ_W-1:0] lrx_dist_s2;
  wire                         lrx_dist_zero_s2;
  wire                         lrx_dist_ahead_s2;
  wire                         lrx_dist_behind_s2;
  wire                         lrx_use_fields_s2;
  wire                         lrx_new_s2;
  wire                         lrx_keep_s2;
  wire                         lrx_malformed_s2;
  wire                         lrx_uncorrectable_s2;
  wire                         lrx_crc_fail_s2;
  wire                         lrx_type_bad_s2;
  wire                         lrx_stack_bad_s2;
  wire                         lrx_gap_s2;
  wire                         lrx_duplicate_s2;
  wire                         lrx_nop_behind_s2;
  wire                         lrx_no_credit_s2;
  wire                         lrx_nak_event_s2;
  wire                         lrx_nak_clear_s2;
  wire                         lrx_cr_stack_ok_s2;
  wire [MRT_HDR_CRCOUNT_W-1:0] lrx_cr_step_s2;
  wire                         lrx_cr_news_s2;
  wire                         lrx_cr_bad_s2;

  assign lrx_decide_s2 = lrx_close_s2 & lrx_enable & ~lrx_cut_s2;
  assign lrx_good_s2 = lrx_formed_s2 & fdec_verdict_valid & fdec_clean & lrx_crc_ok_s2;
  assign lrx_nop_s2 = (lrx_type_s2 == MRT_TYPE_NOP);
  assign lrx_payload_s2 = (lrx_type_s2 == MRT_TYPE_PAYLOAD);
  assign lrx_known_s2 = lrx_nop_s2 | lrx_payload_s2;
  assign lrx_stack_ok_s2 = STACK_LEGAL[lrx_stack_s2];

  assign lrx_dist_s2 = lrx_seq_s2 - lrx_expected;
  assign lrx_dist_zero_s2 = (lrx_dist_s2 == {MRT_SEQ_W{1'b0}});
  assign lrx_dist_behind_s2 = lrx_dist_s2[MRT_SEQ_W-1];
  assign lrx_dist_ahead_s2 = ~lrx_dist_zero_s2 & ~lrx_dist_behind_s2;

  // A payload flit with a legal stack is judged by its sequence number. A
  // NOP needs no stack, and its stack field is not looked at.
  assign lrx_use_fields_s2 = lrx_decide_s2 & lrx_good_s2 & lrx_known_s2;
  assign lrx_new_s2 = lrx_use_fields_s2 & lrx_payload_s2 & lrx_stack_ok_s2 & lrx_dist_zero_s2;
  assign lrx_keep_s2 = lrx_new_s2 & lrx_credit_ok_all[lrx_stack_s2];

  assign lrx_malformed_s2 = lrx_decide_s2 & ~lrx_formed_s2;
  assign lrx_uncorrectable_s2 = lrx_decide_s2 & lrx_formed_s2 & ~(fdec_verdict_valid & fdec_clean);
  assign lrx_crc_fail_s2 = lrx_decide_s2 & lrx_formed_s2 & fdec_verdict_valid & fdec_clean & ~lrx_crc_ok_s2;
  assign lrx_type_bad_s2 = lrx_decide_s2 & lrx_good_s2 & ~lrx_known_s2;
  assign lrx_stack_bad_s2 = lrx_use_fields_s2 & lrx_payload_s2 & ~lrx_stack_ok_s2;
  assign lrx_gap_s2 = lrx_use_fields_s2 & (lrx_nop_s2 | lrx_stack_ok_s2) & lrx_dist_ahead_s2;
  assign lrx_duplicate_s2 = lrx_use_fields_s2 & lrx_payload_s2 & lrx_stack_ok_s2 & lrx_dist_behind_s2;
  assign lrx_nop_behind_s2 = lrx_use_fields_s2 & lrx_nop_s2 & lrx_dist_behind_s2;
  assign lrx_no_credit_s2 = lrx_new_s2 & ~lrx_credit_ok_all[lrx_stack_s2];

  assign lrx_nak_event_s2 = lrx_malformed_s2 | lrx_uncorrectable_s2 | lrx_crc_fail_s2 |
      lrx_type_bad_s2 | lrx_stack_bad_s2 | lrx_gap_s2 | lrx_no_credit_s2;
  assign lrx_nak_clear_s2 = lrx_keep_s2 | (lrx_use_fields_s2 & lrx_nop_s2 & lrx_dist_zero_s2);

  // credit field, taken only when 1 to 127 ahead of the count held
  assign lrx_cr_stack_ok_s2 = STACK_LEGAL[lrx_cr_stack_s2];
  assign lrx_cr_step_s2 = lrx_cr_count_s2 - lrx_cr_held[MRT_HDR_CRCOUNT_W*lrx_cr_stack_s2+:MRT_HDR_CRCOUNT_W];
  assign lrx_cr_news_s2 = lrx_use_fields_s2 & lrx_cr_stack_ok_s2 &
      (lrx_cr_step_s2 != {MRT_HDR_CRCOUNT_W{1'b0}}) & ~lrx_cr_step_s2[MRT_HDR_CRCOUNT_W-1];
  assign lrx_cr_bad_s2 = lrx_use_fields_s2 & (~lrx_cr_stack_ok_s2 | lrx_cr_step_s2[MRT_HDR_CRCOUNT_W-1]);

  // decision outputs, in the verdict cycle
  assign lrx_commit_valid = lrx_close_s2;
  assign lrx_commit_keep = lrx_keep_s2;
  assign lrx_commit_stack = lrx_stack_s2;

  assign lrx_rxack_valid = lrx_use_fields_s2;
  assign lrx_rxack_seq = lrx_ack_field_s2;
  assign lrx_rxack_nak = lrx_nak_field_s2;

  assign lrx_cr_valid = lrx_cr_news_s2;
  assign lrx_cr_stack = lrx_cr_stack_s2;
  assign lrx_cr_count = lrx_cr_count_s2;

  // expected sequence number and ACK
  // The ACK moves one flit per sfb_commit_done and never past E-1, so a
  // stray done after lrx_clear cannot acknowledge a flit not yet received.
  wire lrx_ack_step;

  assign lrx_ack_step = sfb_commit_done & ((lrx_ack_seq + 1'b1 != lrx_expected) | lrx_keep_s2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_expected <= {MRT_SEQ_W{1'b0}};
      lrx_ack_seq  <= ACK_AFTER_CLEAR;
    end else if (lrx_clear) begin
      lrx_expected <= {MRT_SEQ_W{1'b0}};
      lrx_ack_seq  <= ACK_AFTER_CLEAR;
    end else begin
      if (lrx_keep_s2) lrx_expected <= lrx_expected + 1'b1;
      if (lrx_ack_step) lrx_ack_seq <= lrx_ack_seq + 1'b1;
    end
  end

  // credit counts held
  generate
    for (stack = 0; stack < MRT_MAX_STACKS; stack = stack + 1) begin : g_cr
      if (stack < NUM_STACKS) begin : g_used
        reg [MRT_HDR_CRCOUNT_W-1:0] lrx_cr_count_held;
        wire lrx_cr_take;

        assign lrx_cr_take = lrx_cr_news_s2 & (lrx_cr_stack_s2 == stack);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            lrx_cr_count_held <= {MRT_HDR_CRCOUNT_W{1'b0}};
          end else if (lrx_clear) begin
            lrx_cr_count_held <= {MRT_HDR_CRCOUNT_W{1'b0}};
          end else if (lrx_cr_take) begin
            lrx_cr_count_held <= lrx_cr_count_s2;
          end
        end

        assign lrx_cr_held[MRT_HDR_CRCOUNT_W*stack+:MRT_HDR_CRCOUNT_W] = lrx_cr_count_held;
      end else begin : g_unused
        assign lrx_cr_held[MRT_HDR_CRCOUNT_W*stack+:MRT_HDR_CRCOUNT_W] = {MRT_HDR_CRCOUNT_W{1'b0}};
      end
    end
  endgenerate

  // NAK
  // The request stays up until a header with nak = 1 has gone out, even if
  // the NAK state clears first, because txs may already have built it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_nak_state <= 1'b0;
      lrx_nak_req   <= 1'b0;
    end else if (lrx_clear) begin
      lrx_nak_state <= 1'b0;
      lrx_nak_req   <= 1'b0;
    end else begin
      if (lrx_nak_clear_s2) begin
        lrx_nak_state <= 1'b0;
      end else if (lrx_nak_event_s2) begin
        lrx_nak_state <= 1'b1;
      end
      lrx_nak_req <= (lrx_nak_event_s2 & ~lrx_nak_state) | (lrx_nak_req & ~txs_nak_sent);
    end
  end

  // events
  wire lrx_any_error_s2;

  assign lrx_any_error_s2 = lrx_uncorrectable_s2 | lrx_crc_fail_s2 | lrx_gap_s2 |
      lrx_no_credit_s2 | lrx_type_bad_s2 | lrx_stack_bad_s2 | lrx_cr_bad_s2 | lrx_nop_behind_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_good_flit         <= 1'b0;
      lrx_progress          <= 1'b0;
      lrx_nak_sent          <= 1'b0;
      lrx_err_crc           <= 1'b0;
      lrx_err_uncorrectable <= 1'b0;
      lrx_err_gap           <= 1'b0;
      lrx_err_no_credit     <= 1'b0;
      lrx_err_type          <= 1'b0;
      lrx_err_stack         <= 1'b0;
      lrx_err_credit        <= 1'b0;
      lrx_err_nop_seq       <= 1'b0;
      lrx_duplicate         <= 1'b0;
      lrx_err_hdr           <= {MRT_HDR_W{1'b0}};
    end else begin
      lrx_good_flit         <= lrx_use_fields_s2;
      lrx_progress          <= lrx_keep_s2;
      lrx_nak_sent          <= txs_nak_sent;
      lrx_err_crc           <= lrx_crc_fail_s2;
      lrx_err_uncorrectable <= lrx_uncorrectable_s2;
      lrx_err_gap           <= lrx_gap_s2;
      lrx_err_no_credit     <= lrx_no_credit_s2;
      lrx_err_type          <= lrx_type_bad_s2;
      lrx_err_stack         <= lrx_stack_bad_s2;
      lrx_err_credit        <= lrx_cr_bad_s2;
      lrx_err_nop_seq       <= lrx_nop_behind_s2;
      lrx_duplicate         <= lrx_duplicate_s2;
      if (lrx_any_error_s2 | lrx_duplicate_s2) lrx_err_hdr <= lrx_hdr_s2;
    end
  end

  // replay timer
  // The limit is registered, so a new REPLAY_TIMEOUT applies one cycle late.
  reg  [TIMER_W-1:0] lrx_timer_limit;
  reg  [TIMER_W-1:0] lrx_timer_count;
  wire               lrx_timer_run;
  wire               lrx_timer_expire;

  assign lrx_timer_run = lrx_enable & rply_outstanding & ~rply_progress & ~lrx_clear;
  assign lrx_timer_expire = lrx_timer_run & (lrx_timer_count >= lrx_timer_limit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_timer_limit <= {TIMER_W{1'b0}};
      lrx_timer_count <= {TIMER_W{1'b0}};
      lrx_timeout     <= 1'b0;
    end else begin
      lrx_timer_limit <= (cfg_replay_timeout == {TIMER_W{1'b0}}) ? {TIMER_W{1'b0}} :
          cfg_replay_timeout - 1'b1;
      lrx_timeout <= lrx_timer_expire;
      if (!lrx_timer_run || lrx_timer_expire) begin
        lrx_timer_count <= {TIMER_W{1'b0}};
      end else begin
        lrx_timer_count <= lrx_timer_count + 1'b1;
      end
    end
  end

endmodule
