// Lane test results and lane maps for mrt_trn. The captured lane test is
// reduced to the good-lane mask for TRN_LANES, and three CONFIG load steps then
// turn both masks into the transmit and receive maps, one registered stage each.
module mrt_trn_lanes (
    clk,
    rst_n,
    trn_lanes_capture,
    rxln_lane_good,
    rxln_lane_id,
    trn_lanes_mask_load,
    trn_lanes_rank_load,
    trn_lanes_pick_load,
    trn_lanes_rxmap_load,
    trn_nbr_mask,
    trn_width8,
    trn_rx_lanes,
    trn_our_mask,
    trn_our_count,
    trn_nbr_count,
    trn_tx_map,
    trn_rx_map,
    trn_tx_pick,
    trn_rx_used
);

  // only part of the shared definitions is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mrt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = MRT_PHYS_LANES;
  localparam LOGICAL = MRT_LANES;
  localparam IDX_W = MRT_LANE_IDX_W;

  input wire clk;
  input wire rst_n;
  input wire trn_lanes_capture;
  input wire [LANES-1:0] rxln_lane_good;
  input wire [MRT_LANE_ID_BUS_W-1:0] rxln_lane_id;
  input wire trn_lanes_mask_load;
  input wire trn_lanes_rank_load;
  input wire trn_lanes_pick_load;
  input wire trn_lanes_rxmap_load;
  input wire [LANES-1:0] trn_nbr_mask;
  input wire trn_width8;
  output reg [LANES-1:0] trn_rx_lanes;
  output reg [LANES-1:0] trn_our_mask;
  output reg [IDX_W-1:0] trn_our_count;
  output reg [IDX_W-1:0] trn_nbr_count;
  output reg [MRT_LANE_MAP_W-1:0] trn_tx_map;
  output reg [MRT_LANE_MAP_W-1:0] trn_rx_map;
  output reg [LANES-1:0] trn_tx_pick;
  output reg [LANES-1:0] trn_rx_used;

  // lowest set lane of a mask
  function automatic [IDX_W-1:0] lowest_lane;
    input [LANES-1:0] mask;
    integer lane;
    begin
      lowest_lane = {IDX_W{1'b0}};
      for (lane = LANES - 1; lane >= 0; lane = lane - 1) begin
        if (mask[lane]) lowest_lane = lane[IDX_W-1:0];
      end
    end
  endfunction

  function automatic [IDX_W-1:0] lane_count;
    input [LANES-1:0] mask;
    integer lane;
    begin
      lane_count = {IDX_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        lane_count = lane_count + {{(IDX_W - 1) {1'b0}}, mask[lane]};
      end
    end
  endfunction

  // number of set lanes below a lane
  function automatic [IDX_W-1:0] lanes_below;
    input [LANES-1:0] mask;
    input integer limit;
    integer lane;
    begin
      lanes_below = {IDX_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (lane < limit && mask[lane]) lanes_below = lanes_below + 1'b1;
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // lane test results
  // ---------------------------------------------------------------------
  reg [LANES-1:0] trn_lane_id_q     [0:LANES-1];
  reg [LANES-1:0] trn_our_mask_next;

  // the mask is indexed by the neighbor's transmit lane seen on each lane
  always @(*) begin : p_our_mask
    integer lane;
    integer tx_lane;
    trn_our_mask_next = {LANES{1'b0}};
    for (tx_lane = 0; tx_lane < LANES; tx_lane = tx_lane + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (trn_rx_lanes[lane] && trn_lane_id_q[lane][tx_lane]) begin
          trn_our_mask_next[tx_lane] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_rx_lanes  <= {LANES{1'b0}};
      trn_our_mask  <= {LANES{1'b0}};
      trn_our_count <= {IDX_W{1'b0}};
      trn_nbr_count <= {IDX_W{1'b0}};
    end else begin
      if (trn_lanes_capture) begin
        trn_rx_lanes <= rxln_lane_good;
      end
      if (trn_lanes_mask_load) begin
        trn_our_mask <= trn_our_mask_next;
      end
      trn_our_count <= lane_count(trn_our_mask);
      trn_nbr_count <= lane_count(trn_nbr_mask);
    end
  end

  // lane ids kept one-hot, so matching a lane number is a single AND
  always @(posedge clk) begin : p_lane_id
    integer lane;
    if (trn_lanes_capture) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        trn_lane_id_q[lane] <= {{(LANES - 1) {1'b0}}, 1'b1} << rxln_lane_id[lane*IDX_W+:IDX_W];
      end
    end
  end

  // ---------------------------------------------------------------------
  // lane maps
  // ---------------------------------------------------------------------
  reg  [         IDX_W-1:0] trn_tx_rank      [  0:LANES-1];
  reg  [         IDX_W-1:0] trn_rx_rank      [  0:LANES-1];
  reg  [         LANES-1:0] trn_nbr_lane     [0:LOGICAL-1];
  reg  [         LANES-1:0] trn_pick_tx      [0:LOGICAL-1];
  reg  [         LANES-1:0] trn_pick_nbr     [0:LOGICAL-1];
  reg  [         LANES-1:0] trn_pick_rx      [0:LOGICAL-1];
  reg  [         LANES-1:0] trn_tx_pick_next;
  reg  [MRT_LANE_MAP_W-1:0] trn_tx_map_next;
  reg  [MRT_LANE_MAP_W-1:0] trn_rx_map_next;
  reg  [         LANES-1:0] trn_rx_used_next;
  wire [         IDX_W-1:0] trn_width_lanes;

  assign trn_width_lanes = trn_width8 ? 5'd8 : 5'd16;

  // ranks of the good lanes in both masks
  always @(posedge clk) begin : p_rank
    integer lane;
    if (trn_lanes_rank_load) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        trn_tx_rank[lane] <= lanes_below(trn_nbr_mask, lane);
        trn_rx_rank[lane] <= lanes_below(trn_our_mask, lane);
      end
    end
  end

  // Logical lane L goes to the good lane of rank L. Our transmit lanes come
  // from the neighbor's mask, and the neighbor's from ours, which we need to
  // find where its logical lanes land on our side. Picks are one-hot.
  always @(*) begin : p_pick
    integer lane;
    integer logical;
    for (logical = 0; logical < LOGICAL; logical = logical + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        trn_pick_tx[logical][lane] = trn_nbr_mask[lane] &&
            (trn_tx_rank[lane] == logical[IDX_W-1:0]);
        trn_pick_nbr[logical][lane] = trn_our_mask[lane] &&
            (trn_rx_rank[lane] == logical[IDX_W-1:0]);
        trn_pick_rx[logical][lane] = trn_rx_lanes[lane] &&
            (|(trn_lane_id_q[lane] & trn_nbr_lane[logical]));
      end
      trn_tx_map_next[logical*IDX_W+:IDX_W] = (logical < trn_width_lanes) ?
          lowest_lane(trn_pick_tx[logical]) : {IDX_W{1'b0}};
      trn_rx_map_next[logical*IDX_W+:IDX_W] = (logical < trn_width_lanes) ?
          lowest_lane(trn_pick_rx[logical]) : {IDX_W{1'b0}};
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      trn_tx_pick_next[lane] = trn_nbr_mask[lane] && (trn_tx_rank[lane] < trn_width_lanes);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_tx_map  <= {(LOGICAL * IDX_W) {1'b0}};
      trn_rx_map  <= {(LOGICAL * IDX_W) {1'b0}};
      trn_tx_pick <= {LANES{1'b0}};
    end else begin
      if (trn_lanes_pick_load) begin
        trn_tx_map  <= trn_tx_map_next;
        trn_tx_pick <= trn_tx_pick_next;
      end
      if (trn_lanes_rxmap_load) begin
        trn_rx_map <= trn_rx_map_next;
      end
    end
  end

  always @(posedge clk) begin : p_nbr_lane
    integer logical;
    if (trn_lanes_pick_load) begin
      for (logical = 0; logical < LOGICAL; logical = logical + 1) begin
        trn_nbr_lane[logical] <= trn_pick_nbr[logical];
      end
    end
  end

  // receive lanes in use, watched for detect loss
  always @(*) begin : p_rx_used
    integer logical;
    trn_rx_used_next = {LANES{1'b0}};
    for (logical = 0; logical < LOGICAL; logical = logical + 1) begin
      if (logical < trn_width_lanes) begin
        trn_rx_used_next = trn_rx_used_next |
            ({{(LANES - 1) {1'b0}}, 1'b1} << trn_rx_map[logical*IDX_W+:IDX_W]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_rx_used <= {LANES{1'b0}};
    end else begin
      trn_rx_used <= trn_rx_used_next;
    end
  end

endmodule
