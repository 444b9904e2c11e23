// Transmit back end of one port. Every cycle a slot is chosen (idle, a
// training set word, an SDS or a data slot) and carried through three
// registers: the slot register, the parity and scrambler stage, and the
// steered output register. RS parity is built up beat by beat, so beat 3
// leaves with its parity bytes filled without holding back the flit. A data
// slot takes its flit beat or skip set late, in stage 1 at 16 lanes and in
// stage 2 at 8 lanes, and the beat goes straight into the scrambler stage.
module mrt_ftx (
    clk,
    rst_n,
    trn_tx_mode,
    trn_tx_lanes,
    trn_tx_width8,
    trn_tx_map,
    ftx_beat_ready,
    txs_beat_kind,
    txs_beat_idx,
    txs_beat_data,
    ftx_tx_data,
    ftx_tx_idle,
    ftx_ts_end,
    ftx_data_active
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, only some used here
  `include "mrt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MAP_W = MRT_LANES * MRT_LANE_IDX_W;
  localparam LFSR_ALL_W = MRT_LANES * MRT_LFSR_W;
  localparam PARITY_W = MRT_BEAT_W - MRT_PARITY_BEAT3_LSB;
  localparam TS_WORD_W = 3;
  localparam STATE_W = 2;
  localparam LANE_NUM_W = 8;
  localparam [TS_WORD_W-1:0] TS_LAST_WORD = MRT_TS_WORDS[TS_WORD_W-1:0] - 1'b1;
  localparam [MRT_BEAT_IDX_W-1:0] LAST_BEAT = MRT_BEATS[1:0] - 1'b1;

  localparam [MRT_LANE_MODE_W-1:0] MODE_IDLE = 2'd0;
  localparam [MRT_LANE_MODE_W-1:0] MODE_TRAIN = 2'd1;
  localparam [MRT_LANE_MODE_W-1:0] MODE_DATA = 2'd2;

  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_TS = 2'd1;
  localparam [STATE_W-1:0] ST_SDS = 2'd2;
  localparam [STATE_W-1:0] ST_DATA = 2'd3;

  localparam SLOT_W = 3;
  localparam [SLOT_W-1:0] SLOT_IDLE = 3'd0;
  localparam [SLOT_W-1:0] SLOT_TS = 3'd1;
  localparam [SLOT_W-1:0] SLOT_SDS = 3'd2;
  localparam [SLOT_W-1:0] SLOT_SKIP = 3'd3;
  localparam [SLOT_W-1:0] SLOT_FLIT = 3'd4;
  localparam [SLOT_W-1:0] SLOT_PEND = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire [MRT_LANE_MODE_W-1:0] trn_tx_mode;
  input wire [MRT_PHYS_LANES-1:0] trn_tx_lanes;
  input wire trn_tx_width8;
  input wire [MAP_W-1:0] trn_tx_map;
  output wire ftx_beat_ready;
  input wire [MRT_TXKIND_W-1:0] txs_beat_kind;
  input wire [MRT_BEAT_IDX_W-1:0] txs_beat_idx;
  input wire [MRT_BEAT_W-1:0] txs_beat_data;
  output reg [MRT_PHY_W-1:0] ftx_tx_data;
  output reg [MRT_PHYS_LANES-1:0] ftx_tx_idle;
  output reg ftx_ts_end;
  output reg ftx_data_active;

  function [MRT_LFSR_W+MRT_LANE_W-1:0] lfsr_word;
    input [MRT_LFSR_W-1:0] state;
    integer step;
    reg [MRT_LFSR_W-1:0] next;
    reg [MRT_LANE_W-1:0] keystream;
    begin
      next = state;
      for (step = 0; step < MRT_LANE_W; step = step + 1) begin
        keystream[step] = next[MRT_LFSR_W-1];
        next = {next[MRT_LFSR_W-2:0], next[MRT_LFSR_W-1] ^ next[MRT_LFSR_TAP]};
      end
      lfsr_word = {next, keystream};
    end
  endfunction

  function [MRT_LANE_W-1:0] ts_word;
    input [TS_WORD_W-1:0] word;
    input [LANE_NUM_W-1:0] lane;
    begin
      case (word)
        3'd0: ts_word = MRT_TS_MARKER;
        3'd1: ts_word = {MRT_TS_ID_TAG, ~lane, lane};
        3'd2: ts_word = MRT_TS_FILL_2;
        3'd3: ts_word = MRT_TS_FILL_3;
        3'd4: ts_word = MRT_TS_FILL_4;
        3'd5: ts_word = MRT_TS_FILL_5;
        3'd6: ts_word = MRT_TS_FILL_6;
        default: ts_word = MRT_TS_FILL_7;
      endcase
    end
  endfunction

  // configuration, static while in use
  reg [          MRT_PHYS_LANES-1:0] ftx_lanes_q;
  reg                                ftx_width8_q;
  reg [                   MAP_W-1:0] ftx_map_q;
  reg [MRT_PHYS_LANES*MRT_LANES-1:0] ftx_steer_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftx_lanes_q  <= {MRT_PHYS_LANES{1'b0}};
      ftx_width8_q <= 1'b0;
      ftx_map_q    <= {MAP_W{1'b0}};
    end else begin
      ftx_lanes_q  <= trn_tx_lanes;
      ftx_width8_q <= trn_tx_width8;
      ftx_map_q    <= trn_tx_map;
    end
  end

  // steering select, one hot per physical lane
  genvar phys;
  genvar logical;
  generate
    for (phys = 0; phys < MRT_PHYS_LANES; phys = phys + 1) begin : g_steer_phys
      for (logical = 0; logical < MRT_LANES; logical = logical + 1) begin : g_steer_log
        wire ftx_hit = (ftx_map_q[MRT_LANE_IDX_W*logical+:MRT_LANE_IDX_W] == phys) &&
            (!ftx_width8_q || (logical < MRT_LANES / 2));
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            ftx_steer_q[MRT_LANES*phys+logical] <= 1'b0;
          end else begin
            ftx_steer_q[MRT_LANES*phys+logical] <= ftx_hit;
          end
        end
      end
    end
  endgenerate

  // We leave idle only in odd cycles of the sfb RAM phase. This flop is a
  // copy of the sfb phase flop, on the same core reset. Training sets, SDS,
  // skip sets and 8-lane beats all take an even number of cycles, so every
  // 8-lane beat is then taken in the even cycle right after a read returns its
  // first beat to mrt_txs, and no flit waits a cycle for the ready phase.
  reg ftx_ram_phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftx_ram_phase_q <= 1'b0;
    end else begin
      ftx_ram_phase_q <= ~ftx_ram_phase_q;
    end
  end

  // slot sequencer
  reg  [  STATE_W-1:0] ftx_state_q;
  reg  [TS_WORD_W-1:0] ftx_ts_word_q;
  reg                  ftx_half_q;
  reg  [  STATE_W-1:0] ftx_state_d;
  reg  [TS_WORD_W-1:0] ftx_ts_word_d;
  reg                  ftx_half_d;
  reg  [   SLOT_W-1:0] ftx_slot;
  wire                 ftx_beat_end;
  wire                 ftx_take_flit;
  wire                 ftx_decide_s1;
  wire                 ftx_decide_s2;

  // A data slot goes down the pipeline as SLOT_PEND. At 16 lanes it takes its
  // beat when it reaches stage 1, and at 8 lanes when its first half reaches
  // stage 2 while the second half is in stage 1. Either way the beat goes
  // straight into stage 2, and at 8 lanes also to the output register, so a
  // beat offered late still leaves as early as the pipeline allows. A skip set
  // goes out if no beat is offered, so the line stays legal.
  assign ftx_beat_end   = !ftx_width8_q || ftx_half_q;
  assign ftx_beat_ready = ftx_width8_q ? ftx_decide_s2 : ftx_decide_s1;
  assign ftx_take_flit  = ftx_beat_ready && (txs_beat_kind == MRT_TXK_FLIT);

  always @(*) begin
    case (ftx_state_q)
      ST_TS:   ftx_slot = SLOT_TS;
      ST_SDS:  ftx_slot = SLOT_SDS;
      ST_DATA: ftx_slot = SLOT_PEND;
      default: ftx_slot = SLOT_IDLE;
    endcase
  end

  always @(*) begin
    ftx_state_d   = ftx_state_q;
    ftx_ts_word_d = ftx_ts_word_q;
    ftx_half_d    = 1'b0;
    case (ftx_state_q)
      ST_IDLE: begin
        ftx_ts_word_d = {TS_WORD_W{1'b0}};
        if ((trn_tx_mode == MODE_TRAIN) && ftx_ram_phase_q) begin
          ftx_state_d = ST_TS;
        end else if ((trn_tx_mode == MODE_DATA) && ftx_ram_phase_q) begin
          ftx_state_d = ST_SDS;
        end
      end
      ST_TS: begin
        ftx_ts_word_d = ftx_ts_word_q + 1'b1;
        if ((ftx_ts_word_q == TS_LAST_WORD) && (trn_tx_mode == MODE_DATA)) begin
          ftx_state_d = ST_SDS;
        end
      end
      ST_SDS: begin
        if (!ftx_beat_end) begin
          ftx_half_d = 1'b1;
        end else if (trn_tx_mode == MODE_TRAIN) begin
          ftx_state_d = ST_TS;
        end else begin
          ftx_state_d = ST_DATA;
        end
      end
      default: begin
        if (!ftx_beat_end) begin
          ftx_half_d = 1'b1;
        end else if (trn_tx_mode == MODE_TRAIN) begin
          ftx_state_d   = ST_TS;
          ftx_ts_word_d = {TS_WORD_W{1'b0}};
        end
      end
    endcase
    if (trn_tx_mode == MODE_IDLE) begin
      ftx_state_d = ST_IDLE;
      ftx_half_d  = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftx_state_q   <= ST_IDLE;
      ftx_ts_word_q <= {TS_WORD_W{1'b0}};
      ftx_half_q    <= 1'b0;
    end else begin
      ftx_state_q   <= ftx_state_d;
      ftx_ts_word_q <= ftx_ts_word_d;
      ftx_half_q    <= ftx_half_d;
    end
  end

  // stage 1: slot register
  reg [   SLOT_W-1:0] ftx_slot_s1;
  reg [TS_WORD_W-1:0] ftx_ts_word_s1;
  reg                 ftx_half_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftx_slot_s1    <= SLOT_IDLE;
      ftx_ts_word_s1 <= {TS_WORD_W{1'b0}};
      ftx_half_s1    <= 1'b0;
    end else begin
      ftx_slot_s1    <= ftx_slot;
      ftx_ts_word_s1 <= ftx_ts_word_q;
      ftx_half_s1    <= ftx_half_q;
    end
  end

  // stage 2: RS parity and scrambling of the beat taken in this cycle
  reg  [        SLOT_W-1:0] ftx_slot_s2;
  reg                       ftx_half_s2;
  wire                      ftx_scramble;
  wire [    MRT_BEAT_W-1:0] ftx_beat_in;
  wire [MRT_BEAT_IDX_W-1:0] ftx_idx_in;
  wire                      ftx_last_in;
  wire [    MRT_BEAT_W-1:0] ftx_rs_in;
  wire [      PARITY_W-1:0] ftx_rs_acc_in;
  wire [      PARITY_W-1:0] ftx_parity;
  wire [    MRT_BEAT_W-1:0] ftx_beat_par;
  reg  [      PARITY_W-1:0] ftx_rs_acc_q;

  assign ftx_decide_s1 = (ftx_slot_s1 == SLOT_PEND) && !ftx_width8_q;
  assign ftx_decide_s2 = (ftx_slot_s2 == SLOT_PEND) && !ftx_half_s2 &&
      (ftx_slot_s1 == SLOT_PEND) && ftx_half_s1;
  assign ftx_scramble = ftx_take_flit;
  assign ftx_beat_in = txs_beat_data;
  assign ftx_idx_in = txs_beat_idx;
  assign ftx_last_in = (ftx_idx_in == LAST_BEAT);
  assign ftx_rs_in = ftx_last_in ?
      {{PARITY_W{1'b0}}, ftx_beat_in[MRT_PARITY_BEAT3_LSB-1:0]} : ftx_beat_in;
  assign ftx_rs_acc_in = (ftx_idx_in == 2'd0) ? {PARITY_W{1'b0}} : ftx_rs_acc_q;
  assign ftx_beat_par = ftx_last_in ?
      {ftx_parity, ftx_beat_in[MRT_PARITY_BEAT3_LSB-1:0]} : ftx_beat_in;

  mrt_ftx_rs u_rs (
      .rs_beat  (ftx_rs_in),
      .rs_acc   (ftx_rs_acc_in),
      .rs_parity(ftx_parity)
  );

  always @(posedge clk) begin
    if (ftx_scramble) begin
      ftx_rs_acc_q <= ftx_parity;
    end
  end

  reg  [LFSR_ALL_W-1:0] ftx_lfsr_q;
  wire [LFSR_ALL_W-1:0] ftx_lfsr_next;
  wire [MRT_BEAT_W-1:0] ftx_keystream;

  generate
    for (logical = 0; logical < MRT_LANES; logical = logical + 1) begin : g_lfsr
      assign {ftx_lfsr_next[MRT_LFSR_W*logical+:MRT_LFSR_W],
              ftx_keystream[MRT_LANE_W*logical+:MRT_LANE_W]} =
          lfsr_word(
          ftx_lfsr_q[MRT_LFSR_W*logical+:MRT_LFSR_W]
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftx_lfsr_q <= MRT_LFSR_SEEDS;
    end else if (ftx_slot_s1 == SLOT_SDS) begin
      ftx_lfsr_q <= MRT_LFSR_SEEDS;
    end else if (ftx_scramble) begin
      ftx_lfsr_q <= ftx_lfsr_next;
    end
  end

  reg [ TS_WORD_W-1:0] ftx_ts_word_s2;
  reg [MRT_BEAT_W-1:0] ftx_beat_s2;

  // a 16-lane slot, or the second half of an 8-lane one, follows as a flit beat
  // or a skip set once decided
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftx_slot_s2    <= SLOT_IDLE;
      ftx_ts_word_s2 <= {TS_WORD_W{1'b0}};
      ftx_half_s2    <= 1'b0;
    end else begin
      if (ftx_decide_s1 || ftx_decide_s2) begin
        ftx_slot_s2 <= ftx_take_flit ? SLOT_FLIT : SLOT_SKIP;
      end else begin
        ftx_slot_s2 <= ftx_slot_s1;
      end
      ftx_ts_word_s2 <= ftx_ts_word_s1;
      ftx_half_s2    <= ftx_half_s1;
    end
  end

  always @(posedge clk) begin
    if (ftx_scramble) begin
      ftx_beat_s2 <= ftx_beat_par ^ ftx_keystream;
    end
  end

  // stage 3: logical words, steering and output register
  wire [MRT_BEAT_W-1:0] ftx_logical_s2;
  wire                  ftx_second_half_s2;

  assign ftx_second_half_s2 = ftx_width8_q && ftx_half_s2;

  generate
    for (logical = 0; logical < MRT_LANES; logical = logical + 1) begin : g_logical
      localparam UPPER = (logical < MRT_LANES / 2) ? logical + MRT_LANES / 2 : logical;
      reg [MRT_LANE_W-1:0] ftx_word;
      always @(*) begin
        case (ftx_slot_s2)
          SLOT_SDS:  ftx_word = MRT_SDS_WORD;
          SLOT_SKIP: ftx_word = MRT_SKIP_WORD;
          SLOT_PEND: begin
            ftx_word = (ftx_decide_s2 && ftx_take_flit) ?
                txs_beat_data[MRT_LANE_W*logical+:MRT_LANE_W] ^
                ftx_keystream[MRT_LANE_W*logical+:MRT_LANE_W] : MRT_SKIP_WORD;
          end
          default: begin
            ftx_word = ftx_second_half_s2 ? ftx_beat_s2[MRT_LANE_W*UPPER+:MRT_LANE_W] :
                ftx_beat_s2[MRT_LANE_W*logical+:MRT_LANE_W];
          end
        endcase
      end
      assign ftx_logical_s2[MRT_LANE_W*logical+:MRT_LANE_W] = ftx_word;
    end

    for (phys = 0; phys < MRT_PHYS_LANES; phys = phys + 1) begin : g_phys
      localparam [LANE_NUM_W-1:0] LANE_NUM = phys;
      reg [MRT_LANE_W-1:0] ftx_steered;
      reg [MRT_LANE_W-1:0] ftx_word;
      integer source;
      always @(*) begin
        ftx_steered = {MRT_LANE_W{1'b0}};
        for (source = 0; source < MRT_LANES; source = source + 1) begin
          ftx_steered = ftx_steered | ({MRT_LANE_W{ftx_steer_q[MRT_LANES*phys+source]}} &
              ftx_logical_s2[MRT_LANE_W*source+:MRT_LANE_W]);
        end
        case (ftx_slot_s2)
          SLOT_IDLE: ftx_word = {MRT_LANE_W{1'b0}};
          SLOT_TS:   ftx_word = ts_word(ftx_ts_word_s2, LANE_NUM);
          default:   ftx_word = ftx_steered;
        endcase
        if (!ftx_lanes_q[phys]) begin
          ftx_word = {MRT_LANE_W{1'b0}};
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ftx_tx_data[MRT_LANE_W*phys+:MRT_LANE_W] <= {MRT_LANE_W{1'b0}};
          ftx_tx_idle[phys] <= 1'b1;
        end else begin
          ftx_tx_data[MRT_LANE_W*phys+:MRT_LANE_W] <= ftx_word;
          ftx_tx_idle[phys] <= (ftx_slot_s2 == SLOT_IDLE) || !ftx_lanes_q[phys];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftx_ts_end      <= 1'b0;
      ftx_data_active <= 1'b0;
    end else begin
      ftx_ts_end <= (ftx_slot_s2 == SLOT_TS) && (ftx_ts_word_s2 == TS_LAST_WORD);
      ftx_data_active <= (ftx_slot_s2 == SLOT_FLIT) || (ftx_slot_s2 == SLOT_SKIP) ||
          (ftx_slot_s2 == SLOT_PEND);
    end
  end

endmodule
