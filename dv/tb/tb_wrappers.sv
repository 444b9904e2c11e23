// Self-checking testbench for the sync, reset, crossing, RAM and clock gate wrappers.
module tb_wrappers;

  int errors = 0;

  task automatic fail(input string what);
    errors++;
    $display("FAIL %s at %0t", what, $time);
  endtask

  // ---------------------------------------------------------------------
  // mrt_cdc_bus, two lanes with unrelated clocks
  // ---------------------------------------------------------------------
  localparam int CDC_WIDTH = 24;
  localparam int CDC_COUNT = 400;
  localparam int CDC_LANES = 2;

  bit cdc_done[CDC_LANES];

  for (genvar lane = 0; lane < CDC_LANES; lane++) begin : g_cdc
    // lane 0 crosses fast to slow, lane 1 slow to fast
    localparam realtime SRC_HALF = (lane == 0) ? 1.111ns : 2.537ns;
    localparam realtime DST_HALF = (lane == 0) ? 2.537ns : 0.913ns;

    logic                 src_clk = 1'b0;
    logic                 dst_clk = 1'b0;
    /* verilator lint_off SYNCASYNCNET */  // the bound checker samples the resets in disable iff
    logic                 src_rst_n = 1'b0;
    logic                 dst_rst_n = 1'b0;
    /* verilator lint_on SYNCASYNCNET */
    logic [CDC_WIDTH-1:0] src_data = '0;
    logic                 src_valid = 1'b0;
    logic                 src_busy;
    logic [CDC_WIDTH-1:0] dst_data;
    logic                 dst_valid;
    logic [CDC_WIDTH-1:0] sent_queue       [$];
    int                   received;

    initial forever #(SRC_HALF) src_clk = ~src_clk;
    initial forever #(DST_HALF) dst_clk = ~dst_clk;

    mrt_cdc_bus #(
        .WIDTH(CDC_WIDTH)
    ) u_cdc (
        .src_clk  (src_clk),
        .src_rst_n(src_rst_n),
        .src_data (src_data),
        .src_valid(src_valid),
        .src_busy (src_busy),
        .dst_clk  (dst_clk),
        .dst_rst_n(dst_rst_n),
        .dst_data (dst_data),
        .dst_valid(dst_valid)
    );

    // With +cdc_resets the two sides are reset apart now and then, each side
    // first in turn and the other up to six of its cycles later. Until the
    // destination is reset it may still deliver the transfer in flight or the
    // last value once more, and a value sent before the source reset may be
    // lost. Everything sent after both resets must arrive in order.
    bit                   resets_apart;
    bit                   episode_open = 1'b0;
    bit                   resets_done = 1'b0;
    logic [CDC_WIDTH-1:0] maybe_queue      [$];
    logic [CDC_WIDTH-1:0] last_received;
    int                   episodes = 0;
    int                   maybe_received = 0;

    initial resets_apart = $test$plusargs("cdc_resets");

    // source, random gaps, waits out busy
    initial begin
      automatic int sent = 0;
      #20ns;
      src_rst_n = 1'b1;
      dst_rst_n = 1'b1;
      while (sent < CDC_COUNT) begin
        @(negedge src_clk);
        src_valid = 1'b0;
        if (!src_rst_n && !src_busy) fail($sformatf("cdc lane %0d: not busy in a source reset", lane));
        if (!src_busy && $urandom_range(3) != 0) begin
          src_data  = CDC_WIDTH'($urandom);
          src_valid = 1'b1;
          if (episode_open) maybe_queue.push_back(src_data);
          else sent_queue.push_back(src_data);
          sent++;
        end
      end
      @(negedge src_clk);
      src_valid = 1'b0;
      // allow the last value to land and be acknowledged
      repeat (20) @(negedge src_clk);
      if (src_busy) fail($sformatf("cdc lane %0d: busy stuck", lane));
      if (!resets_apart && received != CDC_COUNT)
        fail($sformatf("cdc lane %0d: %0d of %0d values received", lane, received, CDC_COUNT));
      if (sent_queue.size() != 0)
        fail($sformatf("cdc lane %0d: %0d values never delivered", lane, sent_queue.size()));
      if (resets_apart && !resets_done)
        fail($sformatf("cdc lane %0d: %0d reset episodes only", lane, episodes));
      if (resets_apart)
        $display("cdc lane %0d: %0d reset episodes, %0d of %0d values received, %0d of them in an episode",
                 lane, episodes, received, CDC_COUNT, maybe_received);
      cdc_done[lane] = 1'b1;
    end

    /* verilator lint_off ZERODLY */  // random placement between clock edges
    // side 1 is the source, side 0 the destination
    task automatic enter_reset(input bit source, input int edges);
      repeat (edges) begin
        if (source) @(posedge src_clk);
        else @(posedge dst_clk);
      end
      #($urandom_range(2 * int'((source ? SRC_HALF : DST_HALF) / 1ps) - 1, 1) * 1ps);
      if (source) src_rst_n = 1'b0;
      else dst_rst_n = 1'b0;
    endtask

    task automatic leave_reset(input bit source, input int edges);
      repeat (edges) begin
        if (source) @(negedge src_clk);
        else @(negedge dst_clk);
      end
      if (source) src_rst_n = 1'b1;
      else dst_rst_n = 1'b1;
    endtask

    task automatic reset_apart(input bit source_first, input int lag);
      bit source_released_first;

      episode_open = 1'b1;
      while (sent_queue.size() > 0) maybe_queue.push_back(sent_queue.pop_front());
      if (received > 0) maybe_queue.push_back(last_received);

      enter_reset(source_first, 1);
      enter_reset(!source_first, lag);

      // nothing sent so far can arrive once both sides are in reset
      maybe_queue.delete();
      episode_open = 1'b0;
      repeat (4) @(negedge dst_clk);
      repeat (4) @(negedge src_clk);

      source_released_first = $urandom_range(1) != 0;
      leave_reset(source_released_first, 0);
      leave_reset(!source_released_first, $urandom_range(3));
      episodes++;
    endtask
    /* verilator lint_on ZERODLY */

    initial begin
      if (resets_apart) begin
        #20ns;
        for (int episode = 0; episode < 12; episode++) begin
          repeat ($urandom_range(60, 20)) @(negedge src_clk);
          reset_apart(episode % 2 == 0, $urandom_range(6));
        end
        resets_done = 1'b1;
      end
    end

    // destination, in order and exactly once, and in a reset episode only
    // values the source held
    always @(negedge dst_clk) begin
      if (dst_valid) begin
        automatic int found = -1;
        foreach (maybe_queue[index]) if (maybe_queue[index] === dst_data) found = index;
        if (episode_open && found >= 0) begin
          maybe_received++;
        end else if (sent_queue.size() == 0) begin
          fail($sformatf("cdc lane %0d: extra value %h", lane, dst_data));
        end else begin
          if (dst_data !== sent_queue[0])
            fail($sformatf("cdc lane %0d: got %h expected %h", lane, dst_data, sent_queue[0]));
          void'(sent_queue.pop_front());
        end
        last_received = dst_data;
        received <= received + 1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // mrt_ram_sp, buffer-sized and odd-sized
  // ---------------------------------------------------------------------
  localparam int RAM_CONFIGS = 2;
  localparam int RAM_OPS = 4000;

  bit ram_done[RAM_CONFIGS];
  logic ram_clk = 1'b0;

  initial forever #1.5ns ram_clk = ~ram_clk;

  for (genvar config_index = 0; config_index < RAM_CONFIGS; config_index++) begin : g_ram
    localparam int WIDTH = (config_index == 0) ? 1024 : 40;
    localparam int DEPTH = (config_index == 0) ? 128 : 100;
    localparam int ADDR_WIDTH = $clog2(DEPTH);

    logic                  en = 1'b0;
    logic                  we = 1'b0;
    logic [ADDR_WIDTH-1:0] addr = '0;
    logic [     WIDTH-1:0] wdata = '0;
    logic [     WIDTH-1:0] rdata;
    logic [     WIDTH-1:0] shadow                [DEPTH];
    logic [     WIDTH-1:0] expected;
    bit                    expected_valid = 1'b0;

    mrt_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (ram_clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    function automatic logic [WIDTH-1:0] random_word();
      logic [WIDTH-1:0] word;
      for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        word = (word << 32) | WIDTH'($urandom);
      end
      return word;
    endfunction

    initial begin
      automatic int last_written = 0;
      automatic int reads = 0;
      for (int op = 0; op < DEPTH + RAM_OPS; op++) begin
        @(negedge ram_clk);

        // rdata follows the last read and holds through idle and write cycles
        if (expected_valid && rdata !== expected) begin
          fail($sformatf("ram %0d: rdata %h expected %h", config_index, rdata, expected));
        end

        en = 1'b0;
        we = 1'b0;
        if (op < DEPTH) begin
          en   = 1'b1;
          we   = 1'b1;
          addr = ADDR_WIDTH'(op);
        end else begin
          case ($urandom_range(
              3
          ))
            0: ;
            1: begin
              en   = 1'b1;
              we   = 1'b1;
              addr = ADDR_WIDTH'($urandom_range(DEPTH - 1));
            end
            default: begin
              en = 1'b1;
              addr = ADDR_WIDTH'($urandom_range(1) != 0 ? last_written : $urandom_range(DEPTH - 1));
            end
          endcase
          // we without en must do nothing
          if (!en && $urandom_range(1) != 0) begin
            we = 1'b1;
          end
        end
        wdata = random_word();

        if (en && we) begin
          shadow[addr] = wdata;
          last_written = int'(addr);
        end else if (en) begin
          expected = shadow[addr];
          expected_valid = 1'b1;
          reads++;
        end
      end
      @(negedge ram_clk);
      if (rdata !== expected) fail($sformatf("ram %0d: last read", config_index));
      if (reads < RAM_OPS / 4) fail($sformatf("ram %0d: only %0d reads", config_index, reads));
      ram_done[config_index] = 1'b1;
    end
  end

`ifdef MRT_ASAP7_MACROS
  // grid placement: word 69, bits 1023:768 sit in row 1, column 3
  initial begin
    wait (ram_done[0]);
    if (g_ram[0].u_ram.g_row[1].g_col[3].u_macro.mem[5] !== g_ram[0].shadow[69][1023:768]) begin
      fail("ram 0: word 69 not in macro row 1 column 3");
    end
  end
`endif

  // ---------------------------------------------------------------------
  // mrt_rst_sync and mrt_sync
  // ---------------------------------------------------------------------
  logic       sync_clk = 1'b0;
  logic       rst_in_n = 1'b0;
  logic       rst_out_n;
  logic [3:0] sync_d = 4'h0;
  logic [3:0] sync_q;
  bit         sync_done = 1'b0;

  initial forever #2ns sync_clk = ~sync_clk;

  mrt_rst_sync u_rst_sync (
      .clk      (sync_clk),
      .rst_n_in (rst_in_n),
      .rst_n_out(rst_out_n)
  );

  mrt_sync #(
      .WIDTH      (4),
      .STAGES     (3),
      .RESET_VALUE(4'ha)
  ) u_sync (
      .clk  (sync_clk),
      .rst_n(rst_out_n),
      .d    (sync_d),
      .q    (sync_q)
  );

  initial begin
    repeat (3) @(posedge sync_clk);
    #0.1ns;
    if (rst_out_n !== 1'b0) fail("rst_sync: not in reset");
    if (sync_q !== 4'ha) fail("sync: reset value");

    // release between edges, out rises on the second rising edge
    @(negedge sync_clk);
    #0.5ns rst_in_n = 1'b1;
    @(posedge sync_clk);
    #0.1ns;
    if (rst_out_n !== 1'b0) fail("rst_sync: released after one edge");
    @(posedge sync_clk);
    #0.1ns;
    if (rst_out_n !== 1'b1) fail("rst_sync: not released after two edges");

    // q follows d after exactly three edges
    @(negedge sync_clk);
    sync_d = 4'h5;
    for (int edge_count = 1; edge_count <= 3; edge_count++) begin
      @(posedge sync_clk);
      #0.1ns;
      if ((edge_count < 3 && sync_q !== 4'ha) || (edge_count == 3 && sync_q !== 4'h5)) begin
        fail($sformatf("sync: q %h after %0d edges", sync_q, edge_count));
      end
    end

    // assertion is asynchronous, mid-cycle
    @(posedge sync_clk);
    #0.7ns rst_in_n = 1'b0;
    #0.1ns;
    if (rst_out_n !== 1'b0) fail("rst_sync: assertion waited for a clock");
    if (sync_q !== 4'ha) fail("sync: not reset asynchronously");
    sync_done = 1'b1;
  end

  // ---------------------------------------------------------------------
  // mrt_clkgate
  // ---------------------------------------------------------------------
  logic gate_en = 1'b0;
  logic gate_test_en = 1'b0;
  logic gclk;
  int   gclk_edges;
  bit   gate_done = 1'b0;

  mrt_clkgate u_clkgate (
      .clk    (sync_clk),
      .en     (gate_en),
      .test_en(gate_test_en),
      .gclk   (gclk)
  );

  always @(posedge gclk) gclk_edges <= gclk_edges + 1;

  initial begin
    automatic int edges_before;
    repeat (4) @(negedge sync_clk);
    if (gclk_edges != 0) fail("clkgate: pulses while disabled");

    gate_en = 1'b1;
    repeat (4) @(negedge sync_clk);
    if (gclk_edges != 4) fail($sformatf("clkgate: %0d pulses, expected 4", gclk_edges));

    // en dropped while clk is high must not cut the current pulse
    @(posedge sync_clk);
    #0.5ns gate_en = 1'b0;
    #0.1ns;
    if (gclk !== 1'b1) fail("clkgate: pulse cut short");
    @(negedge sync_clk);
    edges_before = gclk_edges;
    repeat (4) @(negedge sync_clk);
    if (gclk_edges != edges_before) fail("clkgate: pulses after disable");

    // en that rises and falls again while clk is low, as an asynchronous reset of its
    // flop does, must not give a pulse at the next rising edge
    gate_en = 1'b1;
    #0.2ns gate_en = 1'b0;
    @(negedge sync_clk);
    if (gclk_edges != edges_before) fail("clkgate: pulse after en fell in the low phase");

    gate_test_en = 1'b1;
    repeat (3) @(negedge sync_clk);
    if (gclk_edges != edges_before + 3) fail("clkgate: test_en ignored");
    gate_test_en = 1'b0;
    gate_done = 1'b1;
  end

  // ---------------------------------------------------------------------
  // end of test
  // ---------------------------------------------------------------------
  initial begin
    fork
      begin
        wait (cdc_done[0] && cdc_done[1] && ram_done[0] && ram_done[1] && sync_done && gate_done);
        #20ns;
      end
      begin
        #200us;
        fail("timeout");
      end
    join_any
`ifdef MRT_ASAP7_MACROS
    $display("ram build: ASAP7 macros");
`else
    $display("ram build: behavioural");
`endif
    if (errors == 0) begin
      $display("PASS tb_wrappers");
      $finish;
    end else begin
      $display("FAIL tb_wrappers: %0d errors", errors);
      $fatal(1, "tb_wrappers failed");
    end
  end

endmodule
