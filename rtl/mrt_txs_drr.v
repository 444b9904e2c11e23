// Downstream credits and the deficit round robin of one transmit port. A
// stack is a candidate when it has a queued flit that mrt_txs may take and it
// holds a credit. drr_take may come a few cycles after the choice, while the
// flit waits for the read phase, and the turn only moves on drr_take. The
// current stack keeps the turn for up to its quantum of flits while it stays
// a candidate, and the turn then passes to the next candidate in stack order.
// Every flit costs one, so the deficit is a count of flits sent in the turn.
// A cut-through flit sent good is charged like a take of its stack.
module mrt_txs_drr (
    clk,
    rst_n,
    txs_clear,
    cfg_drr_quantum,
    lrx_cr_valid,
    lrx_cr_stack,
    lrx_cr_count,
    drr_ready,
    drr_take,
    drr_charge,
    drr_charge_stack,
    drr_reserve,
    drr_reserve_stack,
    drr_credit_ok,
    drr_pick_valid,
    drr_pick_stack
);

  parameter NUM_STACKS = 4;

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "mrt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NS = NUM_STACKS;
  localparam QW = 8;
  localparam CW = MRT_HDR_CRCOUNT_W;
  localparam [QW-1:0] QUANTUM_ONE = 1;
  localparam [QW-1:0] RUN_MAX = {QW{1'b1}};
  localparam [CW-1:0] COUNT_ONE = 1;
  localparam [31:0] LAST_STACK_VALUE = NS - 1;
  localparam [MRT_STACK_W-1:0] LAST_STACK = LAST_STACK_VALUE[MRT_STACK_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire txs_clear;
  input wire [NS*QW-1:0] cfg_drr_quantum;
  input wire lrx_cr_valid;
  input wire [MRT_STACK_W-1:0] lrx_cr_stack;
  input wire [CW-1:0] lrx_cr_count;
  input wire [NS-1:0] drr_ready;
  input wire drr_take;
  input wire drr_charge;
  input wire [MRT_STACK_W-1:0] drr_charge_stack;
  input wire drr_reserve;
  input wire [MRT_STACK_W-1:0] drr_reserve_stack;
  output wire [NS-1:0] drr_credit_ok;
  output reg drr_pick_valid;
  output reg [MRT_STACK_W-1:0] drr_pick_stack;

  function [MRT_STACK_W-1:0] stack_after;
    input [MRT_STACK_W-1:0] stack;
    begin
      stack_after = (stack == LAST_STACK) ? {MRT_STACK_W{1'b0}} : stack + 1'b1;
    end
  endfunction

  // credit limit and first transmissions per stack
  reg [CW-1:0] drr_limit_q[0:NS-1];
  reg [CW-1:0] drr_used_q [0:NS-1];

  genvar stack;
  generate
    for (stack = 0; stack < NS; stack = stack + 1) begin : g_credit
      wire [CW-1:0] drr_step;
      wire drr_news;
      wire drr_spend;
      wire [CW-1:0] drr_used_now;

      // The count is taken only when it is 1 to 127 ahead of the limit held.
      assign drr_step = lrx_cr_count - drr_limit_q[stack];
      assign drr_news = lrx_cr_valid & (lrx_cr_stack == stack) & (drr_step != {CW{1'b0}}) &
          ~drr_step[CW-1];
      assign drr_spend = (drr_take & (drr_pick_stack == stack)) |
          (drr_charge & (drr_charge_stack == stack));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          drr_limit_q[stack] <= {CW{1'b0}};
          drr_used_q[stack]  <= {CW{1'b0}};
        end else if (txs_clear) begin
          drr_limit_q[stack] <= {CW{1'b0}};
          drr_used_q[stack]  <= {CW{1'b0}};
        end else begin
          if (drr_news) begin
            drr_limit_q[stack] <= lrx_cr_count;
          end
          if (drr_spend) begin
            drr_used_q[stack] <= drr_used_q[stack] + COUNT_ONE;
          end
        end
      end

      // a cut-through flit on the wire holds one credit until its last beat
      assign drr_used_now = drr_used_q[stack] +
          ((drr_reserve && (drr_reserve_stack == stack)) ? COUNT_ONE : {CW{1'b0}});
      assign drr_credit_ok[stack] = drr_limit_q[stack] != drr_used_now;
    end
  endgenerate

  // turn state
  reg [MRT_STACK_W-1:0] drr_turn_q;
  reg [QW-1:0] drr_run_q;

  wire [MRT_MAX_STACKS-1:0] drr_candidate;
  wire [QW-1:0] drr_turn_quantum;
  wire drr_stay;

  generate
    for (stack = 0; stack < MRT_MAX_STACKS; stack = stack + 1) begin : g_candidate
      if (stack < NS) begin : g_used
        assign drr_candidate[stack] = drr_ready[stack] & drr_credit_ok[stack];
      end else begin : g_unused
        assign drr_candidate[stack] = 1'b0;
      end
    end
  endgenerate
  assign drr_turn_quantum = (cfg_drr_quantum[QW*drr_turn_q+:QW] == {QW{1'b0}}) ? QUANTUM_ONE :
      cfg_drr_quantum[QW*drr_turn_q+:QW];
  assign drr_stay = drr_candidate[drr_turn_q] & (drr_run_q < drr_turn_quantum);

  // next candidate after the turn, the turn itself last
  reg [MRT_STACK_W-1:0] drr_scan;
  reg drr_found;
  integer offset;

  always @(*) begin
    drr_pick_valid = |drr_candidate;
    drr_pick_stack = drr_turn_q;
    drr_scan = drr_turn_q;
    drr_found = drr_stay;
    for (offset = 0; offset < NS; offset = offset + 1) begin
      drr_scan = stack_after(drr_scan);
      if (!drr_found && drr_candidate[drr_scan]) begin
        drr_pick_stack = drr_scan;
        drr_found = 1'b1;
      end
    end
  end

  wire drr_charge_stay;

  assign drr_charge_stay = (drr_charge_stack == drr_turn_q) & (drr_run_q < drr_turn_quantum);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drr_turn_q <= {MRT_STACK_W{1'b0}};
      drr_run_q  <= {QW{1'b0}};
    end else if (txs_clear) begin
      drr_turn_q <= {MRT_STACK_W{1'b0}};
      drr_run_q  <= {QW{1'b0}};
    end else if (drr_charge) begin
      if (drr_charge_stay) begin
        drr_run_q <= drr_run_q + 1'b1;
      end else begin
        drr_turn_q <= drr_charge_stack;
        drr_run_q  <= QUANTUM_ONE;
      end
    end else if (drr_take) begin
      if (drr_stay) begin
        drr_run_q <= (drr_run_q == RUN_MAX) ? RUN_MAX : drr_run_q + 1'b1;
      end else begin
        drr_turn_q <= drr_pick_stack;
        drr_run_q  <= QUANTUM_ONE;
      end
    end
  end

endmodule
