// Two behavioral neighbors back to back through channels, shared by tb_link_self and tb_phy_self

localparam realtime PERIOD = 2.222ns;
localparam realtime PHASE = 0.3ns;

logic rst_n = 1'b0;
logic clk1 = 1'b0;
logic fwd1 = 1'b0;
logic clk2 = 1'b0;
logic fwd2 = 1'b0;
realtime half1;
realtime half2;

logic [575:0] data_12;
logic [17:0] idle_12;
logic [575:0] wire_12;
logic [17:0] detect_12;
logic [575:0] data_21;
logic [17:0] idle_21;
logic [575:0] wire_21;
logic [17:0] detect_21;
logic sb_clk_12;
logic sb_data_12;
logic sb_clk_21;
logic sb_data_21;

tb_nbr_phy #(
    .NAME("n1")
) u_n1 (
    .clk(clk1),
    .rst_n(rst_n),
    .rx_clk(fwd2),
    .tx_data(data_12),
    .tx_idle(idle_12),
    .rx_data(wire_21),
    .rx_detect(detect_21),
    .sb_tx_clk(sb_clk_12),
    .sb_tx_data(sb_data_12),
    .sb_rx_clk(sb_clk_21),
    .sb_rx_data(sb_data_21)
);

tb_nbr_phy #(
    .NAME("n2")
) u_n2 (
    .clk(clk2),
    .rst_n(rst_n),
    .rx_clk(fwd1),
    .tx_data(data_21),
    .tx_idle(idle_21),
    .rx_data(wire_12),
    .rx_detect(detect_12),
    .sb_tx_clk(sb_clk_21),
    .sb_tx_data(sb_data_21),
    .sb_rx_clk(sb_clk_12),
    .sb_rx_data(sb_data_12)
);

tb_channel #(
    .NAME("ch12")
) u_ch12 (
    .clk(clk1),
    .tx_data(data_12),
    .tx_idle(idle_12),
    .rx_data(wire_12),
    .rx_detect(detect_12)
);

tb_channel #(
    .NAME("ch21")
) u_ch21 (
    .clk(clk2),
    .tx_data(data_21),
    .tx_idle(idle_21),
    .rx_data(wire_21),
    .rx_detect(detect_21)
);

// clocks, each with its forwarded copy a little later
/* verilator lint_off ZERODLY */  // half periods come from plusargs
initial begin
  int ppm;
  if (!$value$plusargs("ppm1=%d", ppm)) ppm = 0;
  half1 = PERIOD * (1.0 - real'(ppm) * 1.0e-6) / 2.0;
  if (!$value$plusargs("ppm2=%d", ppm)) ppm = 0;
  half2 = PERIOD * (1.0 - real'(ppm) * 1.0e-6) / 2.0;
  #(0.5ns);
  forever begin
    clk1 = 1'b1;
    #(PHASE);
    fwd1 = 1'b1;
    #(half1 - PHASE);
    clk1 = 1'b0;
    #(PHASE);
    fwd1 = 1'b0;
    #(half1 - PHASE);
  end
end

initial begin
  #(1.7ns);
  forever begin
    clk2 = 1'b1;
    #(PHASE);
    fwd2 = 1'b1;
    #(half2 - PHASE);
    clk2 = 1'b0;
    #(PHASE);
    fwd2 = 1'b0;
    #(half2 - PHASE);
  end
end
/* verilator lint_on ZERODLY */
