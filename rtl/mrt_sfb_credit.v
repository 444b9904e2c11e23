// Credit grants of the store-and-forward buffer. Per stack we count occupied
// entries and outstanding credits (granted, not yet used by a commit). Every
// cycle at most one stack gets a new credit, round robin over the stacks that
// are below their reserve of four, or below their pool cap while the shared
// pool has room. The grant advances the stack's cumulative count.
module mrt_sfb_credit #(
    parameter NUM_STACKS = 4,
    parameter SFB_DEPTH = 64,
    parameter COUNT_W = 7
) (
    clk,
    rst_n,
    cfg_pool_cap,
    sfb_clear,
    sfb_keep_s0,
    sfb_alloc_stack_s0,
    sfb_rel_valid,
    sfb_rel_stack,
    sfb_credit_ok,
    sfb_cr_count,
    sfb_occupied,
    sfb_outstanding,
    sfb_grant
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "mrt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CR_W = MRT_SEQ_W;
  localparam CAP_W = MRT_POOL_CAP_W;
  localparam POOL = SFB_DEPTH - MRT_RESERVED_PER_STACK * NUM_STACKS;
  localparam [COUNT_W-1:0] RESERVE = MRT_RESERVED_PER_STACK;
  localparam [31:0] POOL_VALUE = POOL;
  localparam [31:0] LAST_VALUE = NUM_STACKS - 1;
  localparam [COUNT_W-1:0] POOL_SIZE = POOL_VALUE[COUNT_W-1:0];
  localparam [CAP_W-1:0] POOL_CAP_MAX = POOL_VALUE[CAP_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [CR_W-1:0] CR_ONE = 1;
  localparam [MRT_STACK_W-1:0] STACK_LAST = LAST_VALUE[MRT_STACK_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [NUM_STACKS*CAP_W-1:0] cfg_pool_cap;
  input wire sfb_clear;
  input wire sfb_keep_s0;
  input wire [MRT_STACK_W-1:0] sfb_alloc_stack_s0;
  input wire sfb_rel_valid;
  input wire [MRT_STACK_W-1:0] sfb_rel_stack;
  output wire [NUM_STACKS-1:0] sfb_credit_ok;
  output wire [NUM_STACKS*CR_W-1:0] sfb_cr_count;
  output wire [NUM_STACKS*COUNT_W-1:0] sfb_occupied;
  output wire [NUM_STACKS*COUNT_W-1:0] sfb_outstanding;
  output wire [NUM_STACKS-1:0] sfb_grant;

  integer stack;

  // pool entries held over the reserves
  wire [COUNT_W-1:0] sfb_owned[0:NUM_STACKS-1];
  reg [COUNT_W-1:0] sfb_pool_used;

  always @* begin
    sfb_pool_used = {COUNT_W{1'b0}};
    for (stack = 0; stack < NUM_STACKS; stack = stack + 1) begin
      if (sfb_owned[stack] > RESERVE) begin
        sfb_pool_used = sfb_pool_used + (sfb_owned[stack] - RESERVE);
      end
    end
  end

  // stacks that may take a credit now
  wire [NUM_STACKS-1:0] sfb_eligible;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_STACKS; lane = lane + 1) begin : g_elig
      wire [  CAP_W-1:0] sfb_cap_field;
      wire [COUNT_W-1:0] sfb_cap;
      wire [COUNT_W-1:0] sfb_over;

      // a cap above the pool acts as the pool
      assign sfb_cap_field = cfg_pool_cap[lane*CAP_W+:CAP_W];
      assign sfb_cap = (sfb_cap_field > POOL_CAP_MAX) ? POOL_SIZE : sfb_cap_field[COUNT_W-1:0];
      assign sfb_over = sfb_owned[lane] - RESERVE;
      assign sfb_eligible[lane] = (sfb_owned[lane] < RESERVE) |
          ((sfb_over < sfb_cap) & (sfb_pool_used < POOL_SIZE));
    end
  endgenerate

  // round robin after the last stack granted
  reg     [MRT_STACK_W-1:0] sfb_rr_last;
  reg     [MRT_STACK_W-1:0] sfb_rr_pick;
  reg     [MRT_STACK_W-1:0] sfb_rr_try;
  reg                       sfb_rr_found;
  integer                   offset;

  always @* begin
    sfb_rr_pick  = sfb_rr_last;
    sfb_rr_found = 1'b0;
    sfb_rr_try   = sfb_rr_last;
    for (offset = 0; offset < NUM_STACKS; offset = offset + 1) begin
      sfb_rr_try = (sfb_rr_try == STACK_LAST) ? {MRT_STACK_W{1'b0}} : sfb_rr_try + 1'b1;
      for (stack = 0; stack < NUM_STACKS; stack = stack + 1) begin
        if (!sfb_rr_found && sfb_eligible[stack] && (sfb_rr_try == stack[MRT_STACK_W-1:0])) begin
          sfb_rr_found = 1'b1;
          sfb_rr_pick  = sfb_rr_try;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_rr_last <= STACK_LAST;
    end else if (sfb_rr_found && !sfb_clear) begin
      sfb_rr_last <= sfb_rr_pick;
    end
  end

  // per stack counts
  generate
    for (lane = 0; lane < NUM_STACKS; lane = lane + 1) begin : g_count
      localparam [MRT_STACK_W-1:0] STACK_ID = lane;

      reg  [COUNT_W-1:0] sfb_occ_q;
      reg  [COUNT_W-1:0] sfb_out_q;
      reg  [   CR_W-1:0] sfb_cr_q;
      reg                sfb_ok_q;
      wire               sfb_give;
      wire               sfb_use;
      wire               sfb_back;
      reg  [COUNT_W-1:0] sfb_out_next;

      assign sfb_give = sfb_rr_found & (sfb_rr_pick == STACK_ID) & ~sfb_clear;
      assign sfb_use  = sfb_keep_s0 & (sfb_alloc_stack_s0 == STACK_ID);
      assign sfb_back = sfb_rel_valid & (sfb_rel_stack == STACK_ID);

      always @* begin
        sfb_out_next = sfb_out_q;
        if (sfb_clear) begin
          sfb_out_next = {COUNT_W{1'b0}};
        end else if (sfb_give & ~sfb_use) begin
          sfb_out_next = sfb_out_q + COUNT_ONE;
        end else if (sfb_use & ~sfb_give) begin
          sfb_out_next = sfb_out_q - COUNT_ONE;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sfb_occ_q <= {COUNT_W{1'b0}};
          sfb_out_q <= {COUNT_W{1'b0}};
          sfb_cr_q  <= {CR_W{1'b0}};
          sfb_ok_q  <= 1'b0;
        end else begin
          if (sfb_use & ~sfb_back) begin
            sfb_occ_q <= sfb_occ_q + COUNT_ONE;
          end else if (sfb_back & ~sfb_use) begin
            sfb_occ_q <= sfb_occ_q - COUNT_ONE;
          end
          sfb_out_q <= sfb_out_next;
          sfb_ok_q  <= sfb_out_next != 0;
          if (sfb_clear) begin
            sfb_cr_q <= {CR_W{1'b0}};
          end else if (sfb_give) begin
            sfb_cr_q <= sfb_cr_q + CR_ONE;
          end
        end
      end

      assign sfb_owned[lane] = sfb_occ_q + sfb_out_q;
      assign sfb_credit_ok[lane] = sfb_ok_q;
      assign sfb_cr_count[lane*CR_W+:CR_W] = sfb_cr_q;
      assign sfb_occupied[lane*COUNT_W+:COUNT_W] = sfb_occ_q;
      assign sfb_outstanding[lane*COUNT_W+:COUNT_W] = sfb_out_q;
      assign sfb_grant[lane] = sfb_give;
    end
  endgenerate

endmodule
