// Register block testbench with a register model typed from the register table.
module tb_csr;

  /* verilator lint_off WIDTHEXPAND */  // checks compare values of any width through one 64-bit helper
  /* verilator lint_off UNUSEDSIGNAL */  // many tests ignore the read data and error a task returns
  /* verilator lint_off PROCASSINIT */  // stimulus starts from its declared value before tasks drive it
  /* verilator lint_off BLKSEQ */  // the model and the stimulus are clocked processes with blocking updates



  parameter int NUM_STACKS = 4;
  parameter int SFB_DEPTH = 64;
  parameter int RPLY_DEPTH = 64;
  parameter int EB_DEPTH = 8;

  // register map
  localparam bit [11:0] ID = 12'h000;
  localparam bit [11:0] PARAM = 12'h004;
  localparam bit [11:0] CTRL = 12'h008;
  localparam bit [11:0] SKIP_INTERVAL = 12'h00C;
  localparam bit [11:0] REPLAY_TIMEOUT = 12'h010;
  localparam bit [11:0] RETRAIN_CFG = 12'h014;
  localparam bit [11:0] DRR_QUANTUM = 12'h018;
  localparam bit [11:0] POOL_CAP = 12'h01C;
  localparam bit [11:0] LP_CFG = 12'h020;
  localparam bit [11:0] CT_CTRL = 12'h024;
  localparam bit [11:0] A_STATUS = 12'h040;
  localparam bit [11:0] A_RX_LANES = 12'h044;
  localparam bit [11:0] A_TX_LANES = 12'h048;
  localparam bit [11:0] B_STATUS = 12'h050;
  localparam bit [11:0] B_RX_LANES = 12'h054;
  localparam bit [11:0] B_TX_LANES = 12'h058;
  localparam bit [11:0] LP_STATUS = 12'h060;
  localparam bit [11:0] IRQ_STATUS = 12'h080;
  localparam bit [11:0] IRQ_ENABLE = 12'h084;
  localparam bit [11:0] IRQ_DEST = 12'h088;
  localparam bit [11:0] ERRLOG_CODE = 12'h08C;
  localparam bit [11:0] ERRLOG_DETAIL = 12'h090;
  localparam bit [11:0] HOP_BASE[2] = '{12'h100, 12'h140};
  localparam bit [11:0] NULLIFIED[2] = '{12'h180, 12'h190};
  localparam bit [11:0] CT_GOOD[2] = '{12'h184, 12'h194};
  localparam bit [11:0] CT_NULL[2] = '{12'h188, 12'h198};
  localparam bit [11:0] LANE_BASE[2] = '{12'h200, 12'h280};

  localparam bit [31:0] ID_VALUE = 32'h4D52_5401;
  localparam int POOL = SFB_DEPTH - 4 * NUM_STACKS;
  localparam bit [31:0] PARAM_VALUE = {
    3'd0, 5'(EB_DEPTH), 8'(RPLY_DEPTH), 8'(SFB_DEPTH), 5'd0, 3'(NUM_STACKS)
  };
  localparam bit [31:0] POOL_CAP_RESET = {4{8'(POOL / 2)}};

  // sideband opcodes
  localparam bit [3:0] OP_REG_RD = 4'h2;
  localparam bit [3:0] OP_REG_WR = 4'h3;
  localparam bit [3:0] OP_REG_CPL = 4'h4;
  localparam bit [3:0] OP_ERR_RPT = 4'h8;
  localparam bit [3:0] OP_IRQ = 4'h9;

  // one sideband message takes at least 288 cycles
  localparam int MSG_GAP = 290;

  // An access held by reset is carried out at the first edge with the core
  // out of reset (the third after rst_n rises) and completes on the fourth.
  localparam int RESET_COMPLETE_EDGE = 4;

  localparam longint COUNTER_MAX = 64'h0000_0000_FFFF_FFFF;

  // ---------------------------------------------------------------------
  // design
  // ---------------------------------------------------------------------
  logic         clk = 1'b0;

  // core reset as the top level makes it, released on the second clk edge;
  // the resets start high so that asserting rst_n at time 0 is an edge
  /* verilator lint_off SYNCASYNCNET */  // the model and the bound checkers sample the resets
  logic         rst_n_in = 1'b1;
  logic         core_rst_meta = 1'b1;
  logic         core_rst_n = 1'b1;
  /* verilator lint_on SYNCASYNCNET */

  logic [ 11:0] paddr = '0;
  logic         psel = 1'b0;
  logic         penable = 1'b0;
  logic         pwrite = 1'b0;
  logic [ 31:0] pwdata = '0;
  logic [  3:0] pstrb = '0;
  logic [  2:0] pprot = '0;
  wire  [ 31:0] prdata;
  wire          pready;
  wire          pslverr;
  wire          irq;

  logic         rx_valid             [2] = '{1'b0, 1'b0};
  logic [ 51:0] rx_msg               [2] = '{52'd0, 52'd0};
  wire          tx_valid             [2];
  wire  [ 51:0] tx_msg               [2];
  logic         tx_ready             [2] = '{1'b1, 1'b1};

  wire          cfg_a_en;
  wire          cfg_b_en;
  wire          cfg_lp_en;
  wire  [ 12:0] cfg_skip_interval;
  wire  [ 15:0] cfg_replay_timeout;
  wire  [  7:0] cfg_err_limit;
  wire  [  3:0] cfg_retrain_limit;
  wire  [ 15:0] cfg_idle_limit;
  wire  [ 31:0] cfg_drr_quantum;
  wire  [ 31:0] cfg_pool_cap;
  wire  [ 15:0] cfg_lp_timeout;
  wire          cfg_a_retrain;
  wire          cfg_b_retrain;
  wire          cfg_wake;
  wire          cfg_ct_ab_en;
  wire          cfg_ct_ba_en;

  logic [  3:0] sts_state            [2] = '{4'd0, 4'd0};
  logic         sts_width8           [2] = '{1'b0, 1'b0};
  logic         sts_kept             [2] = '{1'b0, 1'b0};
  logic         sts_null_ok          [2] = '{1'b0, 1'b0};
  logic [  4:0] sts_eb_fill          [2] = '{5'd0, 5'd0};
  logic [ 17:0] sts_rx_lanes         [2] = '{18'd0, 18'd0};
  logic [ 17:0] sts_tx_lanes         [2] = '{18'd0, 18'd0};
  logic [  2:0] sts_lp = '0;

  logic [ 15:0] evt                  [2] = '{16'd0, 16'd0};
  logic [  2:0] evt_corrected        [2] = '{3'd0, 3'd0};
  logic [ 17:0] evt_lane             [2] = '{18'd0, 18'd0};
  logic         evt_lane_add         [2] = '{1'b0, 1'b0};
  logic [197:0] evt_lane_errors      [2] = '{198'd0, 198'd0};
  logic         evt_dropped_both     [2] = '{1'b0, 1'b0};
  logic         evt_nullified        [2] = '{1'b0, 1'b0};
  logic         evt_ct_good          [2] = '{1'b0, 1'b0};
  logic         evt_ct_null          [2] = '{1'b0, 1'b0};
  logic [ 13:0] irq_evt = '0;
  logic         err_valid            [2] = '{1'b0, 1'b0};
  logic [  7:0] err_code             [2] = '{8'd0, 8'd0};
  logic [ 31:0] err_detail           [2] = '{32'd0, 32'd0};

  always #1.111ns clk = ~clk;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      core_rst_meta <= 1'b0;
      core_rst_n    <= 1'b0;
    end else begin
      core_rst_meta <= 1'b1;
      core_rst_n    <= core_rst_meta;
    end
  end
  mrt_csr #(
      .NUM_STACKS(NUM_STACKS),
      .SFB_DEPTH (SFB_DEPTH),
      .RPLY_DEPTH(RPLY_DEPTH),
      .EB_DEPTH  (EB_DEPTH)
  ) dut (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .sb_csr_a_rx_valid (rx_valid[0]),
      .sb_csr_a_rx_msg   (rx_msg[0]),
      .csr_sb_a_tx_valid (tx_valid[0]),
      .csr_sb_a_tx_msg   (tx_msg[0]),
      .sb_csr_a_tx_ready (tx_ready[0]),
      .sb_csr_b_rx_valid (rx_valid[1]),
      .sb_csr_b_rx_msg   (rx_msg[1]),
      .csr_sb_b_tx_valid (tx_valid[1]),
      .csr_sb_b_tx_msg   (tx_msg[1]),
      .sb_csr_b_tx_ready (tx_ready[1]),
      .cfg_a_en          (cfg_a_en),
      .cfg_b_en          (cfg_b_en),
      .cfg_lp_en         (cfg_lp_en),
      .cfg_skip_interval (cfg_skip_interval),
      .cfg_replay_timeout(cfg_replay_timeout),
      .cfg_err_limit     (cfg_err_limit),
      .cfg_retrain_limit (cfg_retrain_limit),
      .cfg_idle_limit    (cfg_idle_limit),
      .cfg_drr_quantum   (cfg_drr_quantum),
      .cfg_pool_cap      (cfg_pool_cap),
      .cfg_lp_timeout    (cfg_lp_timeout),
      .cfg_a_retrain     (cfg_a_retrain),
      .cfg_b_retrain     (cfg_b_retrain),
      .cfg_wake          (cfg_wake),
      .cfg_ct_ab_en      (cfg_ct_ab_en),
      .cfg_ct_ba_en      (cfg_ct_ba_en),
      .sts_a_state       (sts_state[0]),
      .sts_a_width8      (sts_width8[0]),
      .sts_a_kept        (sts_kept[0]),
      .sts_a_null_ok     (sts_null_ok[0]),
      .sts_a_eb_fill     (sts_eb_fill[0]),
      .sts_a_rx_lanes    (sts_rx_lanes[0]),
      .sts_a_tx_lanes    (sts_tx_lanes[0]),
      .sts_b_state       (sts_state[1]),
      .sts_b_width8      (sts_width8[1]),
      .sts_b_kept        (sts_kept[1]),
      .sts_b_null_ok     (sts_null_ok[1]),
      .sts_b_eb_fill     (sts_eb_fill[1]),
      .sts_b_rx_lanes    (sts_rx_lanes[1]),
      .sts_b_tx_lanes    (sts_tx_lanes[1]),
      .sts_lp            (sts_lp),
      .evt_a             (evt[0]),
      .evt_a_corrected   (evt_corrected[0]),
      .evt_a_lane        (evt_lane[0]),
      .evt_a_lane_add    (evt_lane_add[0]),
      .evt_a_lane_errors (evt_lane_errors[0]),
      .evt_a_dropped_both(evt_dropped_both[0]),
      .evt_a_nullified   (evt_nullified[0]),
      .evt_a_ct_good     (evt_ct_good[0]),
      .evt_a_ct_null     (evt_ct_null[0]),
      .evt_b             (evt[1]),
      .evt_b_corrected   (evt_corrected[1]),
      .evt_b_lane        (evt_lane[1]),
      .evt_b_lane_add    (evt_lane_add[1]),
      .evt_b_lane_errors (evt_lane_errors[1]),
      .evt_b_dropped_both(evt_dropped_both[1]),
      .evt_b_nullified   (evt_nullified[1]),
      .evt_b_ct_good     (evt_ct_good[1]),
      .evt_b_ct_null     (evt_ct_null[1]),
      .irq_evt           (irq_evt),
      .err_a_valid       (err_valid[0]),
      .err_a_code        (err_code[0]),
      .err_a_detail      (err_detail[0]),
      .err_b_valid       (err_valid[1]),
      .err_b_code        (err_code[1]),
      .err_b_detail      (err_detail[1])
  );

  // ---------------------------------------------------------------------
  // results
  // ---------------------------------------------------------------------
  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  int seed = 1;
  int max_cycles = 400000;
  int random_count = 10000;

  function automatic void fail(input string what);
    errors++;
    if (errors <= 30) $display("ERROR %s (cycle %0d)", what, cycle);
  endfunction

  function automatic void expect_eq(input string what, input longint seen, input longint expected);
    checks++;
    if (seen != expected) fail($sformatf("%s: seen 0x%0h, expected 0x%0h", what, seen, expected));
  endfunction

  // ---------------------------------------------------------------------
  // APB requester state shared with the model
  // ---------------------------------------------------------------------
  bit apb_want = 1'b0;
  bit apb_w;
  bit [11:0] apb_a;
  bit [31:0] apb_d;
  bit [3:0] apb_s;
  bit [31:0] exp_prdata;
  bit exp_pslverr;

  // received messages by port and tag, for typed checks
  bit [51:0] got_cpl[2][16];
  bit got_cpl_valid[2][16];
  bit [51:0] got_last[2][$];
  bit err_dummy;
  bit [31:0] exp_dummy;

  // ---------------------------------------------------------------------
  // register model
  // ---------------------------------------------------------------------
  bit m_a_en, m_b_en, m_lp_en;
  bit [12:0] m_skip;
  bit [15:0] m_timeout;
  bit [31:0] m_retrain, m_quantum, m_pool;
  bit [15:0] m_lp_cfg;
  bit [1:0] m_ct_ctrl;
  bit [13:0] m_irq_status, m_irq_enable;
  bit [2:0] m_irq_dest;
  bit m_log_valid, m_log_port;
  bit [7:0] m_log_code;
  bit [31:0] m_log_detail;
  longint m_hop[2][16];
  longint m_lane[2][18];
  longint m_null[2];
  longint m_ct_good[2];
  longint m_ct_null[2];
  bit m_a_retrain, m_b_retrain, m_wake;
  bit m_irq_pin;
  bit m_irq_sent[2];
  bit [51:0] exp_msg[2][$];

  function automatic void model_reset();
    m_a_en = 1'b1;
    m_b_en = 1'b1;
    m_lp_en = 1'b0;
    m_skip = 13'd1024;
    m_timeout = 16'd1024;
    m_retrain = 32'h1000_0408;
    m_quantum = 32'h0101_0101;
    m_pool = POOL_CAP_RESET;
    m_lp_cfg = 16'h0400;
    m_ct_ctrl = 2'b00;
    m_irq_status = '0;
    m_irq_enable = '0;
    m_irq_dest = 3'b001;
    m_log_valid = 1'b0;
    m_log_port = 1'b0;
    m_log_code = '0;
    m_log_detail = '0;
    foreach (m_hop[p, i]) m_hop[p][i] = 0;
    foreach (m_lane[p, i]) m_lane[p][i] = 0;
    m_null = '{0, 0};
    m_ct_good = '{0, 0};
    m_ct_null = '{0, 0};
    m_a_retrain = 1'b0;
    m_b_retrain = 1'b0;
    m_wake = 1'b0;
    m_irq_pin = 1'b0;
    m_irq_sent = '{1'b0, 1'b0};
    exp_msg[0].delete();
    exp_msg[1].delete();
    pend_req[0].delete();
    pend_req[1].delete();
    foreach (got_cpl_valid[p, t]) got_cpl_valid[p][t] = 1'b0;
  endfunction

  function automatic longint saturate(input longint value);
    return (value > COUNTER_MAX) ? COUNTER_MAX : value;
  endfunction

  function automatic bit [31:0] byte_mask(input bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic bit [31:0] ctrl_value();
    return {27'd0, m_lp_en, 2'd0, m_b_en, m_a_en};
  endfunction

  // one register access as the register table defines it
  function automatic void model_access(input bit write, input bit [11:0] byte_addr,
                                       input bit [31:0] wdata, input bit [3:0] strb,
                                       output bit [31:0] rdata, output bit err);
    bit [11:0] addr = {byte_addr[11:2], 2'b00};
    bit [31:0] mask = byte_mask(strb);
    bit [31:0] ones = wdata & mask;
    bit [31:0] value = '0;
    bit mapped = 1'b1;
    bit read_only = 1'b0;
    int port, index;
    bit counter = 1'b0;
    bit lane = 1'b0;
    bit null_counter = 1'b0;
    bit ct_good_counter = 1'b0;
    bit ct_null_counter = 1'b0;

    if (addr >= 12'h100 && addr < 12'h180) begin
      port = (addr >= 12'h140) ? 1 : 0;
      index = (addr - HOP_BASE[port]) / 4;
      value = 32'(m_hop[port][index]);
      counter = 1'b1;
      read_only = 1'b1;
    end else if ((addr >= 12'h200 && addr <= 12'h244) || (addr >= 12'h280 && addr <= 12'h2C4)) begin
      port = (addr >= 12'h280) ? 1 : 0;
      index = (addr - LANE_BASE[port]) / 4;
      value = 32'(m_lane[port][index]);
      lane = 1'b1;
      read_only = 1'b1;
    end else begin
      case (addr)
        ID: begin
          value = ID_VALUE;
          read_only = 1'b1;
        end
        PARAM: begin
          value = PARAM_VALUE;
          read_only = 1'b1;
        end
        CTRL: value = ctrl_value();
        SKIP_INTERVAL: value = {19'd0, m_skip};
        REPLAY_TIMEOUT: value = {16'd0, m_timeout};
        RETRAIN_CFG: value = m_retrain;
        DRR_QUANTUM: value = m_quantum;
        POOL_CAP: value = m_pool;
        LP_CFG: value = {16'd0, m_lp_cfg};
        CT_CTRL: value = {30'd0, m_ct_ctrl};
        A_STATUS, B_STATUS: begin
          port = (addr == B_STATUS) ? 1 : 0;
          value = {
            19'd0,
            sts_eb_fill[port],
            1'd0,
            sts_null_ok[port],
            sts_kept[port],
            sts_width8[port],
            sts_state[port]
          };
          read_only = 1'b1;
        end
        NULLIFIED[0], NULLIFIED[1]: begin
          port = (addr == NULLIFIED[1]) ? 1 : 0;
          value = 32'(m_null[port]);
          null_counter = 1'b1;
          read_only = 1'b1;
        end
        CT_GOOD[0], CT_GOOD[1]: begin
          port = (addr == CT_GOOD[1]) ? 1 : 0;
          value = 32'(m_ct_good[port]);
          ct_good_counter = 1'b1;
          read_only = 1'b1;
        end
        CT_NULL[0], CT_NULL[1]: begin
          port = (addr == CT_NULL[1]) ? 1 : 0;
          value = 32'(m_ct_null[port]);
          ct_null_counter = 1'b1;
          read_only = 1'b1;
        end
        A_RX_LANES: begin
          value = {14'd0, sts_rx_lanes[0]};
          read_only = 1'b1;
        end
        A_TX_LANES: begin
          value = {14'd0, sts_tx_lanes[0]};
          read_only = 1'b1;
        end
        B_RX_LANES: begin
          value = {14'd0, sts_rx_lanes[1]};
          read_only = 1'b1;
        end
        B_TX_LANES: begin
          value = {14'd0, sts_tx_lanes[1]};
          read_only = 1'b1;
        end
        LP_STATUS: begin
          value = {29'd0, sts_lp};
          read_only = 1'b1;
        end
        IRQ_STATUS: value = {18'd0, m_irq_status};
        IRQ_ENABLE: value = {18'd0, m_irq_enable};
        IRQ_DEST: value = {29'd0, m_irq_dest};
        ERRLOG_CODE: value = {m_log_valid, 22'd0, m_log_port, m_log_code};
        ERRLOG_DETAIL: begin
          value = m_log_detail;
          read_only = 1'b1;
        end
        default: mapped = 1'b0;
      endcase
    end

    rdata = '0;
    err   = !mapped || (write && read_only);
    if (!mapped) return;

    if (!write) begin
      rdata = value;
      if (counter) m_hop[port][index] = 0;
      if (lane) m_lane[port][index] = 0;
      if (null_counter) m_null[port] = 0;
      if (ct_good_counter) m_ct_good[port] = 0;
      if (ct_null_counter) m_ct_null[port] = 0;
      return;
    end
    if (read_only) return;

    case (addr)
      CTRL: begin
        bit [31:0] merged = (value & ~mask) | ones;
        m_a_en = merged[0];
        m_b_en = merged[1];
        m_lp_en = merged[4];
        m_a_retrain = ones[8];
        m_b_retrain = ones[9];
        m_wake = ones[12];
      end
      SKIP_INTERVAL: begin
        bit [31:0] merged = (value & ~mask) | ones;
        m_skip = (merged < 256) ? 13'd256 : (merged > 4096) ? 13'd4096 : 13'(merged);
      end
      REPLAY_TIMEOUT: m_timeout = 16'((value & ~mask) | ones);
      RETRAIN_CFG: m_retrain = ((value & ~mask) | ones) & 32'hFFFF_0FFF;
      DRR_QUANTUM: m_quantum = (value & ~mask) | ones;
      POOL_CAP: m_pool = (value & ~mask) | ones;
      LP_CFG: m_lp_cfg = 16'((value & ~mask) | ones);
      CT_CTRL: m_ct_ctrl = 2'((value & ~mask) | ones);
      IRQ_STATUS: m_irq_status = m_irq_status & ~ones[13:0];
      IRQ_ENABLE: m_irq_enable = 14'((value & ~mask) | ones);
      IRQ_DEST: m_irq_dest = 3'((value & ~mask) | ones);
      ERRLOG_CODE:
      if (ones[31]) begin
        m_log_valid  = 1'b0;
        m_log_port   = 1'b0;
        m_log_code   = '0;
        m_log_detail = '0;
      end
      default: ;
    endcase
  endfunction

  // acting configuration values
  function automatic bit [15:0] acting_timeout();
    return (m_timeout == 0) ? 16'd1 : m_timeout;
  endfunction

  function automatic bit [31:0] acting_quantum();
    bit [31:0] value;
    for (int s = 0; s < 4; s++) value[8*s+:8] = (m_quantum[8*s+:8] == 0) ? 8'd1 : m_quantum[8*s+:8];
    return value;
  endfunction

  function automatic bit [31:0] acting_pool_cap();
    bit [31:0] value;
    for (int s = 0; s < 4; s++) value[8*s+:8] = (m_pool[8*s+:8] > POOL) ? 8'(POOL) : m_pool[8*s+:8];
    return value;
  endfunction

  function automatic bit [51:0] msg_request(input bit write, input bit [11:0] addr,
                                            input bit [3:0] tag, input bit [31:0] data);
    return {write ? data : 32'd0, tag, addr, write ? OP_REG_WR : OP_REG_RD};
  endfunction

  function automatic bit [51:0] msg_completion(input bit [3:0] tag, input bit [31:0] data,
                                               input bit err);
    return {data, tag, 11'd0, err, OP_REG_CPL};
  endfunction


  // ---------------------------------------------------------------------
  // model clock: one access per cycle (APB, then waiting A, then waiting B),
  // then events. A sideband request is served from the cycle after it arrives.
  // ---------------------------------------------------------------------
  bit [51:0] pend_req[2][$];

  function automatic void model_message(input int p, input bit [51:0] seen);
    int match = -1;
    got_last[p].push_back(seen);
    if (seen[3:0] == OP_REG_CPL) begin
      got_cpl[p][seen[19:16]] = seen;
      got_cpl_valid[p][seen[19:16]] = 1'b1;
    end
    foreach (exp_msg[p][k]) begin
      if (match < 0 && exp_msg[p][k][3:0] == seen[3:0]) match = k;
    end
    checks++;
    if (match < 0) begin
      fail($sformatf("port %0d sent unexpected message 0x%013h", p, seen));
    end else begin
      if (exp_msg[p][match] != seen)
        fail($sformatf("port %0d sent 0x%013h, expected 0x%013h", p, seen, exp_msg[p][match]));
      exp_msg[p].delete(match);
    end
  endfunction

  function automatic void model_request(input int p);
    bit [51:0] request = pend_req[p].pop_front();
    bit write = (request[3:0] == OP_REG_WR);
    bit [31:0] rdata;
    bit err;
    model_access(write, request[15:4], request[51:20], 4'hF, rdata, err);
    exp_msg[p].push_back(msg_completion(request[19:16], rdata, err));
  endfunction

  function automatic void model_edge();
    bit [2:0] dest_before = m_irq_dest;
    bit level;

    for (int p = 0; p < 2; p++) begin
      if (tx_valid[p] && tx_ready[p]) model_message(p, tx_msg[p]);
    end

    m_a_retrain = 1'b0;
    m_b_retrain = 1'b0;
    m_wake = 1'b0;

    if (apb_want) begin
      model_access(apb_w, apb_a, apb_d, apb_s, exp_prdata, exp_pslverr);
      apb_want = 1'b0;
    end else if (pend_req[0].size() != 0) begin
      model_request(0);
    end else if (pend_req[1].size() != 0) begin
      model_request(1);
    end
    for (int p = 0; p < 2; p++) begin
      if (rx_valid[p]) pend_req[p].push_back(rx_msg[p]);
    end

    // counter events
    for (int p = 0; p < 2; p++) begin
      m_hop[p][0] = saturate(m_hop[p][0] + evt_corrected[p]);
      for (int i = 1; i < 16; i++) m_hop[p][i] = saturate(m_hop[p][i] + evt[p][i]);
      m_hop[p][15] = saturate(m_hop[p][15] + evt_dropped_both[p]);
      m_null[p] = saturate(m_null[p] + evt_nullified[p]);
      m_ct_good[p] = saturate(m_ct_good[p] + evt_ct_good[p]);
      m_ct_null[p] = saturate(m_ct_null[p] + evt_ct_null[p]);
      for (int l = 0; l < 18; l++) begin
        longint add = evt_lane[p][l];
        if (evt_lane_add[p]) add += evt_lane_errors[p][11*l+:11];
        m_lane[p][l] = saturate(m_lane[p][l] + add);
      end
    end

    // interrupt status and error log
    m_irq_status = m_irq_status | irq_evt;
    if ((err_valid[0] || err_valid[1]) && !m_log_valid) begin
      int p = err_valid[0] ? 0 : 1;
      m_log_valid  = 1'b1;
      m_log_port   = 1'(p);
      m_log_code   = err_code[p];
      m_log_detail = err_detail[p];
      for (int d = 0; d < 2; d++) begin
        if (dest_before[1+d])
          exp_msg[d].push_back({m_log_detail, 7'd0, m_log_port, m_log_code, OP_ERR_RPT});
      end
    end

    level = |(m_irq_status & m_irq_enable);
    m_irq_pin = level && m_irq_dest[0];
    for (int d = 0; d < 2; d++) begin
      if (m_irq_dest[1+d] && level != m_irq_sent[d]) begin
        exp_msg[d].push_back({47'd0, level, OP_IRQ});
        m_irq_sent[d] = level;
      end
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!core_rst_n) begin
      model_reset();
    end else begin
      model_edge();
    end
  end

  // outputs that follow the registers, checked every cycle
  always @(negedge clk) begin
    if (rst_n_in) begin
      checks++;
      if (irq !== m_irq_pin) fail($sformatf("irq %0b, expected %0b", irq, m_irq_pin));
      if (cfg_a_en !== m_a_en || cfg_b_en !== m_b_en || cfg_lp_en !== m_lp_en)
        fail($sformatf(
             "cfg enables %0b%0b%0b, expected %0b%0b%0b",
             cfg_lp_en,
             cfg_b_en,
             cfg_a_en,
             m_lp_en,
             m_b_en,
             m_a_en
             ));
      if (cfg_skip_interval !== m_skip)
        fail($sformatf("cfg_skip_interval %0d, expected %0d", cfg_skip_interval, m_skip));
      if (cfg_replay_timeout !== acting_timeout())
        fail($sformatf("cfg_replay_timeout %0d, expected %0d", cfg_replay_timeout, acting_timeout()
             ));
      if (cfg_err_limit !== m_retrain[7:0] || cfg_retrain_limit !== m_retrain[11:8] ||
          cfg_idle_limit !== m_retrain[31:16])
        fail("cfg retrain limits differ from RETRAIN_CFG");
      if (cfg_drr_quantum !== acting_quantum())
        fail($sformatf("cfg_drr_quantum 0x%08h, expected 0x%08h", cfg_drr_quantum, acting_quantum()
             ));
      if (cfg_pool_cap !== acting_pool_cap())
        fail($sformatf("cfg_pool_cap 0x%08h, expected 0x%08h", cfg_pool_cap, acting_pool_cap()));
      if (cfg_lp_timeout !== m_lp_cfg)
        fail($sformatf("cfg_lp_timeout 0x%04h, expected 0x%04h", cfg_lp_timeout, m_lp_cfg));
      if ({cfg_ct_ba_en, cfg_ct_ab_en} !== m_ct_ctrl)
        fail($sformatf("cfg_ct_ba_en, cfg_ct_ab_en %0b%0b, expected %02b", cfg_ct_ba_en,
                       cfg_ct_ab_en, m_ct_ctrl));
      if (cfg_a_retrain !== m_a_retrain || cfg_b_retrain !== m_b_retrain || cfg_wake !== m_wake)
        fail($sformatf(
             "action pulses %0b%0b%0b, expected %0b%0b%0b",
             cfg_wake,
             cfg_b_retrain,
             cfg_a_retrain,
             m_wake,
             m_b_retrain,
             m_a_retrain
             ));
    end
  end

  // ---------------------------------------------------------------------
  // APB requester
  // ---------------------------------------------------------------------
  task automatic apb_setup(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                           input bit [3:0] strb);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = strb;
    pprot   = 3'($urandom);
    apb_w   = write;
    apb_a   = addr;
    apb_d   = wdata;
    apb_s   = strb;
    apb_want = 1'b1;
  endtask

  // waits in the access phase until pready, then checks the response
  task automatic apb_finish(output bit [31:0] rdata, output bit err, input int max_waits);
    int waits = 0;
    penable = 1'b1;
    while (!pready && waits <= max_waits + 2) begin
      @(negedge clk);
      waits++;
    end
    if (!pready || waits > max_waits)
      fail($sformatf("APB access to 0x%03h took %0d wait states", apb_a, waits));
    if (apb_want) fail($sformatf("APB access to 0x%03h answered before it took effect", apb_a));
    rdata = prdata;
    err   = pslverr;
    expect_eq($sformatf("prdata of 0x%03h", apb_a), rdata, exp_prdata);
    expect_eq($sformatf("pslverr of 0x%03h", apb_a), err, exp_pslverr);
    @(negedge clk);
  endtask

  task automatic apb(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                     input bit [3:0] strb, output bit [31:0] rdata, output bit err);
    @(negedge clk);
    apb_setup(write, addr, wdata, strb);
    @(negedge clk);
    apb_finish(rdata, err, 0);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input bit [11:0] addr, input bit [31:0] wdata,
                           input bit [3:0] strb = 4'hF);
    bit [31:0] rdata;
    bit err;
    apb(1'b1, addr, wdata, strb, rdata, err);
  endtask

  task automatic apb_read(input bit [11:0] addr, output bit [31:0] rdata);
    bit err;
    apb(1'b0, addr, 32'd0, 4'h0, rdata, err);
  endtask

  // read with a value typed in the test as well as the model's
  task automatic apb_check(input bit [11:0] addr, input bit [31:0] expected, input string what);
    bit [31:0] rdata;
    apb_read(addr, rdata);
    expect_eq(what, rdata, expected);
  endtask

  // ---------------------------------------------------------------------
  // sideband requester
  // ---------------------------------------------------------------------
  longint last_rx[2] = '{-1000, -1000};

  task automatic sb_wait_gap(input int p);
    while (cycle - last_rx[p] < MSG_GAP) @(negedge clk);
  endtask

  task automatic sb_send(input int p, input bit [51:0] msg);
    sb_wait_gap(p);
    @(negedge clk);
    rx_valid[p] = 1'b1;
    rx_msg[p]   = msg;
    last_rx[p]  = cycle;
    @(negedge clk);
    rx_valid[p] = 1'b0;
  endtask

  task automatic wait_cpl(input int p, input bit [3:0] tag, output bit [51:0] msg);
    int waited = 0;
    while (!got_cpl_valid[p][tag] && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (!got_cpl_valid[p][tag]) fail($sformatf("no REG_CPL with tag %0d on port %0d", tag, p));
    msg = got_cpl[p][tag];
    got_cpl_valid[p][tag] = 1'b0;
  endtask

  task automatic drain_messages();
    int waited = 0;
    tx_ready = '{1'b1, 1'b1};
    while ((exp_msg[0].size() != 0 || exp_msg[1].size() != 0) && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    repeat (8) @(negedge clk);
    for (int p = 0; p < 2; p++) begin
      checks++;
      if (exp_msg[p].size() != 0)
        fail($sformatf(
             "port %0d: %0d expected messages never sent, first 0x%013h",
             p,
             exp_msg[p].size(),
             exp_msg[p][0]
             ));
    end
  endtask

  task automatic quiet_events();
    evt = '{16'd0, 16'd0};
    evt_corrected = '{3'd0, 3'd0};
    evt_lane = '{18'd0, 18'd0};
    evt_lane_add = '{1'b0, 1'b0};
    evt_dropped_both = '{1'b0, 1'b0};
    evt_nullified = '{1'b0, 1'b0};
    evt_ct_good = '{1'b0, 1'b0};
    evt_ct_null = '{1'b0, 1'b0};
    irq_evt = '0;
    err_valid = '{1'b0, 1'b0};
  endtask

  // ---------------------------------------------------------------------
  // tests
  // ---------------------------------------------------------------------
  function automatic bit is_mapped(input bit [11:0] addr);
    case (addr)
      ID, PARAM, CTRL, SKIP_INTERVAL, REPLAY_TIMEOUT, RETRAIN_CFG, DRR_QUANTUM, POOL_CAP, LP_CFG,
      A_STATUS, A_RX_LANES, A_TX_LANES, B_STATUS, B_RX_LANES, B_TX_LANES, LP_STATUS,
      IRQ_STATUS, IRQ_ENABLE, IRQ_DEST, ERRLOG_CODE, ERRLOG_DETAIL, NULLIFIED[0], NULLIFIED[1],
      CT_CTRL, CT_GOOD[0], CT_GOOD[1], CT_NULL[0], CT_NULL[1]:
      return 1'b1;
      default: ;
    endcase
    if (addr >= 12'h100 && addr <= 12'h17C) return 1'b1;
    if (addr >= 12'h200 && addr <= 12'h244) return 1'b1;
    if (addr >= 12'h280 && addr <= 12'h2C4) return 1'b1;
    return 1'b0;
  endfunction

  task automatic test_reset_values();
    bit [31:0] rdata;
    bit err;
    apb_check(ID, 32'h4D52_5401, "ID reset");
    apb_check(PARAM, PARAM_VALUE, "PARAM");
    apb_check(CTRL, 32'h0000_0003, "CTRL reset");
    apb_check(SKIP_INTERVAL, 32'd1024, "SKIP_INTERVAL reset");
    apb_check(REPLAY_TIMEOUT, 32'd1024, "REPLAY_TIMEOUT reset");
    apb_check(RETRAIN_CFG, 32'h1000_0408, "RETRAIN_CFG reset");
    apb_check(DRR_QUANTUM, 32'h0101_0101, "DRR_QUANTUM reset");
    apb_check(POOL_CAP, POOL_CAP_RESET, "POOL_CAP reset");
    apb_check(LP_CFG, 32'h0000_0400, "LP_CFG reset");
    apb_check(A_STATUS, 0, "A_STATUS reset");
    apb_check(A_RX_LANES, 0, "A_RX_LANES reset");
    apb_check(A_TX_LANES, 0, "A_TX_LANES reset");
    apb_check(B_STATUS, 0, "B_STATUS reset");
    apb_check(B_RX_LANES, 0, "B_RX_LANES reset");
    apb_check(B_TX_LANES, 0, "B_TX_LANES reset");
    apb_check(LP_STATUS, 0, "LP_STATUS reset");
    apb_check(IRQ_STATUS, 0, "IRQ_STATUS reset");
    apb_check(IRQ_ENABLE, 0, "IRQ_ENABLE reset");
    apb_check(IRQ_DEST, 32'h0000_0001, "IRQ_DEST reset");
    apb_check(ERRLOG_CODE, 0, "ERRLOG_CODE reset");
    apb_check(ERRLOG_DETAIL, 0, "ERRLOG_DETAIL reset");
    apb_check(NULLIFIED[0], 0, "A_NULLIFIED reset");
    apb_check(NULLIFIED[1], 0, "B_NULLIFIED reset");
    apb_check(CT_CTRL, 0, "CT_CTRL reset");
    apb_check(CT_GOOD[0], 0, "A_CT_GOOD reset");
    apb_check(CT_NULL[0], 0, "A_CT_NULL reset");
    apb_check(CT_GOOD[1], 0, "B_CT_GOOD reset");
    apb_check(CT_NULL[1], 0, "B_CT_NULL reset");
    expect_eq("cfg_ct_ab_en reset", cfg_ct_ab_en, 0);
    expect_eq("cfg_ct_ba_en reset", cfg_ct_ba_en, 0);
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < 16; i++) apb_check(HOP_BASE[p] + 12'(4 * i), 0, "counter reset");
      for (int l = 0; l < 18; l++) apb_check(LANE_BASE[p] + 12'(4 * l), 0, "lane counter reset");
    end
    expect_eq("POOL_CAP reset formula", POOL_CAP_RESET[7:0], (SFB_DEPTH - 4 * NUM_STACKS) / 2);

    // every word address: mapped ones answer without error, others read 0 with PSLVERR
    for (int w = 0; w < 1024; w++) begin
      bit [11:0] addr = 12'(4 * w);
      apb(1'b0, addr | 12'($urandom_range(3)), 32'd0, 4'h0, rdata, err);
      expect_eq($sformatf("PSLVERR on read of 0x%03h", addr), err, !is_mapped(addr));
    end
  endtask

  task automatic test_access_kinds();
    bit [31:0] rdata;
    bit err;

    // RW fields and reserved bits
    apb_write(RETRAIN_CFG, 32'hFFFF_FFFF);
    apb_check(RETRAIN_CFG, 32'hFFFF_0FFF, "RETRAIN_CFG reserved bits");
    apb_write(REPLAY_TIMEOUT, 32'hABCD_0000);
    apb_check(REPLAY_TIMEOUT, 32'h0000_0000, "REPLAY_TIMEOUT reads 0 as written");
    expect_eq("REPLAY_TIMEOUT 0 acts as 1", cfg_replay_timeout, 1);
    apb_write(DRR_QUANTUM, 32'h0300_0007);
    expect_eq("DRR_QUANTUM 0 acts as 1", cfg_drr_quantum, 32'h0301_0107);
    apb_write(POOL_CAP, 32'hFF00_0102);
    expect_eq("POOL_CAP above the pool", cfg_pool_cap[31:24], POOL);
    apb_write(IRQ_DEST, 32'hFFFF_FFF9);
    apb_check(IRQ_DEST, 32'h0000_0001, "IRQ_DEST bits");

    // read-only registers and counters refuse writes
    apb(1'b1, ID, 32'h1234_5678, 4'hF, rdata, err);
    expect_eq("PSLVERR on write to ID", err, 1);
    apb_check(ID, 32'h4D52_5401, "ID after write");
    apb(1'b1, A_STATUS, 32'hFFFF_FFFF, 4'hF, rdata, err);
    expect_eq("PSLVERR on write to A_STATUS", err, 1);
    apb(1'b1, ERRLOG_DETAIL, 32'hFFFF_FFFF, 4'hF, rdata, err);
    expect_eq("PSLVERR on write to ERRLOG_DETAIL", err, 1);
    apb(1'b1, HOP_BASE[1] + 12'h010, 32'hFFFF_FFFF, 4'hF, rdata, err);
    expect_eq("PSLVERR on write to a counter", err, 1);
    apb(1'b1, 12'h04C, 32'hFFFF_FFFF, 4'hF, rdata, err);
    expect_eq("PSLVERR on write to 0x04C", err, 1);
    apb(1'b1, 12'h248, 32'hFFFF_FFFF, 4'hF, rdata, err);
    expect_eq("PSLVERR on write to 0x248", err, 1);

    // CTRL action bits read 0 and pulse once
    apb_write(CTRL, 32'h0000_1313);
    apb_check(CTRL, 32'h0000_0013, "CTRL after action write");
    apb_write(CTRL, 32'h0000_0100, 4'h2);
    apb_check(CTRL, 32'h0000_0013, "CTRL enables kept by a byte 1 write");

    // CT_CTRL: two enables, the other bits read 0
    apb(1'b1, CT_CTRL, 32'hFFFF_FFFF, 4'hF, rdata, err);
    expect_eq("no PSLVERR on write to CT_CTRL", err, 0);
    apb_check(CT_CTRL, 32'h0000_0003, "CT_CTRL after writing all ones");
    expect_eq("both cut-through enables", {cfg_ct_ba_en, cfg_ct_ab_en}, 2'b11);
    apb_write(CT_CTRL, 32'hFFFF_FFFC);
    apb_check(CT_CTRL, 32'h0000_0000, "CT_CTRL after writing ones to the other bits");
    expect_eq("no cut-through enable", {cfg_ct_ba_en, cfg_ct_ab_en}, 2'b00);
    apb_write(CT_CTRL, 32'h0000_0001);
    apb_check(CT_CTRL, 32'h0000_0001, "CT_CTRL AB_EN");
    expect_eq("AB_EN drives cfg_ct_ab_en alone", {cfg_ct_ba_en, cfg_ct_ab_en}, 2'b01);
    apb_write(CT_CTRL, 32'h0000_0002);
    apb_check(CT_CTRL, 32'h0000_0002, "CT_CTRL BA_EN");
    expect_eq("BA_EN drives cfg_ct_ba_en alone", {cfg_ct_ba_en, cfg_ct_ab_en}, 2'b10);
    apb_write(CT_CTRL, 32'h0000_0001, 4'b1110);
    apb_check(CT_CTRL, 32'h0000_0002, "CT_CTRL kept without the byte 0 strobe");
    apb_write(CT_CTRL, 32'h0000_0000);
  endtask

  task automatic test_strobes();
    apb_write(DRR_QUANTUM, 32'h0101_0101);
    apb_write(DRR_QUANTUM, 32'hAABB_CCDD, 4'b0101);
    apb_check(DRR_QUANTUM, 32'h01BB_01DD, "DRR_QUANTUM strobes 0101");
    apb_write(DRR_QUANTUM, 32'h1122_3344, 4'b1000);
    apb_check(DRR_QUANTUM, 32'h11BB_01DD, "DRR_QUANTUM strobes 1000");
    apb_write(DRR_QUANTUM, 32'h5566_7788, 4'b0000);
    apb_check(DRR_QUANTUM, 32'h11BB_01DD, "DRR_QUANTUM strobes 0000");
    apb_write(CTRL, 32'h0000_0300, 4'b0001);
    expect_eq("no retrain pulse without strobe", {cfg_a_retrain, cfg_b_retrain}, 0);
    apb_write(ERRLOG_CODE, 32'h8000_0000, 4'b0111);
    for (int strb = 0; strb < 16; strb++) begin
      apb_write(LP_CFG, 32'($urandom), 4'(strb));
      apb_write(IRQ_ENABLE, 32'($urandom), 4'(strb));
      apb_write(RETRAIN_CFG, 32'($urandom), 4'(strb));
    end
  endtask

  task automatic test_skip_clamp();
    int written[] = '{
        0,
        1,
        255,
        256,
        257,
        1000,
        4095,
        4096,
        4097,
        8191,
        32'h0001_0300,
        32'hFFFF_E000
    };
    int expected[] = '{256, 256, 256, 256, 257, 1000, 4095, 4096, 4096, 4096, 4096, 4096};
    foreach (written[k]) begin
      apb_write(SKIP_INTERVAL, written[k]);
      apb_check(SKIP_INTERVAL, expected[k], $sformatf("SKIP_INTERVAL after writing %0d", written[k]
                ));
    end
    // single bytes merge with the current value before the clamp
    apb_write(SKIP_INTERVAL, 32'd4096);
    apb_write(SKIP_INTERVAL, 32'h0000_0080, 4'b0001);
    apb_check(SKIP_INTERVAL, 32'd4096, "SKIP_INTERVAL low byte above the range");
    apb_write(SKIP_INTERVAL, 32'h0000_0500, 4'b0010);
    apb_check(SKIP_INTERVAL, 32'd1280, "SKIP_INTERVAL high byte write");
    apb_write(SKIP_INTERVAL, 32'h0000_0080, 4'b0001);
    apb_check(SKIP_INTERVAL, 32'd1408, "SKIP_INTERVAL low byte write");
  endtask

  task automatic test_status();
    for (int k = 0; k < 20; k++) begin
      @(negedge clk);
      for (int p = 0; p < 2; p++) begin
        sts_state[p] = 4'($urandom);
        sts_width8[p] = 1'($urandom);
        sts_kept[p] = 1'($urandom);
        sts_null_ok[p] = 1'($urandom);
        sts_eb_fill[p] = 5'($urandom);
        sts_rx_lanes[p] = 18'($urandom);
        sts_tx_lanes[p] = 18'($urandom);
      end
      sts_lp = 3'($urandom);
      foreach (HOP_BASE[p]) begin
        bit [31:0] rdata;
        apb_read((p == 1) ? B_STATUS : A_STATUS, rdata);
        apb_read((p == 1) ? B_RX_LANES : A_RX_LANES, rdata);
        apb_read((p == 1) ? B_TX_LANES : A_TX_LANES, rdata);
      end
      apb_check(LP_STATUS, {29'd0, sts_lp}, "LP_STATUS");
    end
    sts_state[0] = 4'd5;
    sts_width8[0] = 1'b1;
    sts_kept[0] = 1'b0;
    sts_null_ok[0] = 1'b0;
    sts_eb_fill[0] = 5'd17;
    apb_check(A_STATUS, 32'h0000_1115, "A_STATUS fields");
    sts_null_ok[0] = 1'b1;
    apb_check(A_STATUS, 32'h0000_1155, "A_STATUS NULL_OK");
    sts_state[1] = 4'd5;
    sts_width8[1] = 1'b0;
    sts_kept[1] = 1'b1;
    sts_null_ok[1] = 1'b1;
    sts_eb_fill[1] = 5'd8;
    apb_check(B_STATUS, 32'h0000_0865, "B_STATUS NULL_OK and kept");
  endtask

  // counters: increments, clear on read, the same-cycle rule and saturation
  task automatic test_counters();
    bit [31:0] rdata;

    // same cycle: the read returns the old value, the counter then holds the event
    quiet_events();
    @(negedge clk);
    evt[0][3] = 1'b1;
    repeat (5) @(negedge clk);
    evt[0][3] = 1'b0;
    apb_read(HOP_BASE[0] + 12'h00C, rdata);
    @(negedge clk);
    apb_setup(1'b0, HOP_BASE[0] + 12'h00C, 0, 0);
    evt[0][3] = 1'b1;
    @(negedge clk);
    evt[0][3] = 1'b0;
    apb_finish(rdata, err_dummy, 0);
    psel = 1'b0;
    penable = 1'b0;
    expect_eq("NAK_SENT read in its event cycle", rdata, 0);
    apb_check(HOP_BASE[0] + 12'h00C, 1, "NAK_SENT after the same-cycle event");

    // saturation of per-hop counters from a preloaded value
    @(negedge clk);
    dut.g_hop[0].u_cnt_a.cnt_value_q = 32'hFFFF_FFFD;
    dut.g_hop[7].u_cnt_b.cnt_value_q = 32'hFFFF_FFFE;
    m_hop[0][0] = 32'hFFFF_FFFD;
    m_hop[1][7] = 32'hFFFF_FFFE;
    evt_corrected[0] = 3'd4;
    evt[1][7] = 1'b1;
    repeat (3) @(negedge clk);
    evt_corrected[0] = 3'd0;
    evt[1][7] = 1'b0;
    apb_check(HOP_BASE[0], 32'hFFFF_FFFF, "CORRECTED saturated");
    apb_check(HOP_BASE[0], 0, "CORRECTED cleared");
    apb_check(HOP_BASE[1] + 12'h01C, 32'hFFFF_FFFF, "B RETRAINS saturated");

    // saturated counter read in its event cycle
    @(negedge clk);
    dut.g_hop[9].u_cnt_a.cnt_value_q = 32'hFFFF_FFFF;
    m_hop[0][9] = 32'hFFFF_FFFF;
    @(negedge clk);
    apb_setup(1'b0, HOP_BASE[0] + 12'h024, 0, 0);
    evt[0][9] = 1'b1;
    @(negedge clk);
    evt[0][9] = 1'b0;
    apb_finish(rdata, err_dummy, 0);
    psel = 1'b0;
    penable = 1'b0;
    expect_eq("saturated PROTO_ERR read", rdata, 32'hFFFF_FFFF);
    apb_check(HOP_BASE[0] + 12'h024, 1, "PROTO_ERR after saturated read");

    // lane counters: lane test results plus corrected symbols in one cycle
    @(negedge clk);
    for (int p = 0; p < 2; p++) begin
      evt_lane_add[p] = 1'b1;
      for (int l = 0; l < 18; l++) evt_lane_errors[p][11*l+:11] = 11'(100 * p + l);
      evt_lane[p] = 18'h2_AAAA;
    end
    @(negedge clk);
    evt_lane_add = '{1'b0, 1'b0};
    evt_lane = '{18'd0, 18'd0};
    apb_check(LANE_BASE[0] + 12'h004, 32'd2, "A lane 1 counter");
    apb_check(LANE_BASE[1] + 12'h044, 32'd118, "B lane 17 counter");
    apb_check(LANE_BASE[1] + 12'h040, 32'd116, "B lane 16 counter");

    // DROPPED: a link down frees a ring entry and a queued entry in one cycle
    apb_read(HOP_BASE[1] + 12'h03C, rdata);
    @(negedge clk);
    evt[1][15] = 1'b1;
    evt_dropped_both[1] = 1'b1;
    @(negedge clk);
    evt_dropped_both[1] = 1'b0;
    @(negedge clk);
    evt[1][15] = 1'b0;
    apb_check(HOP_BASE[1] + 12'h03C, 32'd3, "B DROPPED after a double drop and a single");
    @(negedge clk);
    apb_setup(1'b0, HOP_BASE[1] + 12'h03C, 0, 0);
    evt[1][15] = 1'b1;
    evt_dropped_both[1] = 1'b1;
    @(negedge clk);
    evt[1][15] = 1'b0;
    evt_dropped_both[1] = 1'b0;
    apb_finish(rdata, err_dummy, 0);
    psel = 1'b0;
    penable = 1'b0;
    expect_eq("DROPPED read in a double drop cycle", rdata, 0);
    apb_check(HOP_BASE[1] + 12'h03C, 32'd2, "DROPPED after the same-cycle double drop");

    // NULLIFIED: counts, clears on read, same-cycle rule, saturation
    @(negedge clk);
    evt_nullified = '{1'b1, 1'b0};
    repeat (3) @(negedge clk);
    evt_nullified = '{1'b0, 1'b1};
    repeat (5) @(negedge clk);
    evt_nullified = '{1'b0, 1'b0};
    apb_check(NULLIFIED[0], 32'd3, "A_NULLIFIED after three events");
    apb_check(NULLIFIED[1], 32'd5, "B_NULLIFIED after five events");
    apb_check(NULLIFIED[0], 0, "A_NULLIFIED cleared");
    apb_check(HOP_BASE[0] + 12'h020, 0, "A DUPLICATES untouched by NULLIFIED");
    @(negedge clk);
    apb_setup(1'b0, NULLIFIED[1], 0, 0);
    evt_nullified[1] = 1'b1;
    @(negedge clk);
    evt_nullified[1] = 1'b0;
    apb_finish(rdata, err_dummy, 0);
    psel = 1'b0;
    penable = 1'b0;
    expect_eq("B_NULLIFIED read in its event cycle", rdata, 0);
    apb_check(NULLIFIED[1], 1, "B_NULLIFIED after the same-cycle event");
    @(negedge clk);
    dut.u_null_a.cnt_value_q = 32'hFFFF_FFFE;
    m_null[0] = 32'hFFFF_FFFE;
    evt_nullified[0] = 1'b1;
    repeat (4) @(negedge clk);
    evt_nullified[0] = 1'b0;
    apb_check(NULLIFIED[0], 32'hFFFF_FFFF, "A_NULLIFIED saturated");
    @(negedge clk);
    dut.u_null_b.cnt_value_q = 32'hFFFF_FFFF;
    m_null[1] = 32'hFFFF_FFFF;
    @(negedge clk);
    apb_setup(1'b0, NULLIFIED[1], 0, 0);
    evt_nullified[1] = 1'b1;
    @(negedge clk);
    evt_nullified[1] = 1'b0;
    apb_finish(rdata, err_dummy, 0);
    psel = 1'b0;
    penable = 1'b0;
    expect_eq("saturated B_NULLIFIED read", rdata, 32'hFFFF_FFFF);
    apb_check(NULLIFIED[1], 1, "B_NULLIFIED after saturated read");
    apb(1'b1, NULLIFIED[0], 32'hFFFF_FFFF, 4'hF, rdata, err_dummy);
    expect_eq("PSLVERR on write to A_NULLIFIED", err_dummy, 1);

    // CT_GOOD and CT_NULL: each input counts in its own register only
    apb_check(NULLIFIED[0], 0, "A_NULLIFIED before the cut-through events");
    for (int k = 0; k < 6; k++) begin
      @(negedge clk);
      evt_ct_good = '{k < 3, k < 6};
      evt_ct_null = '{k < 5, k < 2};
    end
    @(negedge clk);
    evt_ct_good = '{1'b0, 1'b0};
    evt_ct_null = '{1'b0, 1'b0};
    apb_check(CT_GOOD[0], 32'd3, "A_CT_GOOD after three events");
    apb_check(CT_NULL[0], 32'd5, "A_CT_NULL after five events");
    apb_check(CT_GOOD[1], 32'd6, "B_CT_GOOD after six events");
    apb_check(CT_NULL[1], 32'd2, "B_CT_NULL after two events");
    apb_check(CT_GOOD[0], 0, "A_CT_GOOD cleared");
    apb_check(CT_NULL[1], 0, "B_CT_NULL cleared");
    apb_check(NULLIFIED[0], 0, "A_NULLIFIED untouched by the cut-through events");
    apb_check(NULLIFIED[1], 0, "B_NULLIFIED untouched by the cut-through events");

    // read in the event cycle
    @(negedge clk);
    apb_setup(1'b0, CT_NULL[0], 0, 0);
    evt_ct_null[0] = 1'b1;
    @(negedge clk);
    evt_ct_null[0] = 1'b0;
    apb_finish(rdata, err_dummy, 0);
    psel = 1'b0;
    penable = 1'b0;
    expect_eq("A_CT_NULL read in its event cycle", rdata, 0);
    apb_check(CT_NULL[0], 1, "A_CT_NULL after the same-cycle event");

    // saturation, and a saturated read in its event cycle
    @(negedge clk);
    dut.u_ct_good_b.cnt_value_q = 32'hFFFF_FFFE;
    m_ct_good[1] = 32'hFFFF_FFFE;
    evt_ct_good[1] = 1'b1;
    repeat (4) @(negedge clk);
    evt_ct_good[1] = 1'b0;
    apb_check(CT_GOOD[1], 32'hFFFF_FFFF, "B_CT_GOOD saturated");
    apb_check(CT_GOOD[1], 0, "B_CT_GOOD cleared after saturation");
    @(negedge clk);
    dut.u_ct_null_b.cnt_value_q = 32'hFFFF_FFFF;
    m_ct_null[1] = 32'hFFFF_FFFF;
    @(negedge clk);
    apb_setup(1'b0, CT_NULL[1], 0, 0);
    evt_ct_null[1] = 1'b1;
    @(negedge clk);
    evt_ct_null[1] = 1'b0;
    apb_finish(rdata, err_dummy, 0);
    psel = 1'b0;
    penable = 1'b0;
    expect_eq("saturated B_CT_NULL read", rdata, 32'hFFFF_FFFF);
    apb_check(CT_NULL[1], 1, "B_CT_NULL after saturated read");
    @(negedge clk);
    dut.u_ct_good_a.cnt_value_q = 32'hFFFF_FFFF;
    dut.u_ct_null_a.cnt_value_q = 32'hFFFF_FFFE;
    m_ct_good[0] = 32'hFFFF_FFFF;
    m_ct_null[0] = 32'hFFFF_FFFE;
    evt_ct_good[0] = 1'b1;
    evt_ct_null[0] = 1'b1;
    repeat (2) @(negedge clk);
    evt_ct_good[0] = 1'b0;
    evt_ct_null[0] = 1'b0;
    apb_check(CT_GOOD[0], 32'hFFFF_FFFF, "A_CT_GOOD held at all ones");
    apb_check(CT_NULL[0], 32'hFFFF_FFFF, "A_CT_NULL saturated");

    // writes refused, the count kept
    @(negedge clk);
    evt_ct_good = '{1'b1, 1'b1};
    evt_ct_null = '{1'b1, 1'b1};
    @(negedge clk);
    evt_ct_good = '{1'b0, 1'b0};
    evt_ct_null = '{1'b0, 1'b0};
    foreach (CT_GOOD[p]) begin
      apb(1'b1, CT_GOOD[p], 32'h0000_0055, 4'hF, rdata, err_dummy);
      expect_eq($sformatf("PSLVERR on write to %s_CT_GOOD", p ? "B" : "A"), err_dummy, 1);
      apb(1'b1, CT_NULL[p], 32'h0000_0055, 4'hF, rdata, err_dummy);
      expect_eq($sformatf("PSLVERR on write to %s_CT_NULL", p ? "B" : "A"), err_dummy, 1);
      apb_check(CT_GOOD[p], 1, "CT_GOOD after a refused write");
      apb_check(CT_NULL[p], 1, "CT_NULL after a refused write");
    end
  endtask

  // interrupts: W1C, the same-cycle rule and the pin
  task automatic test_irq();
    bit [31:0] rdata;
    quiet_events();
    apb_write(IRQ_DEST, 32'h1);
    apb_write(IRQ_ENABLE, 32'h0000_0030);
    @(negedge clk);
    irq_evt = 14'h0011;
    @(negedge clk);
    irq_evt = '0;
    @(negedge clk);
    expect_eq("irq with PROTO A set", irq, 1);
    apb_check(IRQ_STATUS, 32'h0000_0011, "IRQ_STATUS after events");
    apb_write(IRQ_STATUS, 32'h0000_0010);
    expect_eq("irq after W1C", irq, 0);
    apb_check(IRQ_STATUS, 32'h0000_0001, "IRQ_STATUS after W1C");

    // W1C and a new event on the same bit in one cycle: the bit stays set
    @(negedge clk);
    apb_setup(1'b1, IRQ_STATUS, 32'h0000_0021, 4'hF);
    irq_evt = 14'h0020;
    @(negedge clk);
    irq_evt = '0;
    apb_finish(rdata, err_dummy, 0);
    psel = 1'b0;
    penable = 1'b0;
    apb_check(IRQ_STATUS, 32'h0000_0020, "W1C with a same-cycle event");
    expect_eq("irq after W1C with event", irq, 1);
    apb_write(IRQ_DEST, 32'h0);
    expect_eq("irq with the pin not selected", irq, 0);
    apb_write(IRQ_DEST, 32'h1);
    apb_write(IRQ_STATUS, 32'h3FFF);
    apb_write(IRQ_ENABLE, 32'h0);
  endtask

  // error log: first error wins, A before B, clear
  task automatic test_errlog();
    apb_write(ERRLOG_CODE, 32'h8000_0000);
    @(negedge clk);
    err_valid  = '{1'b1, 1'b1};
    err_code   = '{8'h07, 8'h0B};
    err_detail = '{32'hDEAD_0001, 32'hBEEF_0002};
    @(negedge clk);
    err_valid   = '{1'b0, 1'b1};
    err_code[1] = 8'h0C;
    @(negedge clk);
    err_valid = '{1'b0, 1'b0};
    apb_check(ERRLOG_CODE, 32'h8000_0007, "log keeps A's error");
    apb_check(ERRLOG_DETAIL, 32'hDEAD_0001, "log detail");
    apb_write(ERRLOG_CODE, 32'h7FFF_FFFF);
    apb_check(ERRLOG_CODE, 32'h8000_0007, "log kept on write of 0 to bit 31");
    apb_write(ERRLOG_CODE, 32'h8000_0000);
    apb_check(ERRLOG_CODE, 32'h0000_0000, "log cleared");
    apb_check(ERRLOG_DETAIL, 32'h0000_0000, "detail cleared");
    @(negedge clk);
    err_valid[1]  = 1'b1;
    err_code[1]   = 8'h0D;
    err_detail[1] = 32'h0000_0003;
    @(negedge clk);
    err_valid[1] = 1'b0;
    apb_check(ERRLOG_CODE, 32'h8000_010D, "log of a B error");

    // a clearing write and a new error in one cycle: the new error is logged
    @(negedge clk);
    apb_setup(1'b1, ERRLOG_CODE, 32'h8000_0000, 4'hF);
    err_valid[0]  = 1'b1;
    err_code[0]   = 8'h09;
    err_detail[0] = 32'h0000_0044;
    @(negedge clk);
    err_valid[0] = 1'b0;
    apb_finish(exp_dummy, err_dummy, 0);
    psel = 1'b0;
    penable = 1'b0;
    apb_check(ERRLOG_CODE, 32'h8000_0009, "error logged in the clearing cycle");
    apb_write(ERRLOG_CODE, 32'h8000_0000);
  endtask

  // sideband register access
  task automatic test_sideband();
    bit [51:0] msg;
    quiet_events();
    apb_write(IRQ_DEST, 32'h1);
    sb_send(0, msg_request(1'b0, ID, 4'h3, 32'hFFFF_FFFF));
    wait_cpl(0, 4'h3, msg);
    expect_eq("REG_CPL of ID", msg, msg_completion(4'h3, 32'h4D52_5401, 1'b0));
    sb_send(1, msg_request(1'b1, LP_CFG, 4'hC, 32'h0000_BEEF));
    wait_cpl(1, 4'hC, msg);
    expect_eq("REG_CPL of a write", msg, msg_completion(4'hC, 32'd0, 1'b0));
    apb_check(LP_CFG, 32'h0000_BEEF, "LP_CFG written over the sideband");
    sb_send(0, msg_request(1'b1, PARAM, 4'h9, 32'h0));
    wait_cpl(0, 4'h9, msg);
    expect_eq("REG_CPL of a read-only write", msg, msg_completion(4'h9, 32'd0, 1'b1));
    sb_send(1, msg_request(1'b0, 12'h3FC, 4'hF, 32'h0));
    wait_cpl(1, 4'hF, msg);
    expect_eq("REG_CPL of an unmapped read", msg, msg_completion(4'hF, 32'd0, 1'b1));
    sb_send(1, msg_request(1'b1, CTRL, 4'h0, 32'h0000_1203));
    wait_cpl(1, 4'h0, msg);
    expect_eq("REG_CPL of a CTRL write", msg, msg_completion(4'h0, 32'd0, 1'b0));
    sb_send(0, msg_request(1'b1, SKIP_INTERVAL, 4'h1, 32'd9000));
    wait_cpl(0, 4'h1, msg);
    apb_check(SKIP_INTERVAL, 32'd4096, "SKIP_INTERVAL clamped over the sideband");

    // CT_CTRL written over one sideband and read over the other
    sb_send(0, msg_request(1'b1, CT_CTRL, 4'h4, 32'hFFFF_FFFE));
    wait_cpl(0, 4'h4, msg);
    expect_eq("REG_CPL of a CT_CTRL write", msg, msg_completion(4'h4, 32'd0, 1'b0));
    expect_eq("BA_EN set over sideband A", {cfg_ct_ba_en, cfg_ct_ab_en}, 2'b10);
    sb_send(1, msg_request(1'b0, CT_CTRL, 4'h5, 32'h0));
    wait_cpl(1, 4'h5, msg);
    expect_eq("REG_CPL of a CT_CTRL read", msg, msg_completion(4'h5, 32'd2, 1'b0));
    sb_send(1, msg_request(1'b1, CT_CTRL, 4'h6, 32'h0000_0001));
    wait_cpl(1, 4'h6, msg);
    expect_eq("AB_EN alone over sideband B", {cfg_ct_ba_en, cfg_ct_ab_en}, 2'b01);
    apb_check(CT_CTRL, 32'h0000_0001, "CT_CTRL written over sideband B");
    sb_send(1, msg_request(1'b1, CT_GOOD[0], 4'h7, 32'h0));
    wait_cpl(1, 4'h7, msg);
    expect_eq("REG_CPL of a write to A_CT_GOOD", msg, msg_completion(4'h7, 32'd0, 1'b1));
    apb_write(CT_CTRL, 32'h0000_0000);

    // counters clear on a sideband read too
    @(negedge clk);
    evt[1][12] = 1'b1;
    repeat (7) @(negedge clk);
    evt[1][12] = 1'b0;
    sb_send(0, msg_request(1'b0, HOP_BASE[1] + 12'h030, 4'h2, 32'h0));
    wait_cpl(0, 4'h2, msg);
    expect_eq("REG_CPL of B SKIP_DEL", msg, msg_completion(4'h2, 32'd7, 1'b0));
    apb_check(HOP_BASE[1] + 12'h030, 0, "B SKIP_DEL after the sideband read");
    apb_check(CT_NULL[0], 0, "A_CT_NULL before the sideband reads");
    apb_check(CT_GOOD[1], 0, "B_CT_GOOD before the sideband reads");
    @(negedge clk);
    evt_ct_null[0] = 1'b1;
    evt_ct_good[1] = 1'b1;
    repeat (4) @(negedge clk);
    evt_ct_null[0] = 1'b0;
    repeat (5) @(negedge clk);
    evt_ct_good[1] = 1'b0;
    sb_send(1, msg_request(1'b0, CT_NULL[0], 4'h8, 32'h0));
    sb_send(0, msg_request(1'b0, CT_GOOD[1], 4'hA, 32'h0));
    wait_cpl(1, 4'h8, msg);
    expect_eq("REG_CPL of A_CT_NULL", msg, msg_completion(4'h8, 32'd4, 1'b0));
    wait_cpl(0, 4'hA, msg);
    expect_eq("REG_CPL of B_CT_GOOD", msg, msg_completion(4'hA, 32'd9, 1'b0));
    apb_check(CT_NULL[0], 0, "A_CT_NULL after the sideband read");
    apb_check(CT_GOOD[1], 0, "B_CT_GOOD after the sideband read");
    drain_messages();
  endtask

  // APB and both sidebands on one register in one cycle
  task automatic test_concurrent();
    bit [51:0] msg;
    bit [31:0] rdata;
    bit err;
    quiet_events();
    sb_wait_gap(0);
    sb_wait_gap(1);

    // APB writes X, A reads X, B writes Y
    apb_write(DRR_QUANTUM, 32'h0101_0101);
    @(negedge clk);
    apb_setup(1'b1, DRR_QUANTUM, 32'h1111_1111, 4'hF);
    rx_valid = '{1'b1, 1'b1};
    rx_msg = '{
        msg_request(1'b0, DRR_QUANTUM, 4'h5, 0),
        msg_request(1'b1, DRR_QUANTUM, 4'h6, 32'h2222_2222)
    };
    last_rx = '{cycle, cycle};
    @(negedge clk);
    rx_valid = '{1'b0, 1'b0};
    apb_finish(rdata, err, 0);
    psel = 1'b0;
    penable = 1'b0;
    wait_cpl(0, 4'h5, msg);
    expect_eq("A reads after the APB write", msg, msg_completion(4'h5, 32'h1111_1111, 1'b0));
    wait_cpl(1, 4'h6, msg);
    expect_eq("B write completion", msg, msg_completion(4'h6, 32'd0, 1'b0));
    apb_check(DRR_QUANTUM, 32'h2222_2222, "B's write is last");

    // APB reads the old value, A writes, B reads A's value
    sb_wait_gap(0);
    sb_wait_gap(1);
    @(negedge clk);
    apb_setup(1'b0, DRR_QUANTUM, 0, 0);
    rx_valid = '{1'b1, 1'b1};
    rx_msg = '{
        msg_request(1'b1, DRR_QUANTUM, 4'h7, 32'h3333_3333),
        msg_request(1'b0, DRR_QUANTUM, 4'h8, 0)
    };
    last_rx = '{cycle, cycle};
    @(negedge clk);
    rx_valid = '{1'b0, 1'b0};
    apb_finish(rdata, err, 0);
    psel = 1'b0;
    penable = 1'b0;
    expect_eq("APB reads first", rdata, 32'h2222_2222);
    wait_cpl(1, 4'h8, msg);
    expect_eq("B reads A's write", msg, msg_completion(4'h8, 32'h3333_3333, 1'b0));
    wait_cpl(0, 4'h7, msg);

    // three clearing reads of one counter: only the first sees the count
    apb_read(HOP_BASE[0] + 12'h028, rdata);
    @(negedge clk);
    evt[0][10] = 1'b1;
    repeat (9) @(negedge clk);
    evt[0][10] = 1'b0;
    sb_wait_gap(0);
    sb_wait_gap(1);
    @(negedge clk);
    apb_setup(1'b0, HOP_BASE[0] + 12'h028, 0, 0);
    rx_valid = '{1'b1, 1'b1};
    rx_msg = '{
        msg_request(1'b0, HOP_BASE[0] + 12'h028, 4'hA, 0),
        msg_request(1'b0, HOP_BASE[0] + 12'h028, 4'hB, 0)
    };
    last_rx = '{cycle, cycle};
    @(negedge clk);
    rx_valid = '{1'b0, 1'b0};
    apb_finish(rdata, err, 0);
    psel = 1'b0;
    penable = 1'b0;
    expect_eq("APB clearing read", rdata, 9);
    wait_cpl(0, 4'hA, msg);
    expect_eq("A read after the clear", msg, msg_completion(4'hA, 32'd0, 1'b0));
    wait_cpl(1, 4'hB, msg);
    expect_eq("B read after the clear", msg, msg_completion(4'hB, 32'd0, 1'b0));
    drain_messages();
  endtask

  // four requests waiting behind a busy message port
  // Requests that really meet in one access cycle: a sideband request
  // delivered one cycle ahead of an APB setup phase waits in its queue while
  // APB goes first, and a sideband access lands in the cycle of an event.
  task automatic test_same_cycle();
    bit [51:0] msg;
    bit [31:0] rdata;
    bit err;
    quiet_events();
    apb_write(DRR_QUANTUM, 32'h0505_0505);
    sb_wait_gap(0);
    sb_wait_gap(1);

    // A reads, B writes and APB writes, all waiting for the same access cycle
    @(negedge clk);
    rx_valid = '{1'b1, 1'b1};
    rx_msg = '{
        msg_request(1'b0, DRR_QUANTUM, 4'h1, 0),
        msg_request(1'b1, DRR_QUANTUM, 4'h2, 32'h0707_0707)
    };
    last_rx = '{cycle, cycle};
    @(negedge clk);
    rx_valid = '{1'b0, 1'b0};
    apb_setup(1'b1, DRR_QUANTUM, 32'h0606_0606, 4'hF);
    @(negedge clk);
    apb_finish(rdata, err, 0);
    psel = 1'b0;
    penable = 1'b0;
    wait_cpl(0, 4'h1, msg);
    expect_eq("A sees the APB write of its cycle", msg, msg_completion(4'h1, 32'h0606_0606, 1'b0));
    wait_cpl(1, 4'h2, msg);
    expect_eq("B write completes", msg, msg_completion(4'h2, 32'd0, 1'b0));
    apb_check(DRR_QUANTUM, 32'h0707_0707, "B's write goes last");

    // APB reads while A writes in the same cycle: APB sees the old value
    sb_wait_gap(0);
    @(negedge clk);
    rx_valid[0] = 1'b1;
    rx_msg[0] = msg_request(1'b1, DRR_QUANTUM, 4'h3, 32'h0808_0808);
    last_rx[0] = cycle;
    @(negedge clk);
    rx_valid[0] = 1'b0;
    apb_setup(1'b0, DRR_QUANTUM, 0, 0);
    @(negedge clk);
    apb_finish(rdata, err, 0);
    psel = 1'b0;
    penable = 1'b0;
    expect_eq("APB read ahead of A's write", rdata, 32'h0707_0707);
    wait_cpl(0, 4'h3, msg);
    apb_check(DRR_QUANTUM, 32'h0808_0808, "A's write after APB");

    // W1C from sideband B and a new event on the same bit in its cycle
    @(negedge clk);
    irq_evt = 14'h0008;
    @(negedge clk);
    irq_evt = '0;
    sb_wait_gap(1);
    @(negedge clk);
    rx_valid[1] = 1'b1;
    rx_msg[1] = msg_request(1'b1, IRQ_STATUS, 4'h4, 32'h0000_0008);
    last_rx[1] = cycle;
    @(negedge clk);
    rx_valid[1] = 1'b0;
    irq_evt = 14'h0008;
    @(negedge clk);
    irq_evt = '0;
    wait_cpl(1, 4'h4, msg);
    apb_check(IRQ_STATUS, 32'h0000_0008, "W1C from sideband meets a new event: bit stays set");
    apb_write(IRQ_STATUS, 32'h0000_3FFF);

    // sideband clearing read of a counter in the cycle of its increment
    apb_read(HOP_BASE[0] + 12'h028, rdata);
    @(negedge clk);
    evt[0][10] = 1'b1;
    repeat (4) @(negedge clk);
    evt[0][10] = 1'b0;
    sb_wait_gap(0);
    @(negedge clk);
    rx_valid[0] = 1'b1;
    rx_msg[0] = msg_request(1'b0, HOP_BASE[0] + 12'h028, 4'h5, 0);
    last_rx[0] = cycle;
    @(negedge clk);
    rx_valid[0] = 1'b0;
    evt[0][10] = 1'b1;
    @(negedge clk);
    evt[0][10] = 1'b0;
    wait_cpl(0, 4'h5, msg);
    expect_eq("sideband counter read in its event cycle", msg, msg_completion(4'h5, 32'd4, 1'b0));
    apb_check(HOP_BASE[0] + 12'h028, 32'd1, "counter holds the same-cycle event");

    // sideband write to a counter racing its increment: refused, the count goes on
    apb_read(HOP_BASE[1] + 12'h020, rdata);
    @(negedge clk);
    evt[1][8] = 1'b1;
    repeat (2) @(negedge clk);
    evt[1][8] = 1'b0;
    sb_wait_gap(1);
    @(negedge clk);
    rx_valid[1] = 1'b1;
    rx_msg[1] = msg_request(1'b1, HOP_BASE[1] + 12'h020, 4'h6, 32'h0000_0100);
    last_rx[1] = cycle;
    @(negedge clk);
    rx_valid[1] = 1'b0;
    evt[1][8] = 1'b1;
    @(negedge clk);
    evt[1][8] = 1'b0;
    wait_cpl(1, 4'h6, msg);
    expect_eq("sideband write to a counter", msg, msg_completion(4'h6, 32'd0, 1'b1));
    apb_check(HOP_BASE[1] + 12'h020, 32'd3, "counter after a racing write");

    // sideband clear of the error log and a new error in its cycle
    @(negedge clk);
    err_valid[1] = 1'b1;
    err_code[1] = 8'h03;
    err_detail[1] = 32'h0000_1111;
    @(negedge clk);
    err_valid[1] = 1'b0;
    sb_wait_gap(0);
    @(negedge clk);
    rx_valid[0] = 1'b1;
    rx_msg[0] = msg_request(1'b1, ERRLOG_CODE, 4'h7, 32'h8000_0000);
    last_rx[0] = cycle;
    @(negedge clk);
    rx_valid[0] = 1'b0;
    err_valid[0] = 1'b1;
    err_code[0] = 8'h05;
    err_detail[0] = 32'h0000_2222;
    @(negedge clk);
    err_valid[0] = 1'b0;
    wait_cpl(0, 4'h7, msg);
    apb_check(ERRLOG_CODE, 32'h8000_0005, "error in the clearing cycle is logged");
    apb_check(ERRLOG_DETAIL, 32'h0000_2222, "its detail");
    apb_write(ERRLOG_CODE, 32'h8000_0000);
    drain_messages();
  endtask

  // report rules: IRQ without the pin, changes merged while the message port
  // is busy, and one ERR_RPT waiting per neighbor
  task automatic test_report_rules();
    quiet_events();
    apb_write(ERRLOG_CODE, 32'h8000_0000);
    apb_write(IRQ_STATUS, 32'h3FFF);
    apb_write(IRQ_ENABLE, 32'h0000_0001);
    apb_write(IRQ_DEST, 32'h2);
    drain_messages();
    got_last[0].delete();
    got_last[1].delete();

    // IRQ goes to A although the pin is not selected
    @(negedge clk);
    irq_evt = 14'h0001;
    @(negedge clk);
    irq_evt = '0;
    repeat (10) @(negedge clk);
    expect_eq("IRQ to A without the pin", got_last[0].size(), 1);
    if (got_last[0].size() == 1) expect_eq("IRQ level 1", got_last[0][0], {47'd0, 1'b1, OP_IRQ});
    expect_eq("irq pin stays low", irq, 0);
    got_last[0].delete();

    // three level changes while a completion holds the port: one IRQ
    tx_ready[0] = 1'b0;
    sb_send(0, msg_request(1'b0, ID, 4'h9, 0));
    repeat (3) @(negedge clk);
    apb_write(IRQ_STATUS, 32'h0000_0001);
    @(negedge clk);
    irq_evt = 14'h0001;
    @(negedge clk);
    irq_evt = '0;
    apb_write(IRQ_STATUS, 32'h0000_0001);
    repeat (3) @(negedge clk);
    tx_ready[0] = 1'b1;
    repeat (10) @(negedge clk);
    expect_eq("merged: completion and one IRQ", got_last[0].size(), 2);
    if (got_last[0].size() == 2) begin
      expect_eq("merged: completion first", got_last[0][0][3:0], OP_REG_CPL);
      expect_eq("merged: level 0", got_last[0][1], {47'd0, 1'b0, OP_IRQ});
    end
    got_last[0].delete();

    // a second log entry while the first ERR_RPT waits is not reported
    tx_ready[0] = 1'b0;
    sb_send(0, msg_request(1'b0, ID, 4'hA, 0));
    repeat (3) @(negedge clk);
    @(negedge clk);
    err_valid[0] = 1'b1;
    err_code[0]  = 8'h04;
    err_detail[0] = 32'h0000_0444;
    @(negedge clk);
    err_valid[0] = 1'b0;
    apb_write(ERRLOG_CODE, 32'h8000_0000);
    @(negedge clk);
    err_valid[0] = 1'b1;
    err_code[0]  = 8'h06;
    err_detail[0] = 32'h0000_0666;
    @(negedge clk);
    err_valid[0] = 1'b0;
    repeat (3) @(negedge clk);
    tx_ready[0] = 1'b1;
    repeat (10) @(negedge clk);
    expect_eq("one report: completion and ERR_RPT", got_last[0].size(), 2);
    if (got_last[0].size() == 2)
      expect_eq("the first entry is reported", got_last[0][1],
                {32'h0000_0444, 7'd0, 1'b0, 8'h04, OP_ERR_RPT});
    apb_check(ERRLOG_CODE, 32'h8000_0006, "the second entry is logged");

    // the model sends every change and every entry, so drop what it owes extra
    exp_msg[0].delete();
    apb_write(ERRLOG_CODE, 32'h8000_0000);
    apb_write(IRQ_DEST, 32'h1);
    apb_write(IRQ_ENABLE, 32'h0);
    drain_messages();
    got_last[0].delete();
    got_last[1].delete();
  endtask

  task automatic test_backpressure();
    bit [51:0] msg;
    quiet_events();
    tx_ready[0] = 1'b0;
    for (int k = 0; k < 4; k++) sb_send(0, msg_request(1'b0, SKIP_INTERVAL, 4'(k + 4), 0));
    repeat (20) @(negedge clk);
    expect_eq("first completion waits", tx_valid[0], 1);
    for (int k = 0; k < 4; k++) begin
      checks++;
      if (got_cpl_valid[0][k+4]) fail("completion taken while tx_ready is low");
    end
    got_last[0].delete();
    tx_ready[0] = 1'b1;
    for (int k = 0; k < 4; k++) begin
      wait_cpl(0, 4'(k + 4), msg);
      expect_eq("completion after backpressure", msg[51:20], 32'd4096);
    end
    for (int k = 0; k < 4; k++) begin
      checks++;
      if (got_last[0].size() <= k || got_last[0][k][19:16] != 4'(k + 4))
        fail("completions out of order");
    end
    drain_messages();
  endtask

  // ERR_RPT and IRQ messages
  task automatic test_reports();
    quiet_events();
    apb_write(ERRLOG_CODE, 32'h8000_0000);
    apb_write(IRQ_STATUS, 32'h3FFF);
    apb_write(IRQ_DEST, 32'h7);
    apb_write(IRQ_ENABLE, 32'h0000_0400);

    // an error with its interrupt bit goes to both neighbors
    @(negedge clk);
    err_valid[1] = 1'b1;
    err_code[1] = 8'h0C;
    err_detail[1] = 32'h0000_2A17;
    irq_evt = 14'h0800;
    @(negedge clk);
    err_valid[1] = 1'b0;
    irq_evt = 14'h0400;
    @(negedge clk);
    irq_evt = '0;
    repeat (10) @(negedge clk);
    checks++;
    if (exp_msg[0].size() != 0 || exp_msg[1].size() != 0) fail("reports not sent");
    expect_eq("ERR_RPT sent to A", got_last[0].size() >= 2, 1);
    begin
      bit found_rpt = 1'b0;
      bit found_irq = 1'b0;
      foreach (got_last[1][k]) begin
        if (got_last[1][k] == {32'h0000_2A17, 7'd0, 1'b1, 8'h0C, OP_ERR_RPT}) found_rpt = 1'b1;
        if (got_last[1][k] == {47'd0, 1'b1, OP_IRQ}) found_irq = 1'b1;
      end
      expect_eq("ERR_RPT to B", found_rpt, 1);
      expect_eq("IRQ level 1 to B", found_irq, 1);
    end
    got_last[0].delete();
    got_last[1].delete();

    // only A selected: level falls, a second error is not logged
    apb_write(IRQ_DEST, 32'h3);
    @(negedge clk);
    err_valid[0] = 1'b1;
    err_code[0]  = 8'h01;
    @(negedge clk);
    err_valid[0] = 1'b0;
    apb_write(IRQ_STATUS, 32'h0000_0400);
    repeat (10) @(negedge clk);
    expect_eq("messages to A", got_last[0].size(), 1);
    expect_eq("IRQ level 0 to A", got_last[0][0], {47'd0, 1'b0, OP_IRQ});
    expect_eq("nothing to B", got_last[1].size(), 0);

    // ERR_RPT and IRQ wait behind completions, alternating with them
    apb_write(ERRLOG_CODE, 32'h8000_0000);
    tx_ready[0] = 1'b0;
    sb_send(0, msg_request(1'b0, ID, 4'h1, 0));
    sb_send(0, msg_request(1'b0, CTRL, 4'h2, 0));
    @(negedge clk);
    err_valid[0] = 1'b1;
    err_code[0] = 8'h02;
    err_detail[0] = 32'h0000_0055;
    irq_evt = 14'h0400;
    @(negedge clk);
    err_valid[0] = 1'b0;
    irq_evt = '0;
    repeat (5) @(negedge clk);
    got_last[0].delete();
    tx_ready[0] = 1'b1;
    repeat (10) @(negedge clk);
    expect_eq("four messages after release", got_last[0].size(), 4);
    if (got_last[0].size() == 4) begin
      expect_eq("first: completion", got_last[0][0][3:0], OP_REG_CPL);
      expect_eq("second: report", got_last[0][1][3:0], OP_ERR_RPT);
      expect_eq("third: completion", got_last[0][2][3:0], OP_REG_CPL);
      expect_eq("fourth: irq", got_last[0][3][3:0], OP_IRQ);
    end
    apb_write(IRQ_STATUS, 32'h3FFF);
    apb_write(ERRLOG_CODE, 32'h8000_0000);
    apb_write(IRQ_DEST, 32'h1);
    apb_write(IRQ_ENABLE, 32'h0);
    drain_messages();
  endtask

  // back-to-back APB transfers without an idle cycle
  task automatic test_back_to_back();
    bit [31:0] rdata;
    bit err;
    @(negedge clk);
    apb_setup(1'b1, LP_CFG, 32'h0000_1357, 4'hF);
    @(negedge clk);
    apb_finish(rdata, err, 0);
    apb_setup(1'b0, LP_CFG, 0, 0);
    @(negedge clk);
    apb_finish(rdata, err, 0);
    expect_eq("read right after a write", rdata, 32'h0000_1357);
    apb_setup(1'b0, 12'h0A0, 0, 0);
    @(negedge clk);
    apb_finish(rdata, err, 0);
    expect_eq("unmapped read in a burst", err, 1);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // reset in an access, and an access at the end of reset
  task automatic release_and_count(output int complete_edge, input bit [31:0] expected_rdata,
                                   input bit expected_err);
    complete_edge = 0;
    for (
        int edge_count = 1;
        edge_count <= RESET_COMPLETE_EDGE + 2 && complete_edge == 0;
        edge_count++
    ) begin
      @(negedge clk);
      if (psel && penable && pready) begin
        complete_edge = edge_count + 1;
        expect_eq("prdata of the held access", prdata, expected_rdata);
        expect_eq("pslverr of the held access", pslverr, expected_err);
        if (apb_want) fail("held access answered before it took effect");
        @(negedge clk);
        psel = 1'b0;
        penable = 1'b0;
      end else if (!psel) begin
        psel = 1'b1;
        penable = 1'b0;
      end else begin
        penable = 1'b1;
      end
    end
  endtask

  task automatic test_reset();
    int complete_edge;
    quiet_events();

    // reset in the access phase of a write; the held write is carried out after reset
    apb_write(IRQ_ENABLE, 32'h3);
    apb_write(CT_CTRL, 32'h3);
    @(negedge clk);
    evt_ct_good = '{1'b1, 1'b1};
    evt_ct_null = '{1'b1, 1'b1};
    @(negedge clk);
    quiet_events();
    @(negedge clk);
    apb_setup(1'b1, LP_CFG, 32'h0000_2468, 4'hF);
    @(negedge clk);
    penable = 1'b1;
    #0.3ns;
    rst_n_in = 1'b0;
    #0.2ns;
    expect_eq("pready in reset", pready, 0);
    expect_eq("prdata in reset", prdata, 0);
    expect_eq("pslverr in reset", pslverr, 0);
    expect_eq("irq in reset", irq, 0);
    expect_eq("tx_valid A in reset", tx_valid[0], 0);
    expect_eq("tx_valid B in reset", tx_valid[1], 0);
    repeat (4) begin
      @(negedge clk);
      expect_eq("pready held low in reset", pready, 0);
    end
    apb_want   = 1'b1;
    exp_prdata = 0;
    rst_n_in   = 1'b1;
    release_and_count(complete_edge, 32'd0, 1'b0);
    expect_eq("edge completing the access held over reset", complete_edge, RESET_COMPLETE_EDGE);
    apb_check(LP_CFG, 32'h0000_2468, "held write carried out after reset");
    apb_check(IRQ_ENABLE, 32'h0, "IRQ_ENABLE cleared by reset");
    apb_check(CT_CTRL, 32'h0, "CT_CTRL cleared by reset");
    foreach (CT_GOOD[p]) begin
      apb_check(CT_GOOD[p], 0, "CT_GOOD cleared by reset");
      apb_check(CT_NULL[p], 0, "CT_NULL cleared by reset");
    end

    // setup phase in the first cycle after rst_n rises
    @(negedge clk);
    rst_n_in = 1'b0;
    repeat (3) @(negedge clk);
    paddr = CTRL;
    pwrite = 1'b0;
    pstrb = 4'h0;
    apb_w = 1'b0;
    apb_a = CTRL;
    apb_d = 0;
    apb_s = 0;
    apb_want = 1'b1;
    rst_n_in = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    release_and_count(complete_edge, 32'h0000_0003, 1'b0);
    expect_eq("edge completing an access set up as reset ends", complete_edge, RESET_COMPLETE_EDGE);

    // setup phase in the second cycle after rst_n rises
    @(negedge clk);
    rst_n_in = 1'b0;
    repeat (3) @(negedge clk);
    apb_a = ID;
    paddr = ID;
    apb_want = 1'b1;
    rst_n_in = 1'b1;
    release_and_count(complete_edge, ID_VALUE, 1'b0);
    expect_eq("edge completing an access set up one cycle later", complete_edge,
              RESET_COMPLETE_EDGE);
    repeat (2) @(negedge clk);
  endtask

  // random accesses against the model with events every cycle
  bit events_on = 1'b0;
  bit events_seeded = 1'b0;

  always @(negedge clk) begin
    if (events_on) begin
      if (!events_seeded) begin
        void'($urandom(seed ^ 32'h0000_5EED));
        events_seeded = 1'b1;
      end
      for (int p = 0; p < 2; p++) begin
        evt[p] = 16'($urandom) & 16'($urandom);
        evt_corrected[p] = ($urandom_range(3) == 0) ? 3'($urandom_range(4)) : 3'd0;
        evt_lane[p] = 18'($urandom) & 18'($urandom) & 18'($urandom);
        evt_lane_add[p] = ($urandom_range(15) == 0);
        for (int l = 0; l < 18; l++) evt_lane_errors[p][11*l+:11] = 11'($urandom);
        evt_nullified[p] = ($urandom_range(7) == 0);
        evt_ct_good[p] = ($urandom_range(5) == 0);
        evt_ct_null[p] = ($urandom_range(9) == 0);
        err_valid[p]  = ($urandom_range(40) == 0);
        err_code[p]   = 8'($urandom_range(13, 1));
        err_detail[p] = $urandom;
        if ($urandom_range(20) == 0) begin
          sts_state[p] = 4'($urandom_range(7));
          sts_eb_fill[p] = 5'($urandom);
          sts_rx_lanes[p] = 18'($urandom);
          sts_null_ok[p] = 1'($urandom);
        end
      end
      irq_evt  = ($urandom_range(10) == 0) ? 14'(1 << $urandom_range(13)) : 14'd0;
      tx_ready = '{$urandom_range(3) != 0, $urandom_range(3) != 0};
    end
  end

  function automatic bit [11:0] random_addr();
    bit [11:0] picks[$] = '{
        CTRL,
        SKIP_INTERVAL,
        REPLAY_TIMEOUT,
        RETRAIN_CFG,
        DRR_QUANTUM,
        POOL_CAP,
        LP_CFG,
        A_STATUS,
        B_STATUS,
        A_RX_LANES,
        LP_STATUS,
        IRQ_STATUS,
        IRQ_ENABLE,
        IRQ_DEST,
        ERRLOG_CODE,
        ERRLOG_DETAIL,
        ID,
        PARAM,
        12'h024,
        12'h0FC,
        12'h180,
        12'h190,
        12'h184,
        12'h188,
        12'h194,
        12'h198,
        12'h18C,
        12'h19C,
        12'h248
    };
    case ($urandom_range(
        3
    ))
      0: return HOP_BASE[$urandom_range(1)] + 12'(4 * $urandom_range(15));
      1: return LANE_BASE[$urandom_range(1)] + 12'(4 * $urandom_range(17));
      default: return picks[$urandom_range(picks.size()-1)];
    endcase
  endfunction

  function automatic bit [31:0] random_data(input bit [11:0] addr);
    bit [31:0] wdata = $urandom;
    // IRQ and ERR_RPT messages are checked in their own test
    if (addr == IRQ_DEST) wdata[2:1] = 2'b00;
    if (addr == IRQ_STATUS && $urandom_range(1) == 1) wdata = 32'h3FFF;
    if (addr == ERRLOG_CODE) wdata[31] = ($urandom_range(3) == 0);
    return wdata;
  endfunction

  task automatic sb_random(input int p);
    while (events_on) begin
      bit [11:0] addr = random_addr() | 12'($urandom_range(3));
      sb_send(p, msg_request($urandom_range(2) == 0, addr, 4'($urandom), random_data(addr)));
      repeat ($urandom_range(40)) @(negedge clk);
    end
  endtask

  task automatic test_random(input int count);
    events_on = 1'b1;
    fork
      sb_random(0);
      sb_random(1);
      begin
        for (int k = 0; k < count; k++) begin
          bit [11:0] addr = random_addr();
          bit [31:0] rdata;
          bit err;
          apb($urandom_range(2) == 0, addr | 12'($urandom_range(3)), random_data(addr),
              4'($urandom), rdata, err);
        end
        events_on = 1'b0;
      end
    join
    @(negedge clk);
    quiet_events();
    drain_messages();
  endtask

  // writes of random data to every word address, then reads of every one
  task automatic test_sweep();
    bit [31:0] rdata;
    bit err;
    for (int w = 0; w < 1024; w++) begin
      bit [11:0] addr = 12'(4 * w);
      bit [31:0] wdata = $urandom;
      if (addr == IRQ_DEST) wdata[2:1] = 2'b00;
      apb(1'b1, addr, wdata, 4'($urandom), rdata, err);
      expect_eq($sformatf("PSLVERR on write of 0x%03h", addr), err, !is_mapped(addr
                ) || addr == ID || addr == PARAM || (addr >= A_STATUS && addr <= LP_STATUS) ||
                    addr == ERRLOG_DETAIL || addr >= 12'h100);
    end
    for (int w = 0; w < 1024; w++) apb(1'b0, 12'(4 * w), 0, 0, rdata, err);
  endtask

  // lane counters reach all ones by real events
  task automatic test_lane_saturation();
    bit [31:0] rdata;
    @(negedge clk);
    for (int p = 0; p < 2; p++) begin
      evt_lane_add[p] = 1'b1;
      evt_lane_errors[p] = {198{1'b1}};
      evt_lane[p] = {18{1'b1}};
    end
    repeat ((1 << 21) + 10) @(negedge clk);
    quiet_events();
    for (int p = 0; p < 2; p++) begin
      for (int l = 0; l < 18; l++) begin
        apb_read(LANE_BASE[p] + 12'(4 * l), rdata);
        expect_eq("lane counter saturated", rdata, 32'hFFFF_FFFF);
      end
    end
    for (int p = 0; p < 2; p++)
      for (int l = 0; l < 18; l++) apb_check(LANE_BASE[p] + 12'(4 * l), 0, "lane cleared");
  endtask

  // ---------------------------------------------------------------------
  // sequence
  // ---------------------------------------------------------------------
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("random=%d", random_count));
    void'($urandom(seed));
    #0.1ns rst_n_in = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n_in = 1'b1;
    repeat (3) @(negedge clk);

    test_reset_values();
    test_access_kinds();
    test_strobes();
    test_skip_clamp();
    test_status();
    test_counters();
    test_irq();
    test_errlog();
    test_back_to_back();
    test_sideband();
    test_concurrent();
    test_same_cycle();
    test_backpressure();
    test_reports();
    test_report_rules();
    test_reset();
    test_random(random_count);
    test_sweep();
    if ($test$plusargs("lane_saturation")) test_lane_saturation();
    drain_messages();

    if (errors == 0) begin
      $display("PASS tb_csr seed %0d: %0d checks in %0d cycles", seed, checks, cycle);
      $finish;
    end else begin
      $display("FAIL tb_csr seed %0d: %0d errors in %0d checks", seed, errors, checks);
      $fatal(1, "tb_csr failed");
    end
  end

  // watchdog
  initial begin
    void'($value$plusargs("max_cycles=%d", max_cycles));
    repeat (max_cycles) @(posedge clk);
    $display("FAIL tb_csr watchdog after %0d cycles", max_cycles);
    $fatal(1, "tb_csr watchdog");
  end

endmodule
