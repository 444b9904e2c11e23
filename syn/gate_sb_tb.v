// Gate-level mrt_sb pair, back to back, from X through reset and traffic
`timescale 1ns / 1ps

module mrt_gate_sb_tb;

  localparam MSG_W = 52;
  localparam CLIENTS = 3;
  localparam MESSAGES = 8;
  localparam RESET_CYCLES = 16;
  localparam CYCLE_LIMIT = 200000;
  localparam [3:0] OP_REG_WR = 4'h3;
  localparam [3:0] OP_TRN = 4'h5;
  localparam [3:0] OP_FWD = 4'h7;

  reg clk;
  reg rst_n;
  integer cycle;
  integer errors;

  initial begin
    clk = 1'b0;
    forever #1.111 clk = ~clk;
  end

  // wires between the two sides
  wire a_sb_tx_clk;
  wire a_sb_tx_data;
  wire b_sb_tx_clk;
  wire b_sb_tx_data;

  // client ports, side a in the low half, trn, csr, fwd from bit 0 up
  reg  [2*CLIENTS-1:0] tx_valid;
  reg  [2*CLIENTS*MSG_W-1:0] tx_msg;
  wire [2*CLIENTS-1:0] tx_ready;
  wire [2*CLIENTS-1:0] rx_valid;
  wire [2*CLIENTS*MSG_W-1:0] rx_msg;
  wire [1:0] sb_err;

  mrt_sb u_a (
      .clk            (clk),
      .rst_n          (rst_n),
      .sb_tx_clk      (a_sb_tx_clk),
      .sb_tx_data     (a_sb_tx_data),
      .sb_rx_clk      (b_sb_tx_clk),
      .sb_rx_data     (b_sb_tx_data),
      .trn_sb_tx_valid(tx_valid[0]),
      .trn_sb_tx_msg  (tx_msg[0*MSG_W+:MSG_W]),
      .sb_trn_tx_ready(tx_ready[0]),
      .sb_trn_rx_valid(rx_valid[0]),
      .sb_trn_rx_msg  (rx_msg[0*MSG_W+:MSG_W]),
      .csr_sb_tx_valid(tx_valid[1]),
      .csr_sb_tx_msg  (tx_msg[1*MSG_W+:MSG_W]),
      .sb_csr_tx_ready(tx_ready[1]),
      .sb_csr_rx_valid(rx_valid[1]),
      .sb_csr_rx_msg  (rx_msg[1*MSG_W+:MSG_W]),
      .fwd_sb_tx_valid(tx_valid[2]),
      .fwd_sb_tx_msg  (tx_msg[2*MSG_W+:MSG_W]),
      .sb_fwd_tx_ready(tx_ready[2]),
      .sb_fwd_rx_valid(rx_valid[2]),
      .sb_fwd_rx_msg  (rx_msg[2*MSG_W+:MSG_W]),
      .fwd_sb_rx_ready(1'b1),
      .sb_err         (sb_err[0])
  );

  mrt_sb u_b (
      .clk            (clk),
      .rst_n          (rst_n),
      .sb_tx_clk      (b_sb_tx_clk),
      .sb_tx_data     (b_sb_tx_data),
      .sb_rx_clk      (a_sb_tx_clk),
      .sb_rx_data     (a_sb_tx_data),
      .trn_sb_tx_valid(tx_valid[3]),
      .trn_sb_tx_msg  (tx_msg[3*MSG_W+:MSG_W]),
      .sb_trn_tx_ready(tx_ready[3]),
      .sb_trn_rx_valid(rx_valid[3]),
      .sb_trn_rx_msg  (rx_msg[3*MSG_W+:MSG_W]),
      .csr_sb_tx_valid(tx_valid[4]),
      .csr_sb_tx_msg  (tx_msg[4*MSG_W+:MSG_W]),
      .sb_csr_tx_ready(tx_ready[4]),
      .sb_csr_rx_valid(rx_valid[4]),
      .sb_csr_rx_msg  (rx_msg[4*MSG_W+:MSG_W]),
      .fwd_sb_tx_valid(tx_valid[5]),
      .fwd_sb_tx_msg  (tx_msg[5*MSG_W+:MSG_W]),
      .sb_fwd_tx_ready(tx_ready[5]),
      .sb_fwd_rx_valid(rx_valid[5]),
      .sb_fwd_rx_msg  (rx_msg[5*MSG_W+:MSG_W]),
      .fwd_sb_rx_ready(1'b1),
      .sb_err         (sb_err[1])
  );

  // Message number n of a client port, with the opcode its client uses
  function [MSG_W-1:0] message;
    input integer port;
    input integer number;
    reg [3:0] opcode;
    begin
      case (port % CLIENTS)
        0: opcode = OP_TRN;
        1: opcode = OP_REG_WR;
        default: opcode = OP_FWD;
      endcase
      message = {16'hc0de ^ port[15:0], 16'h5a00 + number[15:0], 16'h0f00 + port[15:0], opcode};
    end
  endfunction

  wire [5:0] controls = {a_sb_tx_clk, a_sb_tx_data, b_sb_tx_clk, b_sb_tx_data, sb_err};

  integer sent[0:2*CLIENTS-1];
  integer received[0:2*CLIENTS-1];
  integer port;
  integer peer;
  integer done;

  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    tx_valid = {2 * CLIENTS{1'b0}};
    tx_msg = {2 * CLIENTS * MSG_W{1'b0}};
    for (port = 0; port < 2 * CLIENTS; port = port + 1) begin
      sent[port] = 0;
      received[port] = 0;
    end
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
  end

  // known outputs from the first edge after reset on
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n === 1'b1 && (^{controls, tx_ready, rx_valid} === 1'bx)) begin
      $display("FAIL cycle %0d: unknown control output %b %b %b", cycle, controls, tx_ready,
               rx_valid);
      errors = errors + 1;
    end
    if (cycle == CYCLE_LIMIT) begin
      $display("FAIL time-out at cycle %0d", cycle);
      $finish;
    end
  end

  // offer each client's messages in order
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (port = 0; port < 2 * CLIENTS; port = port + 1) begin
        if (tx_valid[port] && tx_ready[port]) begin
          sent[port] = sent[port] + 1;
        end
        if (sent[port] < MESSAGES) begin
          tx_valid[port] <= 1'b1;
          tx_msg[port*MSG_W+:MSG_W] <= message(port, sent[port]);
        end else begin
          tx_valid[port] <= 1'b0;
        end
      end
    end
  end

  // each message must reach the same client on the other side, in order
  always @(posedge clk) begin
    done = 1;
    for (port = 0; port < 2 * CLIENTS; port = port + 1) begin
      if (rx_valid[port] === 1'b1) begin
        peer = (port + CLIENTS) % (2 * CLIENTS);
        if (rx_msg[port*MSG_W+:MSG_W] !== message(peer, received[port])) begin
          $display("FAIL cycle %0d: port %0d message %0d is %h, expected %h", cycle, port,
                   received[port], rx_msg[port*MSG_W+:MSG_W], message(peer, received[port]));
          errors = errors + 1;
        end
        received[port] = received[port] + 1;
      end
      if (received[port] < MESSAGES) done = 0;
    end
    if (done) begin
      if (errors == 0) $display("PASS %0d messages per client at cycle %0d", MESSAGES, cycle);
      else $display("FAIL %0d errors", errors);
      $finish;
    end
  end

endmodule
