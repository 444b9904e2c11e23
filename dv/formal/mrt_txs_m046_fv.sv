// Mutant row M046 of mrt_txs against the unit, by a shadow of the row's register.
module mrt_txs_m046_fv #(
    parameter NUM_STACKS = 4,
    parameter SFB_DEPTH  = 64
) (
    input wire clk,
    input wire rst_in_n,
    input wire txs_enable,
    input wire txs_clear,
    input wire txs_width8,
    input wire [12:0] cfg_skip_interval,
    input wire [NUM_STACKS*8-1:0] cfg_drr_quantum,
    input wire [7:0] lrx_ack_seq,
    input wire lrx_nak_req,
    input wire lrx_cr_valid,
    input wire [1:0] lrx_cr_stack,
    input wire [7:0] lrx_cr_count,
    input wire lrx_rxack_valid,
    input wire lrx_rxack_nak,
    input wire lrx_timeout,
    input wire [NUM_STACKS*8-1:0] txs_cr_count,
    input wire cfg_ct_en,
    input wire trn_nbr_null_ok,
    input wire lrx_hold_valid,
    input wire [1:0] lrx_hold_stack,
    input wire [NUM_STACKS-1:0] sfb_q_valid,
    input wire [NUM_STACKS*$clog2(SFB_DEPTH)-1:0] sfb_q_head,
    input wire sfb_rd_ready,
    input wire sfb_rd_valid,
    input wire [1:0] sfb_rd_idx,
    input wire [511:0] sfb_rd_data,
    input wire sfb_ct_valid,
    input wire sfb_ct_first,
    input wire sfb_ct_decided,
    input wire sfb_ct_clean,
    input wire [$clog2(SFB_DEPTH)-1:0] sfb_ct_entry,
    input wire [7:0] rply_next_seq,
    input wire rply_full,
    input wire rply_replay_valid,
    input wire [$clog2(SFB_DEPTH)-1:0] rply_replay_entry,
    input wire [1:0] rply_replay_stack,
    input wire [7:0] rply_replay_seq,
    input wire rply_replay_start,
    input wire ftx_beat_ready
);

  // reset in the first cycle, free after
  reg  started;
  wire rst_n = started & rst_in_n;

  initial started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  mrt_txs #(
      .NUM_STACKS(NUM_STACKS),
      .SFB_DEPTH (SFB_DEPTH)
  ) u_txs (
      .clk              (clk),
      .rst_n            (rst_n),
      .txs_enable       (txs_enable),
      .txs_clear        (txs_clear),
      .txs_width8       (txs_width8),
      .cfg_skip_interval(cfg_skip_interval),
      .cfg_drr_quantum  (cfg_drr_quantum),
      .lrx_ack_seq      (lrx_ack_seq),
      .lrx_nak_req      (lrx_nak_req),
      .txs_nak_sent     (),
      .lrx_cr_valid     (lrx_cr_valid),
      .lrx_cr_stack     (lrx_cr_stack),
      .lrx_cr_count     (lrx_cr_count),
      .lrx_rxack_valid  (lrx_rxack_valid),
      .lrx_rxack_nak    (lrx_rxack_nak),
      .lrx_timeout      (lrx_timeout),
      .txs_cr_count     (txs_cr_count),
      .cfg_ct_en        (cfg_ct_en),
      .trn_nbr_null_ok  (trn_nbr_null_ok),
      .lrx_hold_valid   (lrx_hold_valid),
      .lrx_hold_stack   (lrx_hold_stack),
      .sfb_q_valid      (sfb_q_valid),
      .sfb_q_head       (sfb_q_head),
      .txs_q_pop        (),
      .txs_q_stack      (),
      .txs_rd_valid     (),
      .txs_rd_entry     (),
      .sfb_rd_ready     (sfb_rd_ready),
      .sfb_rd_valid     (sfb_rd_valid),
      .sfb_rd_idx       (sfb_rd_idx),
      .sfb_rd_data      (sfb_rd_data),
      .txs_ct_want      (),
      .txs_ct_good      (),
      .sfb_ct_valid     (sfb_ct_valid),
      .sfb_ct_first     (sfb_ct_first),
      .sfb_ct_decided   (sfb_ct_decided),
      .sfb_ct_clean     (sfb_ct_clean),
      .sfb_ct_entry     (sfb_ct_entry),
      .txs_push_valid   (),
      .txs_push_entry   (),
      .txs_push_stack   (),
      .rply_next_seq    (rply_next_seq),
      .rply_full        (rply_full),
      .rply_replay_valid(rply_replay_valid),
      .rply_replay_entry(rply_replay_entry),
      .rply_replay_stack(rply_replay_stack),
      .rply_replay_seq  (rply_replay_seq),
      .txs_replay_pop   (),
      .rply_replay_start(rply_replay_start),
      .txs_rewind       (),
      .ftx_beat_ready   (ftx_beat_ready),
      .txs_beat_kind    (),
      .txs_beat_idx     (),
      .txs_beat_data    (),
      .txs_ev_flit      (),
      .txs_ev_nop       (),
      .txs_ev_replay    (),
      .txs_ev_ct_good   (),
      .txs_ev_ct_null   ()
  );

  // The row sets txs_ct_sent_q to all ones when a stream enters. We keep that
  // register beside a copy of the real one, so a change to the unit's write
  // rule fails the check instead of leaving a stale proof.
  reg  [2:0] unit_sent_q;
  reg  [2:0] row_sent_q;
  wire       enter = u_txs.txs_ct_enter;
  wire       start_load = u_txs.txs_ct_start_load;
  wire       beat_load = u_txs.txs_ct_beat_load;
  wire [1:0] load_idx = u_txs.txs_load_idx;
  wire [3:0] have = u_txs.txs_ct_have;
  wire       data_ok = u_txs.txs_ct_data_ok;
  wire [2:0] loaded = u_txs.txs_ct_loaded_q;
  wire [2:0] sent = u_txs.txs_ct_sent_q;
  wire       last = u_txs.txs_ct_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_sent_q <= 3'b000;
      row_sent_q  <= 3'b000;
    end else if (enter) begin
      unit_sent_q <= 3'b000;
      row_sent_q  <= 3'b111;
    end else if (start_load) begin
      unit_sent_q[0] <= have[0];
      row_sent_q[0]  <= have[0];
    end else if (beat_load && (load_idx != 2'd3)) begin
      unit_sent_q[load_idx] <= data_ok;
      row_sent_q[load_idx]  <= data_ok;
    end
  end

  // the two places txs_ct_sent_q is read, the first through the intact term
  // of the verdict, which the events of the last cycle then qualify
  wire       pass_real = u_txs.sfb_ct_decided & u_txs.sfb_ct_clean & (&sent) & u_txs.txs_ct_last_data_q &
      ~u_txs.txs_ct_abort_q;
  wire       pass_row = u_txs.sfb_ct_decided & u_txs.sfb_ct_clean & (&row_sent_q) &
      u_txs.txs_ct_last_data_q & ~u_txs.txs_ct_abort_q;
  wire [2:0] used_row = (loaded & row_sent_q) | (~loaded & have[2:0]);

  always @(*) begin
    if (rst_n) begin
      assert (unit_sent_q == sent);
      assert (pass_real == u_txs.txs_ct_intact);
      assert (!last || (pass_row == pass_real));
      assert (used_row == u_txs.txs_ct_used[2:0]);
    end
  end

endmodule
