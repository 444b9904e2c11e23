// Landing storage of the store-and-forward buffer. Every received flit lands
// beat by beat in the next slot of a ring of flop slots and waits there for
// its commit decision. A corrected flit has its error values XORed into its
// slot at its decision, ahead of any use, and takes the header that mrt_lrx
// corrected. Kept flits are copied into the RAM as two beat pairs in even
// cycles, in decision order, and slots are released in ring order once the
// copy is written and neither a landing read nor the bypass still uses them.
module mrt_sfb_land #(
    parameter ENTRY_W = 6,
    parameter LAND_SLOTS = 8,
    parameter SLOT_W = 3
) (
    clk,
    rst_n,
    rxeb_rd_valid,
    rxeb_rd_tag,
    rxeb_rd_data,
    lrx_commit_valid,
    lrx_commit_fix,
    lrx_commit_fix_bytes,
    lrx_commit_fix_values,
    lrx_commit_fix_hdr,
    sfb_keep_s0,
    sfb_alloc_entry_s0,
    sfb_alloc_stack_s0,
    sfb_byp_allow_s0,
    sfb_phase_odd,
    sfb_ram_wr_en,
    sfb_ram_wr_addr,
    sfb_ram_wr_data,
    sfb_commit_done,
    sfb_find_entry,
    sfb_find_hit,
    sfb_find_slot,
    sfb_free_valid,
    sfb_free_entry,
    sfb_land_rd_busy,
    sfb_land_rd_slot,
    sfb_land_rd_idx,
    sfb_land_rd_beat,
    sfb_byp_valid,
    sfb_byp_stack,
    sfb_byp_entry,
    sfb_byp_flit,
    sfb_land_kept,
    sfb_land_overflow
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "mrt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PTR_W = SLOT_W + 1;
  localparam IDX_W = MRT_BEAT_IDX_W;
  localparam SYM_W = MRT_SYM_W;
  localparam POS_W = MRT_BYTE_IDX_W;
  localparam WORD_W = 2 * MRT_BEAT_W;
  localparam BODY_W = MRT_FLIT_W - MRT_HDR_W;
  localparam HDR_BYTES = MRT_HDR_W / SYM_W;
  localparam [IDX_W-1:0] IDX_CLOSE = 2'd3;
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [PTR_W-1:0] PTR_WRAP = {1'b1, {SLOT_W{1'b0}}};
  localparam BYP_HOLD_W = 3;
  localparam [BYP_HOLD_W-1:0] BYP_HOLD = 4;

  input wire clk;
  input wire rst_n;
  input wire rxeb_rd_valid;
  input wire [MRT_TAG_W-1:0] rxeb_rd_tag;
  input wire [MRT_BEAT_W-1:0] rxeb_rd_data;
  input wire lrx_commit_valid;
  input wire lrx_commit_fix;
  input wire [MRT_FIX_W-1:0] lrx_commit_fix_bytes;
  input wire [MRT_FIX_W-1:0] lrx_commit_fix_values;
  input wire [MRT_HDR_W-1:0] lrx_commit_fix_hdr;
  input wire sfb_keep_s0;
  input wire [ENTRY_W-1:0] sfb_alloc_entry_s0;
  input wire [MRT_STACK_W-1:0] sfb_alloc_stack_s0;
  input wire sfb_byp_allow_s0;
  input wire sfb_phase_odd;
  output wire sfb_ram_wr_en;
  output wire [ENTRY_W:0] sfb_ram_wr_addr;
  output wire [WORD_W-1:0] sfb_ram_wr_data;
  output reg sfb_commit_done;
  input wire [ENTRY_W-1:0] sfb_find_entry;
  output wire sfb_find_hit;
  output reg [SLOT_W-1:0] sfb_find_slot;
  input wire sfb_free_valid;
  input wire [ENTRY_W-1:0] sfb_free_entry;
  input wire sfb_land_rd_busy;
  input wire [SLOT_W-1:0] sfb_land_rd_slot;
  input wire [IDX_W-1:0] sfb_land_rd_idx;
  output wire [MRT_BEAT_W-1:0] sfb_land_rd_beat;
  output reg sfb_byp_valid;
  output reg [MRT_STACK_W-1:0] sfb_byp_stack;
  output reg [ENTRY_W-1:0] sfb_byp_entry;
  output wire [MRT_FLIT_W-1:0] sfb_byp_flit;
  output wire sfb_land_kept;
  output wire sfb_land_overflow;

  // ring pointers: fill, decide, write, release (oldest first: rel, wrt, dec, fill)
  reg  [                PTR_W-1:0] sfb_fill_ptr;
  reg  [                PTR_W-1:0] sfb_dec_ptr;
  reg  [                PTR_W-1:0] sfb_wrt_ptr;
  reg  [                PTR_W-1:0] sfb_rel_ptr;
  reg                              sfb_wr_word;

  // slot state
  wire [LAND_SLOTS*MRT_FLIT_W-1:0] sfb_land_data;
  reg  [              ENTRY_W-1:0] sfb_slot_entry[0:LAND_SLOTS-1];
  reg  [           LAND_SLOTS-1:0] sfb_slot_keep;
  reg  [           LAND_SLOTS-1:0] sfb_slot_pend;

  reg  [           BYP_HOLD_W-1:0] sfb_byp_hold;
  reg  [               SLOT_W-1:0] sfb_byp_slot;

  wire [               SLOT_W-1:0] sfb_fill_slot;
  wire [               SLOT_W-1:0] sfb_dec_slot;
  wire [               SLOT_W-1:0] sfb_wrt_slot;
  wire [               SLOT_W-1:0] sfb_rel_slot;

  assign sfb_fill_slot = sfb_fill_ptr[SLOT_W-1:0];
  assign sfb_dec_slot  = sfb_dec_ptr[SLOT_W-1:0];
  assign sfb_wrt_slot  = sfb_wrt_ptr[SLOT_W-1:0];
  assign sfb_rel_slot  = sfb_rel_ptr[SLOT_W-1:0];

  // beat landing
  wire             sfb_flit_beat;
  wire [IDX_W-1:0] sfb_beat_idx;
  wire             sfb_land_full;
  wire             sfb_beat_write;
  wire             sfb_close;

  assign sfb_flit_beat = rxeb_rd_valid & ~rxeb_rd_tag[MRT_TAG_SKIP];
  assign sfb_beat_idx = rxeb_rd_tag[IDX_W-1:0];
  assign sfb_land_full = (sfb_fill_ptr ^ sfb_rel_ptr) == PTR_WRAP;
  assign sfb_beat_write = sfb_flit_beat & ~sfb_land_full;
  assign sfb_close = sfb_beat_write & (sfb_beat_idx == IDX_CLOSE);
  assign sfb_land_overflow = sfb_flit_beat & sfb_land_full;

  // error pattern of a corrected flit past the header
  wire [BODY_W-1:0] sfb_fix_mask;

  genvar flit_byte;
  generate
    for (
        flit_byte = HDR_BYTES; flit_byte < MRT_FLIT_BYTES; flit_byte = flit_byte + 1
    ) begin : g_mask
      localparam integer BYTE_ID = flit_byte;
      reg [SYM_W-1:0] sfb_fix_byte;
      integer fix_slot;

      always @* begin
        sfb_fix_byte = {SYM_W{1'b0}};
        for (fix_slot = 0; fix_slot < MRT_FIX_SLOTS; fix_slot = fix_slot + 1) begin
          if (lrx_commit_fix_bytes[POS_W*fix_slot+:POS_W] == BYTE_ID[POS_W-1:0]) begin
            sfb_fix_byte = sfb_fix_byte ^ lrx_commit_fix_values[SYM_W*fix_slot+:SYM_W];
          end
        end
      end

      assign sfb_fix_mask[SYM_W*(flit_byte-HDR_BYTES)+:SYM_W] = sfb_fix_byte;
    end
  endgenerate

  // One register per slot, so the storage stays flops. The beat write and
  // the patch never meet in one slot, because the slot being decided is full
  // and the fill slot is a later one.
  genvar land_slot;
  generate
    for (land_slot = 0; land_slot < LAND_SLOTS; land_slot = land_slot + 1) begin : g_slot
      localparam [SLOT_W-1:0] SLOT_ID = land_slot;
      reg [MRT_FLIT_W-1:0] sfb_slot_data;

      always @(posedge clk) begin
        if (sfb_beat_write && (sfb_fill_slot == SLOT_ID)) begin
          sfb_slot_data[sfb_beat_idx*MRT_BEAT_W+:MRT_BEAT_W] <= rxeb_rd_data;
        end
        if (lrx_commit_fix && (sfb_dec_slot == SLOT_ID)) begin
          sfb_slot_data <= {
            sfb_slot_data[MRT_FLIT_W-1:MRT_HDR_W] ^ sfb_fix_mask, lrx_commit_fix_hdr
          };
        end
      end

      assign sfb_land_data[MRT_FLIT_W*land_slot+:MRT_FLIT_W] = sfb_slot_data;
    end
  endgenerate

  // slot read muxes: RAM copy, landing read and bypass
  wire [MRT_FLIT_W-1:0] sfb_wrt_flit;
  wire [MRT_FLIT_W-1:0] sfb_rd_flit;

  assign sfb_wrt_flit = sfb_land_data[MRT_FLIT_W*sfb_wrt_slot+:MRT_FLIT_W];
  assign sfb_rd_flit  = sfb_land_data[MRT_FLIT_W*sfb_land_rd_slot+:MRT_FLIT_W];

  // RAM copy of the oldest decided slot
  wire sfb_wrt_ready;
  wire sfb_wrt_keep;
  wire sfb_wrt_skip;
  wire sfb_wrt_done;

  assign sfb_wrt_ready = sfb_wrt_ptr != sfb_dec_ptr;
  assign sfb_wrt_keep = sfb_slot_keep[sfb_wrt_slot];
  assign sfb_wrt_skip = sfb_wrt_ready & ~sfb_wrt_keep;
  assign sfb_ram_wr_en = sfb_wrt_ready & sfb_wrt_keep & ~sfb_phase_odd;
  assign sfb_wrt_done = sfb_ram_wr_en & sfb_wr_word;
  assign sfb_ram_wr_addr = {sfb_slot_entry[sfb_wrt_slot], sfb_wr_word};
  assign sfb_ram_wr_data = sfb_wrt_flit[sfb_wr_word*WORD_W+:WORD_W];

  // release, blocked while a landing read or the bypass still shows the slot
  wire sfb_rel_block;
  wire sfb_release;

  assign sfb_rel_block = (sfb_land_rd_busy & (sfb_land_rd_slot == sfb_rel_slot)) |
      ((sfb_byp_hold != 0) & (sfb_byp_slot == sfb_rel_slot));
  assign sfb_release = (sfb_rel_ptr != sfb_wrt_ptr) & ~sfb_rel_block;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_fill_ptr <= {PTR_W{1'b0}};
      sfb_dec_ptr <= {PTR_W{1'b0}};
      sfb_wrt_ptr <= {PTR_W{1'b0}};
      sfb_rel_ptr <= {PTR_W{1'b0}};
      sfb_wr_word <= 1'b0;
      sfb_commit_done <= 1'b0;
    end else begin
      if (sfb_close) sfb_fill_ptr <= sfb_fill_ptr + PTR_ONE;
      if (lrx_commit_valid) sfb_dec_ptr <= sfb_dec_ptr + PTR_ONE;
      if (sfb_ram_wr_en) sfb_wr_word <= ~sfb_wr_word;
      if (sfb_wrt_skip | sfb_wrt_done) sfb_wrt_ptr <= sfb_wrt_ptr + PTR_ONE;
      if (sfb_release) sfb_rel_ptr <= sfb_rel_ptr + PTR_ONE;
      sfb_commit_done <= sfb_wrt_done;
    end
  end

  // decisions
  integer slot;
  reg [LAND_SLOTS-1:0] sfb_free_match;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_slot_keep <= {LAND_SLOTS{1'b0}};
      sfb_slot_pend <= {LAND_SLOTS{1'b0}};
      for (slot = 0; slot < LAND_SLOTS; slot = slot + 1) begin
        sfb_slot_entry[slot] <= {ENTRY_W{1'b0}};
      end
    end else begin
      sfb_slot_pend <= sfb_slot_pend & ~sfb_free_match;
      if (sfb_wrt_done) sfb_slot_pend[sfb_wrt_slot] <= 1'b0;
      if (lrx_commit_valid) begin
        sfb_slot_keep[sfb_dec_slot]  <= sfb_keep_s0;
        sfb_slot_pend[sfb_dec_slot]  <= sfb_keep_s0;
        sfb_slot_entry[sfb_dec_slot] <= sfb_alloc_entry_s0;
      end
    end
  end

  assign sfb_land_kept = |sfb_slot_pend;

  // Entries still waiting for their RAM copy. An entry freed before its copy
  // is written (a flush, or an early free) leaves the lookup at once, so the
  // lookup never sees it twice after the entry is allocated again. The stale
  // copy is still written, ahead of the new one.
  reg [LAND_SLOTS-1:0] sfb_find_match;

  always @* begin
    sfb_find_slot = {SLOT_W{1'b0}};
    for (slot = 0; slot < LAND_SLOTS; slot = slot + 1) begin
      sfb_find_match[slot] = sfb_slot_pend[slot] & (sfb_slot_entry[slot] == sfb_find_entry);
      sfb_free_match[slot] = sfb_free_valid & (sfb_slot_entry[slot] == sfb_free_entry);
      if (sfb_find_match[slot]) sfb_find_slot = sfb_find_slot | slot[SLOT_W-1:0];
    end
  end

  assign sfb_find_hit = |sfb_find_match;

  assign sfb_land_rd_beat = sfb_rd_flit[sfb_land_rd_idx*MRT_BEAT_W+:MRT_BEAT_W];

  // bypass, one flit on offer at a time
  wire sfb_byp_start;

  assign sfb_byp_start = sfb_keep_s0 & sfb_byp_allow_s0 & (sfb_byp_hold == 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_byp_valid <= 1'b0;
      sfb_byp_stack <= {MRT_STACK_W{1'b0}};
      sfb_byp_entry <= {ENTRY_W{1'b0}};
      sfb_byp_slot  <= {SLOT_W{1'b0}};
      sfb_byp_hold  <= {BYP_HOLD_W{1'b0}};
    end else begin
      sfb_byp_valid <= sfb_byp_start;
      if (sfb_byp_start) begin
        sfb_byp_stack <= sfb_alloc_stack_s0;
        sfb_byp_entry <= sfb_alloc_entry_s0;
        sfb_byp_slot  <= sfb_dec_slot;
        sfb_byp_hold  <= BYP_HOLD;
      end else if (sfb_byp_hold != 0) begin
        sfb_byp_hold <= sfb_byp_hold - 1'b1;
      end
    end
  end

  assign sfb_byp_flit = sfb_land_data[MRT_FLIT_W*sfb_byp_slot+:MRT_FLIT_W];

endmodule
