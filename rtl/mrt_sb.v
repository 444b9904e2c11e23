// Sideband message transport of one port. Client messages are taken round
// robin into a four-entry window, numbered modulo 16 and sent with go-back-N
// retry on SB_NAK or after 2,048 cycles without an acknowledgment. Received
// messages are accepted strictly in sequence, delivered to the client that owns
// the opcode and answered with SB_ACK or SB_NAK. Acknowledgments alternate with
// data messages whenever both are waiting, so neither direction can starve the
// other's window. After reset the port only exchanges SB_SYNC until its request
// is answered, and a request from the neighbor restarts our numbering at the
// oldest unacknowledged message.
module mrt_sb (
    clk,
    rst_n,
    sb_tx_clk,
    sb_tx_data,
    sb_rx_clk,
    sb_rx_data,
    trn_sb_tx_valid,
    trn_sb_tx_msg,
    sb_trn_tx_ready,
    sb_trn_rx_valid,
    sb_trn_rx_msg,
    csr_sb_tx_valid,
    csr_sb_tx_msg,
    sb_csr_tx_ready,
    sb_csr_rx_valid,
    sb_csr_rx_msg,
    fwd_sb_tx_valid,
    fwd_sb_tx_msg,
    sb_fwd_tx_ready,
    sb_fwd_rx_valid,
    sb_fwd_rx_msg,
    fwd_sb_rx_ready,
    sb_err
);

  // only part of the shared definitions is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mrt_sb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CLIENTS = 3;
  localparam CLIENT_W = 2;
  localparam [CLIENT_W-1:0] CLIENT_TRN = 2'd0;
  localparam [CLIENT_W-1:0] CLIENT_CSR = 2'd1;
  localparam [CLIENT_W-1:0] CLIENT_FWD = 2'd2;
  localparam [MRT_SB_SEQ_W-1:0] WINDOW = MRT_SB_WINDOW;
  localparam integer RETRY_LAST_INDEX = MRT_SB_RETRY_CYCLES - 1;
  localparam [MRT_SB_RETRY_W-1:0] RETRY_LAST = RETRY_LAST_INDEX[MRT_SB_RETRY_W-1:0];

  input wire clk;
  input wire rst_n;
  // wires
  output wire sb_tx_clk;
  output wire sb_tx_data;
  input wire sb_rx_clk;
  input wire sb_rx_data;
  // mrt_trn client
  input wire trn_sb_tx_valid;
  input wire [MRT_SB_CLIENT_W-1:0] trn_sb_tx_msg;
  output wire sb_trn_tx_ready;
  output reg sb_trn_rx_valid;
  output wire [MRT_SB_CLIENT_W-1:0] sb_trn_rx_msg;
  // mrt_csr client
  input wire csr_sb_tx_valid;
  input wire [MRT_SB_CLIENT_W-1:0] csr_sb_tx_msg;
  output wire sb_csr_tx_ready;
  output reg sb_csr_rx_valid;
  output wire [MRT_SB_CLIENT_W-1:0] sb_csr_rx_msg;
  // other port's mrt_sb
  input wire fwd_sb_tx_valid;
  input wire [MRT_SB_CLIENT_W-1:0] fwd_sb_tx_msg;
  output wire sb_fwd_tx_ready;
  output reg sb_fwd_rx_valid;
  output reg [MRT_SB_CLIENT_W-1:0] sb_fwd_rx_msg;
  input wire fwd_sb_rx_ready;
  // reserved opcode or CRC failure received
  output reg sb_err;

  // ---------------------------------------------------------------------
  // client arbitration into the window
  // ---------------------------------------------------------------------
  reg                        sb_sync_wait;
  reg  [   MRT_SB_SEQ_W-1:0] sb_tx_base;
  reg  [   MRT_SB_SEQ_W-1:0] sb_tx_next;
  reg  [   MRT_SB_SEQ_W-1:0] sb_tx_send;
  reg  [       CLIENT_W-1:0] sb_rr_last;
  reg  [MRT_SB_CLIENT_W-1:0] sb_window       [0:MRT_SB_WINDOW-1];

  wire [   MRT_SB_SEQ_W-1:0] sb_tx_count;
  wire [   MRT_SB_SEQ_W-1:0] sb_tx_sent;
  wire [        CLIENTS-1:0] sb_client_valid;
  reg  [        CLIENTS-1:0] sb_client_grant;
  reg  [MRT_SB_CLIENT_W-1:0] sb_client_msg;
  wire                       sb_window_take;

  assign sb_tx_count = sb_tx_next - sb_tx_base;
  assign sb_tx_sent = sb_tx_send - sb_tx_base;
  assign sb_client_valid = {fwd_sb_tx_valid, csr_sb_tx_valid, trn_sb_tx_valid};

  // round robin, starting after the client served last
  always @(*) begin
    sb_client_grant = {CLIENTS{1'b0}};
    case (sb_rr_last)
      CLIENT_TRN: begin
        if (sb_client_valid[CLIENT_CSR]) sb_client_grant[CLIENT_CSR] = 1'b1;
        else if (sb_client_valid[CLIENT_FWD]) sb_client_grant[CLIENT_FWD] = 1'b1;
        else if (sb_client_valid[CLIENT_TRN]) sb_client_grant[CLIENT_TRN] = 1'b1;
      end
      CLIENT_CSR: begin
        if (sb_client_valid[CLIENT_FWD]) sb_client_grant[CLIENT_FWD] = 1'b1;
        else if (sb_client_valid[CLIENT_TRN]) sb_client_grant[CLIENT_TRN] = 1'b1;
        else if (sb_client_valid[CLIENT_CSR]) sb_client_grant[CLIENT_CSR] = 1'b1;
      end
      default: begin
        if (sb_client_valid[CLIENT_TRN]) sb_client_grant[CLIENT_TRN] = 1'b1;
        else if (sb_client_valid[CLIENT_CSR]) sb_client_grant[CLIENT_CSR] = 1'b1;
        else if (sb_client_valid[CLIENT_FWD]) sb_client_grant[CLIENT_FWD] = 1'b1;
      end
    endcase
  end

  always @(*) begin
    case (1'b1)
      sb_client_grant[CLIENT_CSR]: sb_client_msg = csr_sb_tx_msg;
      sb_client_grant[CLIENT_FWD]: sb_client_msg = fwd_sb_tx_msg;
      default: sb_client_msg = trn_sb_tx_msg;
    endcase
  end

  assign sb_window_take  = (|sb_client_valid) && (sb_tx_count != WINDOW) && !sb_sync_wait;
  assign sb_trn_tx_ready = sb_window_take && sb_client_grant[CLIENT_TRN];
  assign sb_csr_tx_ready = sb_window_take && sb_client_grant[CLIENT_CSR];
  assign sb_fwd_tx_ready = sb_window_take && sb_client_grant[CLIENT_FWD];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_rr_last <= CLIENT_FWD;
    end else if (sb_window_take) begin
      case (1'b1)
        sb_client_grant[CLIENT_CSR]: sb_rr_last <= CLIENT_CSR;
        sb_client_grant[CLIENT_FWD]: sb_rr_last <= CLIENT_FWD;
        default: sb_rr_last <= CLIENT_TRN;
      endcase
    end
  end

  // window slots are indexed by the low bits of the sequence number
  always @(posedge clk) begin
    if (sb_window_take) begin
      sb_window[sb_tx_next[1:0]] <= sb_client_msg;
    end
  end

  // ---------------------------------------------------------------------
  // receive path
  // ---------------------------------------------------------------------
  wire                           sb_rx_msg_valid;
  wire [MRT_SB_PAYLOAD_BITS-1:0] sb_rx_payload;
  wire                           sb_rx_crc_ok;

  mrt_sb_rxphy u_rxphy (
      .clk        (clk),
      .rst_n      (rst_n),
      .sb_rx_clk  (sb_rx_clk),
      .sb_rx_data (sb_rx_data),
      .msg_valid  (sb_rx_msg_valid),
      .msg_payload(sb_rx_payload),
      .msg_crc_ok (sb_rx_crc_ok)
  );

  wire [    MRT_SB_OP_W-1:0] sb_rx_op;
  wire [   MRT_SB_SEQ_W-1:0] sb_rx_seq;
  wire [   MRT_SB_SEQ_W-1:0] sb_rx_ack_field;
  wire [MRT_SB_CLIENT_W-1:0] sb_rx_client_msg;
  wire                       sb_rx_good;
  wire                       sb_rx_is_ack;
  wire                       sb_rx_is_nak;
  wire                       sb_rx_is_sync;
  wire                       sb_rx_sync_request;
  wire                       sb_rx_sync_reply;
  wire                       sb_rx_is_data;
  wire                       sb_rx_to_trn;
  wire                       sb_rx_to_csr;
  wire                       sb_rx_to_fwd;
  wire                       sb_rx_reserved;
  wire                       sb_rx_fwd_blocked;
  wire                       sb_rx_accept;
  reg  [   MRT_SB_SEQ_W-1:0] sb_rx_expected;
  reg  [MRT_SB_CLIENT_W-1:0] sb_rx_deliver_msg;

  assign sb_rx_op = sb_rx_payload[MRT_SB_OP_LSB+:MRT_SB_OP_W];
  assign sb_rx_seq = sb_rx_payload[MRT_SB_SEQ_LSB+:MRT_SB_SEQ_W];
  assign sb_rx_ack_field = sb_rx_payload[MRT_SB_BODY_LSB+MRT_SB_ACKSEQ_LSB+:MRT_SB_SEQ_W];
  assign sb_rx_client_msg = {sb_rx_payload[MRT_SB_BODY_LSB+:MRT_SB_BODY_W], sb_rx_op};

  assign sb_rx_good = sb_rx_msg_valid && sb_rx_crc_ok;
  assign sb_rx_is_ack = sb_rx_good && (sb_rx_op == MRT_SB_OP_ACK);
  assign sb_rx_is_nak = sb_rx_good && (sb_rx_op == MRT_SB_OP_NAK);
  assign sb_rx_is_sync = sb_rx_good && (sb_rx_op == MRT_SB_OP_SYNC);
  assign sb_rx_sync_reply = sb_rx_is_sync && sb_rx_payload[MRT_SB_BODY_LSB+MRT_SB_SYNC_REPLY_BIT];
  assign sb_rx_sync_request = sb_rx_is_sync && !sb_rx_sync_reply;
  assign sb_rx_is_data = sb_rx_good && !sb_rx_is_ack && !sb_rx_is_nak && !sb_rx_is_sync;

  assign sb_rx_to_trn = (sb_rx_op == MRT_SB_OP_TRN) || (sb_rx_op == MRT_SB_OP_LP);
  assign sb_rx_to_csr = (sb_rx_op == MRT_SB_OP_REG_RD) || (sb_rx_op == MRT_SB_OP_REG_WR) ||
      (sb_rx_op == MRT_SB_OP_REG_CPL) || (sb_rx_op == MRT_SB_OP_ERR_RPT) ||
      (sb_rx_op == MRT_SB_OP_IRQ);
  assign sb_rx_to_fwd = (sb_rx_op == MRT_SB_OP_FWD);
  assign sb_rx_reserved = (sb_rx_op >= MRT_SB_OP_FIRST_RSVD);

  // a FWD message that finds the hold register full is not accepted, so its
  // sender retries it after the acknowledgment timeout
  assign sb_rx_fwd_blocked = sb_rx_to_fwd && sb_fwd_rx_valid && !fwd_sb_rx_ready;

  // While we wait for our reply the neighbor may still be sending with its old
  // numbers, and a message taken now could come again after it renumbers.
  assign sb_rx_accept = sb_rx_is_data && (sb_rx_seq == sb_rx_expected) && !sb_rx_fwd_blocked &&
      !sb_sync_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_rx_expected  <= 4'd0;
      sb_trn_rx_valid <= 1'b0;
      sb_csr_rx_valid <= 1'b0;
      sb_fwd_rx_valid <= 1'b0;
      sb_err          <= 1'b0;
    end else begin
      if (sb_rx_is_sync) begin
        sb_rx_expected <= 4'd0;
      end else if (sb_rx_accept) begin
        sb_rx_expected <= sb_rx_expected + 4'd1;
      end
      sb_trn_rx_valid <= sb_rx_accept && sb_rx_to_trn;
      sb_csr_rx_valid <= sb_rx_accept && sb_rx_to_csr;
      if (sb_rx_accept && sb_rx_to_fwd) begin
        sb_fwd_rx_valid <= 1'b1;
      end else if (fwd_sb_rx_ready) begin
        sb_fwd_rx_valid <= 1'b0;
      end
      sb_err <= (sb_rx_msg_valid && !sb_rx_crc_ok) || (sb_rx_accept && sb_rx_reserved);
    end
  end

  always @(posedge clk) begin
    if (sb_rx_accept) begin
      sb_rx_deliver_msg <= sb_rx_client_msg;
    end
    if (sb_rx_accept && sb_rx_to_fwd) begin
      sb_fwd_rx_msg <= sb_rx_client_msg;
    end
  end

  assign sb_trn_rx_msg = sb_rx_deliver_msg;
  assign sb_csr_rx_msg = sb_rx_deliver_msg;

  // ---------------------------------------------------------------------
  // acknowledgment owed to the neighbor
  // ---------------------------------------------------------------------
  reg                     sb_ctl_owed;
  reg                     sb_ctl_nak;
  reg  [MRT_SB_SEQ_W-1:0] sb_ctl_seq;
  wire                    sb_ctl_load;

  // A NAK already owed survives a later message that is not accepted, so the
  // neighbor still hears about the gap. Nothing is owed while we wait for our
  // reply, and an SB_SYNC drops what is owed, because the neighbor would read
  // an old number against its new window.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_ctl_owed <= 1'b0;
      sb_ctl_nak  <= 1'b0;
      sb_ctl_seq  <= 4'd0;
    end else if (sb_sync_wait || sb_rx_is_sync) begin
      sb_ctl_owed <= 1'b0;
      sb_ctl_nak  <= 1'b0;
    end else if (sb_rx_msg_valid && !sb_rx_crc_ok) begin
      sb_ctl_owed <= 1'b1;
      sb_ctl_nak  <= 1'b1;
      sb_ctl_seq  <= sb_rx_expected;
    end else if (sb_rx_accept) begin
      sb_ctl_owed <= 1'b1;
      sb_ctl_nak  <= 1'b0;
      sb_ctl_seq  <= sb_rx_expected;
    end else if (sb_rx_is_data) begin
      sb_ctl_owed <= 1'b1;
      if (!(sb_ctl_owed && sb_ctl_nak)) begin
        sb_ctl_nak <= 1'b0;
        sb_ctl_seq <= sb_rx_expected - 4'd1;
      end
    end else if (sb_ctl_load) begin
      sb_ctl_owed <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // acknowledgments received, retry timer, send pointer
  // ---------------------------------------------------------------------
  reg  [MRT_SB_RETRY_W-1:0] sb_retry_timer;
  reg  [  MRT_SB_SEQ_W-1:0] sb_seq_offset;
  wire [  MRT_SB_SEQ_W-1:0] sb_rx_ack_seq;
  wire [  MRT_SB_SEQ_W-1:0] sb_ack_advance;
  wire                      sb_ack_in_window;
  wire                      sb_ack_frees;
  wire [  MRT_SB_SEQ_W-1:0] sb_tx_base_acked;
  wire                      sb_nak_goback;
  wire                      sb_retry_expired;
  wire                      sb_data_load;
  wire                      sb_tx_goback;
  wire                      sb_sync_repeat;
  wire                      sb_sync_request_load;

  // Pointers run on unchanged after a renumbering. Wire numbers are the
  // pointers less sb_seq_offset, which is the pointer of our message 0.
  assign sb_rx_ack_seq = sb_rx_ack_field + sb_seq_offset;
  assign sb_ack_advance = sb_rx_is_nak ? (sb_rx_ack_seq - sb_tx_base) :
      (sb_rx_ack_seq + 4'd1 - sb_tx_base);
  assign sb_ack_in_window = (sb_rx_is_ack || sb_rx_is_nak) && !sb_sync_wait &&
      (sb_ack_advance <= sb_tx_count);
  assign sb_ack_frees = sb_ack_in_window && (sb_ack_advance != 4'd0);
  assign sb_tx_base_acked = sb_tx_base + sb_ack_advance;
  assign sb_nak_goback = sb_ack_in_window && sb_rx_is_nak;
  assign sb_retry_expired = (sb_tx_count != 4'd0) && (sb_retry_timer == RETRY_LAST) &&
      !sb_ack_frees && !sb_nak_goback && !sb_rx_sync_request;
  assign sb_tx_goback = sb_nak_goback || sb_retry_expired || sb_rx_sync_request;
  assign sb_sync_repeat = sb_sync_wait && (sb_retry_timer == RETRY_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_tx_base    <= 4'd0;
      sb_tx_next    <= 4'd0;
      sb_tx_send    <= 4'd0;
      sb_seq_offset <= 4'd0;
    end else begin
      if (sb_rx_sync_request) begin
        sb_seq_offset <= sb_tx_base;
      end
      if (sb_ack_in_window) begin
        sb_tx_base <= sb_tx_base_acked;
      end
      if (sb_window_take) begin
        sb_tx_next <= sb_tx_next + 4'd1;
      end
      if (sb_nak_goback) begin
        sb_tx_send <= sb_rx_ack_seq;
      end else if (sb_retry_expired || sb_rx_sync_request) begin
        sb_tx_send <= sb_tx_base;
      end else if (sb_ack_in_window && (sb_ack_advance > sb_tx_sent)) begin
        sb_tx_send <= sb_tx_base_acked;
      end else if (sb_data_load) begin
        sb_tx_send <= sb_tx_send + 4'd1;
      end
    end
  end

  // while we wait, the same timer paces our SB_SYNC requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_retry_timer <= {MRT_SB_RETRY_W{1'b0}};
    end else if (sb_sync_wait) begin
      if (sb_sync_request_load) begin
        sb_retry_timer <= {MRT_SB_RETRY_W{1'b0}};
      end else begin
        sb_retry_timer <= sb_retry_timer + 1'b1;
      end
    end else if (sb_ack_frees || sb_tx_goback || (sb_tx_count == 4'd0)) begin
      sb_retry_timer <= {MRT_SB_RETRY_W{1'b0}};
    end else begin
      sb_retry_timer <= sb_retry_timer + 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // SB_SYNC requests and replies
  // ---------------------------------------------------------------------
  reg  sb_sync_request_owed;
  reg  sb_sync_reply_owed;
  wire sb_sync_owed;
  wire sb_sync_load;
  wire sb_sync_reply_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_sync_wait         <= 1'b1;
      sb_sync_request_owed <= 1'b1;
    end else if (sb_rx_sync_reply) begin
      sb_sync_wait         <= 1'b0;
      sb_sync_request_owed <= 1'b0;
    end else if (sb_sync_request_load) begin
      sb_sync_request_owed <= 1'b0;
    end else if (sb_sync_repeat) begin
      sb_sync_request_owed <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_sync_reply_owed <= 1'b0;
    end else if (sb_rx_sync_request) begin
      sb_sync_reply_owed <= 1'b1;
    end else if (sb_sync_reply_load) begin
      sb_sync_reply_owed <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // message choice and transmitter
  // ---------------------------------------------------------------------
  reg                            sb_last_was_ctl;
  wire                           sb_data_waiting;
  wire                           sb_pick_ctl;
  wire                           sb_phy_ready;
  wire [    MRT_SB_CLIENT_W-1:0] sb_send_msg;
  wire [       MRT_SB_SEQ_W-1:0] sb_send_seq;
  wire [MRT_SB_PAYLOAD_BITS-1:0] sb_data_payload;
  wire [MRT_SB_PAYLOAD_BITS-1:0] sb_ctl_payload;
  wire [MRT_SB_PAYLOAD_BITS-1:0] sb_sync_payload;
  wire [MRT_SB_PAYLOAD_BITS-1:0] sb_load_payload;

  // SB_SYNC goes first, so a reply always leads the messages it renumbered
  assign sb_sync_owed = sb_sync_reply_owed || sb_sync_request_owed;
  assign sb_sync_load = sb_phy_ready && sb_sync_owed;
  assign sb_sync_reply_load = sb_sync_load && sb_sync_reply_owed;
  assign sb_sync_request_load = sb_sync_load && !sb_sync_reply_owed;

  assign sb_data_waiting = (sb_tx_send != sb_tx_next);
  assign sb_pick_ctl = sb_ctl_owed && (!sb_data_waiting || !sb_last_was_ctl);
  assign sb_ctl_load = sb_phy_ready && !sb_sync_owed && !sb_sync_wait && sb_pick_ctl;
  assign sb_data_load = sb_phy_ready && !sb_sync_owed && !sb_sync_wait && !sb_pick_ctl &&
      sb_data_waiting;

  assign sb_send_msg = sb_window[sb_tx_send[1:0]];
  assign sb_send_seq = sb_tx_send - sb_seq_offset;
  assign sb_data_payload = {
    sb_send_msg[MRT_SB_CLIENT_BODY_LSB+:MRT_SB_BODY_W], sb_send_seq, sb_send_msg[MRT_SB_OP_W-1:0]
  };
  assign sb_ctl_payload = {
    {(MRT_SB_BODY_W - MRT_SB_SEQ_W) {1'b0}},
    sb_ctl_seq,
    4'd0,
    sb_ctl_nak ? MRT_SB_OP_NAK : MRT_SB_OP_ACK
  };
  assign sb_sync_payload = {
    {(MRT_SB_BODY_W - 1) {1'b0}}, sb_sync_reply_owed, {MRT_SB_SEQ_W{1'b0}}, MRT_SB_OP_SYNC
  };
  assign sb_load_payload = sb_sync_owed ? sb_sync_payload :
      (sb_pick_ctl ? sb_ctl_payload : sb_data_payload);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_last_was_ctl <= 1'b0;
    end else if (sb_ctl_load) begin
      sb_last_was_ctl <= 1'b1;
    end else if (sb_data_load) begin
      sb_last_was_ctl <= 1'b0;
    end
  end

  mrt_sb_txphy u_txphy (
      .clk         (clk),
      .rst_n       (rst_n),
      .load_valid  (sb_sync_load || sb_ctl_load || sb_data_load),
      .load_payload(sb_load_payload),
      .load_ready  (sb_phy_ready),
      .sb_tx_clk   (sb_tx_clk),
      .sb_tx_data  (sb_tx_data)
  );

endmodule
