// Store-and-forward buffer of one direction. Received flits land in flop
// slots, and the ones mrt_lrx keeps get an entry, are copied into the RAM and
// queue up on their stack for mrt_txs. A corrected flit keeps its received
// data in its landing slot and is patched on every read of it. The single-port
// RAM writes a beat pair in even cycles and reads one in odd cycles, so one
// flit goes in and one comes out every four cycles. A read of an entry whose
// copy is not written yet is served from its landing slot with the same timing.
// A flit being cut through streams to the read port as it lands. When it is
// kept clean it stays out of its stack queue until mrt_txs has settled the
// copy, and any other kept flit is queued at once.
module mrt_sfb #(
    parameter NUM_STACKS = 4,
    parameter SFB_DEPTH  = 64
) (
    clk,
    rst_n,
    rxeb_rd_valid,
    rxeb_rd_tag,
    rxeb_rd_data,
    lrx_commit_valid,
    lrx_commit_keep,
    lrx_commit_stack,
    lrx_commit_fix,
    lrx_commit_fix_bytes,
    lrx_commit_fix_values,
    lrx_commit_fix_hdr,
    sfb_credit_ok,
    sfb_commit_done,
    sfb_q_valid,
    sfb_q_head,
    txs_q_pop,
    txs_q_stack,
    txs_rd_valid,
    txs_rd_entry,
    sfb_rd_ready,
    sfb_rd_valid,
    sfb_rd_idx,
    sfb_rd_data,
    txs_ct_want,
    txs_ct_good,
    sfb_ct_valid,
    sfb_ct_first,
    sfb_ct_decided,
    sfb_ct_clean,
    sfb_ct_entry,
    sfb_cr_count,
    rply_free_valid,
    rply_free_entry,
    cfg_pool_cap,
    sfb_clear,
    sfb_flush,
    sfb_dropped,
    sfb_empty
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "mrt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENTRY_W = $clog2(SFB_DEPTH);
  localparam COUNT_W = $clog2(SFB_DEPTH + 1);
  localparam CAP_W = MRT_POOL_CAP_W;
  localparam IDX_W = MRT_BEAT_IDX_W;
  localparam WORD_W = 2 * MRT_BEAT_W;
  localparam RAM_DEPTH = 2 * SFB_DEPTH;
  localparam [31:0] DEPTH_VALUE = SFB_DEPTH;
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH_VALUE[COUNT_W-1:0];
  localparam [IDX_W-1:0] IDX_ONE = 1;

  // Back-to-back flits behind a correction hold a slot for at most 23 cycles
  // (beats 1 to 3, decision at most 11 cycles after the closing beat, copy
  // written up to 8 cycles later behind the copies the wait held back, a
  // landing read one more), which is 6 slots and 7 with the one filling. We
  // keep one spare.
  localparam LAND_SLOTS = MRT_LAND_SLOTS;
  localparam SLOT_W = MRT_LAND_SLOT_W;

  input wire clk;
  input wire rst_n;
  input wire rxeb_rd_valid;
  input wire [MRT_TAG_W-1:0] rxeb_rd_tag;
  input wire [MRT_BEAT_W-1:0] rxeb_rd_data;
  input wire lrx_commit_valid;
  input wire lrx_commit_keep;
  input wire [MRT_STACK_W-1:0] lrx_commit_stack;
  input wire lrx_commit_fix;
  input wire [MRT_FIX_W-1:0] lrx_commit_fix_bytes;
  input wire [MRT_FIX_W-1:0] lrx_commit_fix_values;
  input wire [MRT_HDR_W-1:0] lrx_commit_fix_hdr;
  output wire [NUM_STACKS-1:0] sfb_credit_ok;
  output wire sfb_commit_done;
  output wire [NUM_STACKS-1:0] sfb_q_valid;
  output wire [NUM_STACKS*ENTRY_W-1:0] sfb_q_head;
  input wire txs_q_pop;
  input wire [MRT_STACK_W-1:0] txs_q_stack;
  input wire txs_rd_valid;
  input wire [ENTRY_W-1:0] txs_rd_entry;
  output reg sfb_rd_ready;
  output reg sfb_rd_valid;
  output reg [IDX_W-1:0] sfb_rd_idx;
  output reg [MRT_BEAT_W-1:0] sfb_rd_data;
  input wire txs_ct_want;
  input wire txs_ct_good;
  output reg sfb_ct_valid;
  output wire sfb_ct_first;
  output reg sfb_ct_decided;
  output reg sfb_ct_clean;
  output reg [ENTRY_W-1:0] sfb_ct_entry;
  output wire [NUM_STACKS*MRT_SEQ_W-1:0] sfb_cr_count;
  input wire rply_free_valid;
  input wire [ENTRY_W-1:0] rply_free_entry;
  input wire [NUM_STACKS*CAP_W-1:0] cfg_pool_cap;
  input wire sfb_clear;
  input wire sfb_flush;
  output wire sfb_dropped;
  output wire sfb_empty;

  // commit
  wire               sfb_free_any;
  wire               sfb_keep_s0;
  wire [ENTRY_W-1:0] sfb_alloc_entry_s0;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  wire               sfb_flush_active;
  /* verilator lint_on UNUSEDSIGNAL */

  // A keep without a free entry means mrt_lrx committed without credit. We
  // drop it here so the entry accounting stays whole, and the checker flags it.
  assign sfb_keep_s0 = lrx_commit_valid & lrx_commit_keep & sfb_free_any;

  // RAM phase: writes in even cycles, reads in odd cycles
  reg sfb_phase_odd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_phase_odd <= 1'b0;
    end else begin
      sfb_phase_odd <= ~sfb_phase_odd;
    end
  end

  // landing storage
  wire                   sfb_rel_valid;
  wire [MRT_STACK_W-1:0] sfb_rel_stack;
  wire [    ENTRY_W-1:0] sfb_rel_entry;
  wire                   sfb_ram_wr_en;
  wire [      ENTRY_W:0] sfb_ram_wr_addr;
  wire [     WORD_W-1:0] sfb_ram_wr_data;
  wire                   sfb_find_hit;
  wire                   sfb_rd_accept;
  wire                   sfb_land_rd_next;
  wire                   sfb_land_rd_busy;
  wire [     WORD_W-1:0] sfb_land_rd_word;
  wire                   sfb_land_kept;
  wire                   sfb_ct_on;
  wire                   sfb_ct_beat;
  wire                   sfb_ct_dec;
  wire [MRT_STACK_W-1:0] sfb_ct_stack;
  wire                   sfb_ct_broken;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  wire                   sfb_land_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                    sfb_rd_busy;
  reg  [      IDX_W-1:0] sfb_rd_beat;
  reg  [    ENTRY_W-1:0] sfb_rd_entry_s1;
  reg                    sfb_rd_land_s1;

  // a landing read fetches pair 1 at beat 1 and is done with its slot then
  assign sfb_land_rd_next = sfb_rd_busy & sfb_rd_land_s1 & (sfb_rd_beat == IDX_ONE);
  assign sfb_land_rd_busy = sfb_rd_busy & sfb_rd_land_s1 & ~sfb_rd_beat[1];

  mrt_sfb_land #(
      .ENTRY_W   (ENTRY_W),
      .LAND_SLOTS(LAND_SLOTS),
      .SLOT_W    (SLOT_W)
  ) u_land (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rxeb_rd_valid        (rxeb_rd_valid),
      .rxeb_rd_tag          (rxeb_rd_tag),
      .rxeb_rd_data         (rxeb_rd_data),
      .lrx_commit_valid     (lrx_commit_valid),
      .lrx_commit_fix       (lrx_commit_fix),
      .lrx_commit_fix_bytes (lrx_commit_fix_bytes),
      .lrx_commit_fix_values(lrx_commit_fix_values),
      .lrx_commit_fix_hdr   (lrx_commit_fix_hdr),
      .sfb_keep_s0          (sfb_keep_s0),
      .sfb_alloc_entry_s0   (sfb_alloc_entry_s0),
      .sfb_phase_odd        (sfb_phase_odd),
      .sfb_ram_wr_en        (sfb_ram_wr_en),
      .sfb_ram_wr_addr      (sfb_ram_wr_addr),
      .sfb_ram_wr_data      (sfb_ram_wr_data),
      .sfb_commit_done      (sfb_commit_done),
      .sfb_find_entry       (txs_rd_entry),
      .sfb_find_hit         (sfb_find_hit),
      .sfb_free_valid       (sfb_rel_valid),
      .sfb_free_entry       (sfb_rel_entry),
      .sfb_land_rd_start    (sfb_rd_accept),
      .sfb_land_rd_next     (sfb_land_rd_next),
      .sfb_land_rd_busy     (sfb_land_rd_busy),
      .sfb_land_rd_word     (sfb_land_rd_word),
      .sfb_land_kept        (sfb_land_kept),
      .sfb_land_overflow    (sfb_land_overflow),
      .sfb_ct_want          (txs_ct_want),
      .sfb_ct_port_busy     (sfb_rd_busy),
      .sfb_ct_on            (sfb_ct_on),
      .sfb_ct_beat          (sfb_ct_beat),
      .sfb_ct_first         (sfb_ct_first),
      .sfb_ct_dec           (sfb_ct_dec),
      .sfb_ct_stack         (sfb_ct_stack),
      .sfb_ct_broken        (sfb_ct_broken)
  );

  // cut-through decision and the entry held out of its queue
  // The decision goes to mrt_txs a cycle after the commit. Only a flit that
  // can still go out good is held: kept without a correction, under the
  // stack of the streamed header, by a stream that is not broken. mrt_txs
  // keeps the queue of that stack empty until the copy starts, so when the
  // copy is nullified or the hop goes down the flit can join the head of its
  // queue, ahead of anything of its stack committed since. Any other kept
  // flit goes to the tail at once. Its copy is nullified anyway, and its
  // queue may already hold earlier flits of its stack.
  reg                    sfb_ct_held_q;
  reg  [MRT_STACK_W-1:0] sfb_ct_held_stack_q;
  wire                   sfb_ct_hold_s0;
  wire                   sfb_front_valid;

  assign sfb_ct_hold_s0 = sfb_ct_dec & ~sfb_ct_decided & sfb_keep_s0 & ~sfb_flush & ~lrx_commit_fix &
      (lrx_commit_stack == sfb_ct_stack) & ~sfb_ct_broken;
  assign sfb_front_valid = sfb_ct_held_q & (~txs_ct_want | sfb_flush) & ~txs_ct_good;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_ct_decided      <= 1'b0;
      sfb_ct_clean        <= 1'b0;
      sfb_ct_entry        <= {ENTRY_W{1'b0}};
      sfb_ct_held_q       <= 1'b0;
      sfb_ct_held_stack_q <= {MRT_STACK_W{1'b0}};
    end else begin
      if (!sfb_ct_on) begin
        sfb_ct_decided <= 1'b0;
        sfb_ct_clean   <= 1'b0;
      end else if (sfb_ct_dec && !sfb_ct_decided) begin
        sfb_ct_decided <= 1'b1;
        sfb_ct_clean   <= sfb_ct_hold_s0;
        sfb_ct_entry   <= sfb_alloc_entry_s0;
      end
      if (sfb_ct_hold_s0) begin
        sfb_ct_held_q       <= 1'b1;
        sfb_ct_held_stack_q <= lrx_commit_stack;
      end else if (sfb_ct_held_q && (!txs_ct_want || sfb_flush)) begin
        sfb_ct_held_q <= 1'b0;
      end
    end
  end

  // free list and stack queues
  wire [COUNT_W-1:0] sfb_free_count;

  mrt_sfb_queue #(
      .NUM_STACKS(NUM_STACKS),
      .SFB_DEPTH (SFB_DEPTH),
      .ENTRY_W   (ENTRY_W),
      .COUNT_W   (COUNT_W)
  ) u_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .sfb_keep_s0       (sfb_keep_s0),
      .sfb_alloc_stack_s0(lrx_commit_stack),
      .sfb_alloc_entry_s0(sfb_alloc_entry_s0),
      .sfb_hold_s0       (sfb_ct_hold_s0),
      .sfb_front_valid   (sfb_front_valid),
      .sfb_front_stack   (sfb_ct_held_stack_q),
      .sfb_front_entry   (sfb_ct_entry),
      .sfb_free_any      (sfb_free_any),
      .sfb_q_valid       (sfb_q_valid),
      .sfb_q_head        (sfb_q_head),
      .txs_q_pop         (txs_q_pop),
      .txs_q_stack       (txs_q_stack),
      .rply_free_valid   (rply_free_valid),
      .rply_free_entry   (rply_free_entry),
      .sfb_flush         (sfb_flush),
      .sfb_flush_active  (sfb_flush_active),
      .sfb_dropped       (sfb_dropped),
      .sfb_rel_valid     (sfb_rel_valid),
      .sfb_rel_stack     (sfb_rel_stack),
      .sfb_rel_entry     (sfb_rel_entry),
      .sfb_free_count    (sfb_free_count)
  );

  // credits
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  wire [NUM_STACKS*COUNT_W-1:0] sfb_occupied;
  wire [NUM_STACKS*COUNT_W-1:0] sfb_outstanding;
  wire [        NUM_STACKS-1:0] sfb_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  mrt_sfb_credit #(
      .NUM_STACKS(NUM_STACKS),
      .SFB_DEPTH (SFB_DEPTH),
      .COUNT_W   (COUNT_W)
  ) u_credit (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_pool_cap      (cfg_pool_cap),
      .sfb_clear         (sfb_clear),
      .sfb_keep_s0       (sfb_keep_s0),
      .sfb_alloc_stack_s0(lrx_commit_stack),
      .sfb_rel_valid     (sfb_rel_valid),
      .sfb_rel_stack     (sfb_rel_stack),
      .sfb_credit_ok     (sfb_credit_ok),
      .sfb_cr_count      (sfb_cr_count),
      .sfb_occupied      (sfb_occupied),
      .sfb_outstanding   (sfb_outstanding),
      .sfb_grant         (sfb_grant)
  );

  // Landing slots still waiting for a decision are not counted, because NOPs
  // pass through them all the time. Entries cover every kept flit.
  // A flit streaming for a cut-through copy counts as held as well.
  assign sfb_empty = (sfb_free_count == COUNT_FULL) & ~sfb_land_kept & ~sfb_ct_on;

  // read requests: word 0 in the accepting cycle, word 1 two cycles later
  wire sfb_rd_word0;
  wire sfb_rd_word1;

  assign sfb_rd_accept = txs_rd_valid & sfb_rd_ready;
  assign sfb_rd_word0  = sfb_rd_accept & ~sfb_find_hit;
  assign sfb_rd_word1  = sfb_rd_busy & (sfb_rd_beat == IDX_ONE) & ~sfb_rd_land_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_rd_ready <= 1'b0;
      sfb_rd_busy <= 1'b0;
      sfb_rd_beat <= {IDX_W{1'b0}};
      sfb_rd_entry_s1 <= {ENTRY_W{1'b0}};
      sfb_rd_land_s1 <= 1'b0;
    end else begin
      sfb_rd_ready <= ~sfb_phase_odd & ~(sfb_rd_busy & (sfb_rd_beat == {IDX_W{1'b0}}));
      if (sfb_rd_accept) begin
        sfb_rd_busy <= 1'b1;
        sfb_rd_beat <= {IDX_W{1'b0}};
        sfb_rd_entry_s1 <= txs_rd_entry;
        sfb_rd_land_s1 <= sfb_find_hit;
      end else if (sfb_rd_busy) begin
        sfb_rd_busy <= sfb_rd_beat != {IDX_W{1'b1}};
        sfb_rd_beat <= sfb_rd_beat + IDX_ONE;
      end
    end
  end

  // RAM
  wire              sfb_ram_en;
  wire [ ENTRY_W:0] sfb_ram_addr;
  wire [WORD_W-1:0] sfb_ram_rdata;

  assign sfb_ram_en = sfb_ram_wr_en | sfb_rd_word0 | sfb_rd_word1;
  assign sfb_ram_addr = sfb_ram_wr_en ? sfb_ram_wr_addr :
      (sfb_rd_word1 ? {sfb_rd_entry_s1, 1'b1} : {txs_rd_entry, 1'b0});

  mrt_ram_sp #(
      .WIDTH(WORD_W),
      .DEPTH(RAM_DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (sfb_ram_en),
      .we   (sfb_ram_wr_en),
      .addr (sfb_ram_addr),
      .wdata(sfb_ram_wr_data),
      .rdata(sfb_ram_rdata)
  );

  // read beats, and stream beats while no read holds the port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_rd_valid <= 1'b0;
      sfb_ct_valid <= 1'b0;
      sfb_rd_idx   <= {IDX_W{1'b0}};
    end else begin
      sfb_rd_valid <= sfb_rd_busy;
      sfb_ct_valid <= sfb_ct_beat;
      sfb_rd_idx   <= sfb_ct_beat ? rxeb_rd_tag[IDX_W-1:0] : sfb_rd_beat;
    end
  end

  wire [WORD_W-1:0] sfb_rd_word;

  assign sfb_rd_word = sfb_rd_land_s1 ? sfb_land_rd_word : sfb_ram_rdata;

  always @(posedge clk) begin
    if (sfb_rd_busy) begin
      sfb_rd_data <= sfb_rd_beat[0] ? sfb_rd_word[WORD_W-1:MRT_BEAT_W] : sfb_rd_word[MRT_BEAT_W-1:0];
    end else if (sfb_ct_beat) begin
      sfb_rd_data <= rxeb_rd_data;
    end
  end

endmodule
