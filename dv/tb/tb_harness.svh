// mrt_top between two behavioral neighbors, shared by tb_fwd and tb_top

localparam realtime PERIOD = 2.222ns;
localparam realtime FORWARD_PHASE = 0.4ns;

// ports and neighbor lanes
logic clk = 1'b0;
/* verilator lint_off SYNCASYNCNET */  // reset released between clock edges on purpose
logic rst_n = 1'b1;
/* verilator lint_on SYNCASYNCNET */
logic nbr_rst_n = 1'b0;
logic nclk_a = 1'b0;
logic nclk_b = 1'b0;

logic a_rx_clk = 1'b0;
logic a_rx_rst_n = 1'b1;
logic [575:0] a_rx_data;
logic [17:0] a_rx_detect;
logic [575:0] a_tx_data;
logic [17:0] a_tx_idle;
logic a_sb_tx_clk;
logic a_sb_tx_data;
logic a_sb_rx_clk;
logic a_sb_rx_data;

logic b_rx_clk = 1'b0;
logic b_rx_rst_n = 1'b1;
logic [575:0] b_rx_data;
logic [17:0] b_rx_detect;
logic [575:0] b_tx_data;
logic [17:0] b_tx_idle;
logic b_sb_tx_clk;
logic b_sb_tx_data;
logic b_sb_rx_clk;
logic b_sb_rx_data;

logic [11:0] paddr = '0;
logic psel = 1'b0;
logic penable = 1'b0;
logic pwrite = 1'b0;
logic [31:0] pwdata = '0;
logic [3:0] pstrb = '0;
logic [2:0] pprot = '0;
logic [31:0] prdata;
logic pready;
logic pslverr;
logic irq;

logic [575:0] nbr_a_tx_data;
logic [17:0] nbr_a_tx_idle;
logic [575:0] nbr_a_rx_data;
logic [17:0] nbr_a_rx_detect;
logic [575:0] nbr_b_tx_data;
logic [17:0] nbr_b_tx_idle;
logic [575:0] nbr_b_rx_data;
logic [17:0] nbr_b_rx_detect;

// device, neighbors and channels
mrt_top #(
    .NUM_STACKS(NUM_STACKS),
    .SFB_DEPTH (SFB_DEPTH),
    .RPLY_DEPTH(RPLY_DEPTH),
    .EB_DEPTH  (EB_DEPTH)
) u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .a_rx_clk(a_rx_clk),
    .a_rx_rst_n(a_rx_rst_n),
    .a_rx_data(a_rx_data),
    .a_rx_detect(a_rx_detect),
    .a_tx_data(a_tx_data),
    .a_tx_idle(a_tx_idle),
    .a_sb_tx_clk(a_sb_tx_clk),
    .a_sb_tx_data(a_sb_tx_data),
    .a_sb_rx_clk(a_sb_rx_clk),
    .a_sb_rx_data(a_sb_rx_data),
    .b_rx_clk(b_rx_clk),
    .b_rx_rst_n(b_rx_rst_n),
    .b_rx_data(b_rx_data),
    .b_rx_detect(b_rx_detect),
    .b_tx_data(b_tx_data),
    .b_tx_idle(b_tx_idle),
    .b_sb_tx_clk(b_sb_tx_clk),
    .b_sb_tx_data(b_sb_tx_data),
    .b_sb_rx_clk(b_sb_rx_clk),
    .b_sb_rx_data(b_sb_rx_data),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pprot(pprot),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq)
);

tb_nbr_phy #(
    .NAME("nbr_a")
) u_nbr_a (
    .clk(nclk_a),
    .rst_n(nbr_rst_n),
    .rx_clk(clk),
    .tx_data(nbr_a_tx_data),
    .tx_idle(nbr_a_tx_idle),
    .rx_data(nbr_a_rx_data),
    .rx_detect(nbr_a_rx_detect),
    .sb_tx_clk(a_sb_rx_clk),
    .sb_tx_data(a_sb_rx_data),
    .sb_rx_clk(a_sb_tx_clk),
    .sb_rx_data(a_sb_tx_data)
);

tb_nbr_phy #(
    .NAME("nbr_b")
) u_nbr_b (
    .clk(nclk_b),
    .rst_n(nbr_rst_n),
    .rx_clk(clk),
    .tx_data(nbr_b_tx_data),
    .tx_idle(nbr_b_tx_idle),
    .rx_data(nbr_b_rx_data),
    .rx_detect(nbr_b_rx_detect),
    .sb_tx_clk(b_sb_rx_clk),
    .sb_tx_data(b_sb_rx_data),
    .sb_rx_clk(b_sb_tx_clk),
    .sb_rx_data(b_sb_tx_data)
);

tb_channel #(
    .NAME("a_rx")
) u_ch_a_rx (
    .clk(nclk_a),
    .tx_data(nbr_a_tx_data),
    .tx_idle(nbr_a_tx_idle),
    .rx_data(a_rx_data),
    .rx_detect(a_rx_detect)
);

tb_channel #(
    .NAME("a_tx")
) u_ch_a_tx (
    .clk(clk),
    .tx_data(a_tx_data),
    .tx_idle(a_tx_idle),
    .rx_data(nbr_a_rx_data),
    .rx_detect(nbr_a_rx_detect)
);

tb_channel #(
    .NAME("b_rx")
) u_ch_b_rx (
    .clk(nclk_b),
    .tx_data(nbr_b_tx_data),
    .tx_idle(nbr_b_tx_idle),
    .rx_data(b_rx_data),
    .rx_detect(b_rx_detect)
);

tb_channel #(
    .NAME("b_tx")
) u_ch_b_tx (
    .clk(clk),
    .tx_data(b_tx_data),
    .tx_idle(b_tx_idle),
    .rx_data(nbr_b_rx_data),
    .rx_detect(nbr_b_rx_detect)
);


// core clock, and each neighbor's reference with the copy forwarded to the retimer
real ppm_offset[2];  // neighbor A and B, from plusargs, and tests may move them in mid-run

function automatic realtime half_period(input int port);
  return PERIOD * (1.0 - ppm_offset[port] * 1.0e-6) / 2.0;
endfunction

initial begin
  int ppm;
  ppm_offset = '{0.0, 0.0};
  if ($value$plusargs("ppm_a=%d", ppm)) ppm_offset[0] = real'(ppm);
  if ($value$plusargs("ppm_b=%d", ppm)) ppm_offset[1] = real'(ppm);
end

initial begin
  #(0.3ns);
  forever begin
    clk = 1'b1;
    #(PERIOD / 2.0);
    clk = 1'b0;
    #(PERIOD / 2.0);
  end
end

/* verilator lint_off ZERODLY */  // half periods come from plusargs
initial begin
  realtime half;
  #(0.9ns);
  forever begin
    half = half_period(0);
    nclk_a = 1'b1;
    #(FORWARD_PHASE);
    a_rx_clk = 1'b1;
    #(half - FORWARD_PHASE);
    nclk_a = 1'b0;
    #(FORWARD_PHASE);
    a_rx_clk = 1'b0;
    #(half - FORWARD_PHASE);
  end
end

initial begin
  realtime half;
  #(1.6ns);
  forever begin
    half = half_period(1);
    nclk_b = 1'b1;
    #(FORWARD_PHASE);
    b_rx_clk = 1'b1;
    #(half - FORWARD_PHASE);
    nclk_b = 1'b0;
    #(FORWARD_PHASE);
    b_rx_clk = 1'b0;
    #(half - FORWARD_PHASE);
  end
end
/* verilator lint_on ZERODLY */

// APB
// The accesses run in one copy in this class. Verilator inlines a module task at every call,
// and the tests make hundreds of register accesses.
class apb_bus;
  static task access(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                     output bit [31:0] rdata, output bit err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    while (!pready) @(negedge clk);
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  static task read(input bit [11:0] addr, output bit [31:0] rdata);
    bit err;
    access(1'b0, addr, 32'd0, rdata, err);
    check(!err, $sformatf("APB read of 0x%03h answered with PSLVERR", addr));
  endtask

  static task write(input bit [11:0] addr, input bit [31:0] wdata);
    bit [31:0] unused_data;
    bit err;
    access(1'b1, addr, wdata, unused_data, err);
    check(!err, $sformatf("APB write of 0x%03h answered with PSLVERR", addr));
  endtask
endclass

task automatic apb_access(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                          output bit [31:0] rdata, output bit err);
  apb_bus::access(write, addr, wdata, rdata, err);
endtask

task automatic apb_read(input bit [11:0] addr, output bit [31:0] rdata);
  apb_bus::read(addr, rdata);
endtask

task automatic apb_write(input bit [11:0] addr, input bit [31:0] wdata);
  apb_bus::write(addr, wdata);
endtask
