// Gate-level mrt_top from X through reset with idle PHY, sideband and APB inputs
`timescale 1ns / 1fs

module mrt_gate_top_tb;

  localparam RESET_CYCLES = 16;
  localparam IDLE_CYCLES = 400;
  localparam APB_LIMIT = 16;
  localparam [11:0] REG_ID = 12'h000;
  localparam [31:0] ID_VALUE = 32'h4D52_5401;

  reg clk;
  reg rst_n;
  reg a_rx_clk;
  reg a_rx_rst_n;
  reg b_rx_clk;
  reg b_rx_rst_n;
  reg [11:0] paddr;
  reg psel;
  reg penable;
  reg pwrite;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;

  wire [575:0] a_tx_data;
  wire [17:0] a_tx_idle;
  wire a_sb_tx_clk;
  wire a_sb_tx_data;
  wire [575:0] b_tx_data;
  wire [17:0] b_tx_idle;
  wire b_sb_tx_clk;
  wire b_sb_tx_data;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  integer cycle;
  integer checked;
  integer errors;
  integer wait_cycles;
  reg [31:0] id_read;
  reg checking;

  // The receive clocks run 270 ppm off clk in either sign, so the crossings
  // see every alignment within the run.
  initial begin
    clk = 1'b0;
    #0.3;
    forever #1.111 clk = ~clk;
  end

  initial begin
    a_rx_clk = 1'b0;
    #0.9;
    forever #1.1113 a_rx_clk = ~a_rx_clk;
  end

  initial begin
    b_rx_clk = 1'b0;
    #1.6;
    forever #1.1107 b_rx_clk = ~b_rx_clk;
  end

  mrt_top u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .a_rx_clk    (a_rx_clk),
      .a_rx_rst_n  (a_rx_rst_n),
      .a_rx_data   (576'd0),
      .a_rx_detect (18'd0),
      .a_tx_data   (a_tx_data),
      .a_tx_idle   (a_tx_idle),
      .a_sb_tx_clk (a_sb_tx_clk),
      .a_sb_tx_data(a_sb_tx_data),
      .a_sb_rx_clk (1'b0),
      .a_sb_rx_data(1'b0),
      .b_rx_clk    (b_rx_clk),
      .b_rx_rst_n  (b_rx_rst_n),
      .b_rx_data   (576'd0),
      .b_rx_detect (18'd0),
      .b_tx_data   (b_tx_data),
      .b_tx_idle   (b_tx_idle),
      .b_sb_tx_clk (b_sb_tx_clk),
      .b_sb_tx_data(b_sb_tx_data),
      .b_sb_rx_clk (1'b0),
      .b_sb_rx_data(1'b0),
      .paddr       (paddr),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .irq         (irq)
  );

  // every output, in port order
  wire [1225:0] outputs = {
    a_tx_data,
    a_tx_idle,
    a_sb_tx_clk,
    a_sb_tx_data,
    b_tx_data,
    b_tx_idle,
    b_sb_tx_clk,
    b_sb_tx_data,
    prdata,
    pready,
    pslverr,
    irq
  };

  task report_unknown;
    begin
      errors = errors + 1;
      if (errors <= 8) begin
        $display("FAIL cycle %0d after reset: unknown output at %0t ns", cycle, $time);
        if (^a_tx_data === 1'bx) $display("  a_tx_data %h", a_tx_data);
        if (^a_tx_idle === 1'bx) $display("  a_tx_idle %b", a_tx_idle);
        if (^{a_sb_tx_clk, a_sb_tx_data} === 1'bx)
          $display("  a_sb_tx_clk %b a_sb_tx_data %b", a_sb_tx_clk, a_sb_tx_data);
        if (^b_tx_data === 1'bx) $display("  b_tx_data %h", b_tx_data);
        if (^b_tx_idle === 1'bx) $display("  b_tx_idle %b", b_tx_idle);
        if (^{b_sb_tx_clk, b_sb_tx_data} === 1'bx)
          $display("  b_sb_tx_clk %b b_sb_tx_data %b", b_sb_tx_clk, b_sb_tx_data);
        if (^{prdata, pready, pslverr, irq} === 1'bx)
          $display("  prdata %h pready %b pslverr %b irq %b", prdata, pready, pslverr, irq);
      end
    end
  endtask

  // known outputs at both edges of every cycle after reset
  always @(clk) begin
    if (checking) begin
      checked = checked + 1;
      if (^outputs === 1'bx) report_unknown;
    end
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1) cycle <= cycle + 1;
  end

  initial begin
    cycle = 0;
    checked = 0;
    errors = 0;
    checking = 1'b0;
    rst_n = 1'bx;
    a_rx_rst_n = 1'bx;
    b_rx_rst_n = 1'bx;
    paddr = 12'd0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = 32'd0;
    pstrb = 4'd0;
    pprot = 3'd0;

    // reset values with every reset asserted
    #0.1;
    rst_n = 1'b0;
    a_rx_rst_n = 1'b0;
    b_rx_rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    if (a_tx_data !== 576'd0 || b_tx_data !== 576'd0 || a_tx_idle !== {18{1'b1}} ||
        b_tx_idle !== {18{1'b1}} || {a_sb_tx_clk, a_sb_tx_data, b_sb_tx_clk, b_sb_tx_data} !== 4'd0 ||
        {prdata, pready, pslverr, irq} !== 35'd0) begin
      $display("FAIL in reset: tx_idle %b %b, tx_data zero %b %b, sideband %b, prdata %h, %b %b %b",
               a_tx_idle, b_tx_idle, a_tx_data === 576'd0, b_tx_data === 576'd0,
               {a_sb_tx_clk, a_sb_tx_data, b_sb_tx_clk, b_sb_tx_data}, prdata, pready, pslverr,
               irq);
      errors = errors + 1;
    end

    rst_n = 1'b1;
    a_rx_rst_n = 1'b1;
    b_rx_rst_n = 1'b1;
    checking = 1'b1;
    repeat (IDLE_CYCLES) @(negedge clk);

    // one APB read, so that a netlist stuck in reset does not pass
    psel  = 1'b1;
    paddr = REG_ID;
    @(negedge clk);
    penable = 1'b1;
    wait_cycles = 0;
    while (pready !== 1'b1 && wait_cycles < APB_LIMIT) begin
      @(negedge clk);
      wait_cycles = wait_cycles + 1;
    end
    id_read = prdata;
    if (pready !== 1'b1 || prdata !== ID_VALUE || pslverr !== 1'b0) begin
      $display("FAIL ID read: pready %b prdata %h pslverr %b, expected %h", pready, prdata, pslverr,
               ID_VALUE);
      errors = errors + 1;
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    repeat (8) @(negedge clk);

    if (errors == 0)
      $display("PASS every output known on %0d clk edges in %0d cycles after reset, ID %h",
               checked, cycle, id_read);
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
