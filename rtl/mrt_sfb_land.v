// Landing storage of the store-and-forward buffer. Every received flit lands
// beat by beat in the next slot of a ring of flop slots, four gated rows of a
// beat each, and waits there for its commit decision. A correction is not
// written into the slot. The decision stores a patch record next to it, and
// one beat-pair select applies the record on the way out. The RAM copy takes
// the select in even cycles and the landing reads of mrt_txs in odd cycles.
// Slots are released in ring order once the copy is written and no landing
// read still has to fetch from them. For a cut-through copy the beats of one
// flit go to the read port as they land, straight from the receive beat, so
// no patch record is ever applied to a slot that is not decided.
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
    sfb_phase_odd,
    sfb_ram_wr_en,
    sfb_ram_wr_addr,
    sfb_ram_wr_data,
    sfb_commit_done,
    sfb_find_entry,
    sfb_find_hit,
    sfb_free_valid,
    sfb_free_entry,
    sfb_land_rd_start,
    sfb_land_rd_next,
    sfb_land_rd_busy,
    sfb_land_rd_word,
    sfb_land_kept,
    sfb_land_overflow,
    sfb_ct_want,
    sfb_ct_port_busy,
    sfb_ct_on,
    sfb_ct_beat,
    sfb_ct_first,
    sfb_ct_dec,
    sfb_ct_stack,
    sfb_ct_broken
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "mrt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PTR_W = SLOT_W + 1;
  localparam IDX_W = MRT_BEAT_IDX_W;
  localparam SYM_W = MRT_SYM_W;
  localparam POS_W = MRT_BYTE_IDX_W;
  localparam WORD_W = 2 * MRT_BEAT_W;
  localparam WORD_BYTES = WORD_W / SYM_W;
  localparam ROWS = MRT_BEATS;
  localparam HDR_BYTES = MRT_HDR_W / SYM_W;
  localparam [IDX_W-1:0] IDX_CLOSE = 2'd3;
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [PTR_W-1:0] PTR_WRAP = {1'b1, {SLOT_W{1'b0}}};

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
  input wire sfb_phase_odd;
  output wire sfb_ram_wr_en;
  output wire [ENTRY_W:0] sfb_ram_wr_addr;
  output wire [WORD_W-1:0] sfb_ram_wr_data;
  output reg sfb_commit_done;
  input wire [ENTRY_W-1:0] sfb_find_entry;
  output wire sfb_find_hit;
  input wire sfb_free_valid;
  input wire [ENTRY_W-1:0] sfb_free_entry;
  input wire sfb_land_rd_start;
  input wire sfb_land_rd_next;
  input wire sfb_land_rd_busy;
  output reg [WORD_W-1:0] sfb_land_rd_word;
  output wire sfb_land_kept;
  output wire sfb_land_overflow;
  input wire sfb_ct_want;
  input wire sfb_ct_port_busy;
  output wire sfb_ct_on;
  output wire sfb_ct_beat;
  output wire sfb_ct_first;
  output wire sfb_ct_dec;
  output reg [MRT_STACK_W-1:0] sfb_ct_stack;
  output reg sfb_ct_broken;

  // ring pointers: fill, decide, write, release (oldest first: rel, wrt, dec, fill)
  reg  [     PTR_W-1:0] sfb_fill_ptr;
  reg  [     PTR_W-1:0] sfb_dec_ptr;
  reg  [     PTR_W-1:0] sfb_wrt_ptr;
  reg  [     PTR_W-1:0] sfb_rel_ptr;
  reg                   sfb_wr_word;

  // slot state
  reg  [   ENTRY_W-1:0] sfb_slot_entry [0:LAND_SLOTS-1];
  reg  [LAND_SLOTS-1:0] sfb_slot_keep;
  reg  [LAND_SLOTS-1:0] sfb_slot_pend;

  wire [    SLOT_W-1:0] sfb_fill_slot;
  wire [    SLOT_W-1:0] sfb_dec_slot;
  wire [    SLOT_W-1:0] sfb_wrt_slot;
  wire [    SLOT_W-1:0] sfb_rel_slot;
  wire [LAND_SLOTS-1:0] sfb_wrt_onehot;
  wire [LAND_SLOTS-1:0] sfb_rel_onehot;

  assign sfb_fill_slot  = sfb_fill_ptr[SLOT_W-1:0];
  assign sfb_dec_slot   = sfb_dec_ptr[SLOT_W-1:0];
  assign sfb_wrt_slot   = sfb_wrt_ptr[SLOT_W-1:0];
  assign sfb_rel_slot   = sfb_rel_ptr[SLOT_W-1:0];
  assign sfb_wrt_onehot = {{(LAND_SLOTS - 1) {1'b0}}, 1'b1} << sfb_wrt_slot;
  assign sfb_rel_onehot = {{(LAND_SLOTS - 1) {1'b0}}, 1'b1} << sfb_rel_slot;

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

  // Storage rows. A row is written by the receive beat alone, through its
  // own clock gate, so the 16,384 storage flops carry no load mux. The rows
  // hold data only and are not reset.
  wire [LAND_SLOTS*MRT_FLIT_W-1:0] sfb_land_rows;

  genvar land_slot;
  genvar land_row;
  generate
    for (land_slot = 0; land_slot < LAND_SLOTS; land_slot = land_slot + 1) begin : g_slot
      localparam [SLOT_W-1:0] SLOT_ID = land_slot;

      for (land_row = 0; land_row < ROWS; land_row = land_row + 1) begin : g_row
        localparam [IDX_W-1:0] ROW_ID = land_row;
        wire sfb_row_load;
        wire sfb_row_clk;
        reg [MRT_BEAT_W-1:0] sfb_row_data;

        assign sfb_row_load = sfb_beat_write & (sfb_fill_slot == SLOT_ID) &
            (sfb_beat_idx == ROW_ID);

        mrt_clkgate u_row_gate (
            .clk    (clk),
            .en     (sfb_row_load),
            .test_en(1'b0),
            .gclk   (sfb_row_clk)
        );

        always @(posedge sfb_row_clk) begin
          sfb_row_data <= rxeb_rd_data;
        end

        assign sfb_land_rows[MRT_FLIT_W*land_slot+MRT_BEAT_W*land_row+:MRT_BEAT_W] = sfb_row_data;
      end
    end
  endgenerate

  // Patch records, one per slot, written at the decision. Values at bytes 0
  // to 3 are dropped here, because the corrected header already holds them
  // and a second XOR would bring back the received header.
  reg     [MRT_FIX_W-1:0] sfb_fix_values_s0;
  reg                     sfb_rec_fix       [0:LAND_SLOTS-1];
  reg     [MRT_HDR_W-1:0] sfb_rec_hdr       [0:LAND_SLOTS-1];
  reg     [MRT_FIX_W-1:0] sfb_rec_bytes     [0:LAND_SLOTS-1];
  reg     [MRT_FIX_W-1:0] sfb_rec_values    [0:LAND_SLOTS-1];

  integer                 fix_slot;

  always @* begin
    for (fix_slot = 0; fix_slot < MRT_FIX_SLOTS; fix_slot = fix_slot + 1) begin
      if (lrx_commit_fix && (lrx_commit_fix_bytes[POS_W*fix_slot+:POS_W] >= HDR_BYTES)) begin
        sfb_fix_values_s0[SYM_W*fix_slot+:SYM_W] = lrx_commit_fix_values[SYM_W*fix_slot+:SYM_W];
      end else begin
        sfb_fix_values_s0[SYM_W*fix_slot+:SYM_W] = {SYM_W{1'b0}};
      end
    end
  end

  integer record_slot;
  integer select_slot;
  integer entry_slot;
  integer match_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (record_slot = 0; record_slot < LAND_SLOTS; record_slot = record_slot + 1) begin
        sfb_rec_fix[record_slot]    <= 1'b0;
        sfb_rec_hdr[record_slot]    <= {MRT_HDR_W{1'b0}};
        sfb_rec_bytes[record_slot]  <= {MRT_FIX_W{1'b0}};
        sfb_rec_values[record_slot] <= {MRT_FIX_W{1'b0}};
      end
    end else if (lrx_commit_valid) begin
      sfb_rec_fix[sfb_dec_slot]    <= lrx_commit_fix;
      sfb_rec_hdr[sfb_dec_slot]    <= lrx_commit_fix_hdr;
      sfb_rec_bytes[sfb_dec_slot]  <= lrx_commit_fix_bytes;
      sfb_rec_values[sfb_dec_slot] <= sfb_fix_values_s0;
    end
  end

  // Beat-pair select. Even cycles read the pair the RAM copy writes, odd
  // cycles the pair a landing read fetches: pair 0 of the slot the lookup
  // finds in the accepting cycle, pair 1 two cycles later. A slot is only
  // read once it is decided, so its record is always the one of its flit.
  reg [LAND_SLOTS-1:0] sfb_find_match;
  reg [LAND_SLOTS-1:0] sfb_rd_match;
  reg [LAND_SLOTS-1:0] sfb_sel_slot;
  reg                  sfb_sel_pair;

  always @* begin
    if (!sfb_phase_odd) begin
      sfb_sel_slot = sfb_wrt_onehot;
      sfb_sel_pair = sfb_wr_word;
    end else if (sfb_land_rd_next) begin
      sfb_sel_slot = sfb_rd_match;
      sfb_sel_pair = 1'b1;
    end else begin
      sfb_sel_slot = sfb_find_match;
      sfb_sel_pair = 1'b0;
    end
  end

  reg [   WORD_W-1:0] sfb_sel_word;
  reg                 sfb_sel_fix;
  reg [MRT_HDR_W-1:0] sfb_sel_hdr;
  reg [MRT_FIX_W-1:0] sfb_sel_bytes;
  reg [MRT_FIX_W-1:0] sfb_sel_values;

  always @* begin
    sfb_sel_word   = {WORD_W{1'b0}};
    sfb_sel_fix    = 1'b0;
    sfb_sel_hdr    = {MRT_HDR_W{1'b0}};
    sfb_sel_bytes  = {MRT_FIX_W{1'b0}};
    sfb_sel_values = {MRT_FIX_W{1'b0}};
    for (select_slot = 0; select_slot < LAND_SLOTS; select_slot = select_slot + 1) begin
      if (sfb_sel_slot[select_slot] & ~sfb_sel_pair) begin
        sfb_sel_word = sfb_sel_word | sfb_land_rows[MRT_FLIT_W*select_slot+:WORD_W];
      end
      if (sfb_sel_slot[select_slot] & sfb_sel_pair) begin
        sfb_sel_word = sfb_sel_word | sfb_land_rows[MRT_FLIT_W*select_slot+WORD_W+:WORD_W];
      end
      if (sfb_sel_slot[select_slot]) begin
        sfb_sel_fix = sfb_sel_fix | sfb_rec_fix[select_slot];
        sfb_sel_hdr = sfb_sel_hdr | sfb_rec_hdr[select_slot];
        sfb_sel_bytes = sfb_sel_bytes | sfb_rec_bytes[select_slot];
        sfb_sel_values = sfb_sel_values | sfb_rec_values[select_slot];
      end
    end
  end

  // patch: error values XORed at their bytes, header replaced in pair 0
  wire [WORD_W-1:0] sfb_patch_word;

  genvar word_byte;
  generate
    for (word_byte = 0; word_byte < WORD_BYTES; word_byte = word_byte + 1) begin : g_patch
      localparam [POS_W-2:0] BYTE_ID = word_byte;
      reg [SYM_W-1:0] sfb_patch_byte;
      integer value_slot;

      always @* begin
        sfb_patch_byte = sfb_sel_word[SYM_W*word_byte+:SYM_W];
        for (value_slot = 0; value_slot < MRT_FIX_SLOTS; value_slot = value_slot + 1) begin
          if (sfb_sel_bytes[POS_W*value_slot+:POS_W] == {sfb_sel_pair, BYTE_ID}) begin
            sfb_patch_byte = sfb_patch_byte ^ sfb_sel_values[SYM_W*value_slot+:SYM_W];
          end
        end
      end

      if (word_byte < HDR_BYTES) begin : g_hdr
        assign sfb_patch_word[SYM_W*word_byte+:SYM_W] = (sfb_sel_fix & ~sfb_sel_pair) ?
            sfb_sel_hdr[SYM_W*word_byte+:SYM_W] : sfb_patch_byte;
      end else begin : g_body
        assign sfb_patch_word[SYM_W*word_byte+:SYM_W] = sfb_patch_byte;
      end
    end
  endgenerate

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
  assign sfb_ram_wr_data = sfb_patch_word;

  // landing read word, taken in odd cycles like the RAM read word
  wire sfb_rd_fetch;
  wire sfb_rd_word_clk;

  assign sfb_rd_fetch = sfb_phase_odd & (sfb_land_rd_next | (sfb_land_rd_start & sfb_find_hit));

  mrt_clkgate u_rd_gate (
      .clk    (clk),
      .en     (sfb_rd_fetch),
      .test_en(1'b0),
      .gclk   (sfb_rd_word_clk)
  );

  always @(posedge sfb_rd_word_clk) begin
    sfb_land_rd_word <= sfb_patch_word;
  end

  // release, held while a landing read still has its second pair to fetch
  wire sfb_rel_block;
  wire sfb_release;

  assign sfb_rel_block = sfb_land_rd_busy & |(sfb_rd_match & sfb_rel_onehot);
  assign sfb_release   = (sfb_rel_ptr != sfb_wrt_ptr) & ~sfb_rel_block;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_fill_ptr <= {PTR_W{1'b0}};
      sfb_dec_ptr <= {PTR_W{1'b0}};
      sfb_wrt_ptr <= {PTR_W{1'b0}};
      sfb_rel_ptr <= {PTR_W{1'b0}};
      sfb_wr_word <= 1'b0;
      sfb_commit_done <= 1'b0;
      sfb_rd_match <= {LAND_SLOTS{1'b0}};
    end else begin
      if (sfb_close) sfb_fill_ptr <= sfb_fill_ptr + PTR_ONE;
      if (lrx_commit_valid) sfb_dec_ptr <= sfb_dec_ptr + PTR_ONE;
      if (sfb_ram_wr_en) sfb_wr_word <= ~sfb_wr_word;
      if (sfb_wrt_skip | sfb_wrt_done) sfb_wrt_ptr <= sfb_wrt_ptr + PTR_ONE;
      if (sfb_release) sfb_rel_ptr <= sfb_rel_ptr + PTR_ONE;
      sfb_commit_done <= sfb_wrt_done;
      if (sfb_land_rd_start) sfb_rd_match <= sfb_find_match;
    end
  end

  // decisions
  reg [LAND_SLOTS-1:0] sfb_free_match;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_slot_keep <= {LAND_SLOTS{1'b0}};
      sfb_slot_pend <= {LAND_SLOTS{1'b0}};
      for (entry_slot = 0; entry_slot < LAND_SLOTS; entry_slot = entry_slot + 1) begin
        sfb_slot_entry[entry_slot] <= {ENTRY_W{1'b0}};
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
  always @* begin
    for (match_slot = 0; match_slot < LAND_SLOTS; match_slot = match_slot + 1) begin
      sfb_find_match[match_slot] = sfb_slot_pend[match_slot] & (sfb_slot_entry[match_slot] == sfb_find_entry);
      sfb_free_match[match_slot] = sfb_free_valid & (sfb_slot_entry[match_slot] == sfb_free_entry);
    end
  end

  assign sfb_find_hit = |sfb_find_match;

  // landing stream
  // A stream starts at the beat 0 of a payload flit while mrt_txs wants one
  // and the read port has no read beat in the next cycle, and follows that
  // slot until its closing beat. NOPs never start one, because the
  // neighbor's NOPs land between its flits and a stream given up would keep
  // mrt_txs from the flit right behind. A beat that lands while a read holds
  // the port is lost to the stream. Beats out of order, a skip beat, an early
  // closing beat or an overflow inside the flit mark the stream broken, so
  // its flit never passes, because the slot may then hold beats of two flits.
  reg              sfb_ct_on_q;
  reg              sfb_ct_open_q;
  reg  [PTR_W-1:0] sfb_ct_ptr_q;
  reg  [IDX_W-1:0] sfb_ct_idx_q;
  wire             sfb_ct_start;
  wire             sfb_ct_next;
  wire             sfb_ct_odd;

  assign sfb_ct_on = sfb_ct_on_q & sfb_ct_want;
  assign sfb_ct_start = sfb_ct_want & ~sfb_ct_on_q & sfb_beat_write & (sfb_beat_idx == {IDX_W{1'b0}}) &
      (rxeb_rd_data[MRT_HDR_TYPE_LSB+:MRT_HDR_TYPE_W] == MRT_TYPE_PAYLOAD) & ~sfb_ct_port_busy;
  assign sfb_ct_next = sfb_ct_on & sfb_ct_open_q & sfb_beat_write & (sfb_beat_idx == sfb_ct_idx_q);
  assign sfb_ct_odd = sfb_ct_on & sfb_ct_open_q & rxeb_rd_valid & ~sfb_ct_next;
  assign sfb_ct_beat = sfb_ct_start | (sfb_ct_next & ~sfb_ct_port_busy);
  assign sfb_ct_first = sfb_dec_ptr == sfb_ct_ptr_q;
  assign sfb_ct_dec = sfb_ct_on & lrx_commit_valid & sfb_ct_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfb_ct_on_q   <= 1'b0;
      sfb_ct_open_q <= 1'b0;
      sfb_ct_broken <= 1'b0;
      sfb_ct_ptr_q  <= {PTR_W{1'b0}};
      sfb_ct_idx_q  <= {IDX_W{1'b0}};
      sfb_ct_stack  <= {MRT_STACK_W{1'b0}};
    end else if (sfb_ct_start) begin
      sfb_ct_on_q   <= 1'b1;
      sfb_ct_open_q <= 1'b1;
      sfb_ct_broken <= 1'b0;
      sfb_ct_ptr_q  <= sfb_fill_ptr;
      sfb_ct_idx_q  <= {{(IDX_W - 1) {1'b0}}, 1'b1};
      sfb_ct_stack  <= rxeb_rd_data[MRT_HDR_STACK_LSB+:MRT_STACK_W];
    end else if (!sfb_ct_on) begin
      sfb_ct_on_q   <= 1'b0;
      sfb_ct_open_q <= 1'b0;
    end else if (sfb_ct_next) begin
      sfb_ct_open_q <= sfb_beat_idx != IDX_CLOSE;
      sfb_ct_idx_q  <= sfb_ct_idx_q + 1'b1;
    end else if (sfb_ct_odd) begin
      sfb_ct_open_q <= 1'b0;
      sfb_ct_broken <= 1'b1;
    end
  end

endmodule
