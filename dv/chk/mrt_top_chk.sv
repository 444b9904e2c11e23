// Top-level cover points of mrt_top: resets in mid-traffic and the elastic buffer depths.
module mrt_top_chk #(
    parameter int EB_DEPTH = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic        a_rx_rst_n,
    input logic        b_rx_rst_n,
    input logic        a_commit_keep,
    input logic        b_commit_keep,
    input logic        a_good_flit,
    input logic        b_good_flit
);

  localparam int TRAFFIC_WINDOW = 1024;
  localparam int AGE_W = 11;

  // cycles since the last payload flit was kept on either port
  logic [AGE_W-1:0] commit_age;
  logic             commit_now;
  logic             traffic;

  assign commit_now = a_commit_keep || b_commit_keep;
  assign traffic = commit_age < AGE_W'(TRAFFIC_WINDOW);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) commit_age <= '1;
    else if (commit_now) commit_age <= '0;
    else if (commit_age != '1) commit_age <= commit_age + AGE_W'(1);
  end

  // cover points

  // The resets are sampled on clk. The core reset clears the age counter at
  // once, so its point looks at the cycle before.
  cp_reset_a_rx :
  cover property (@(posedge clk) disable iff (!rst_n)
      $fell(a_rx_rst_n) && b_rx_rst_n && traffic);

  cp_reset_b_rx :
  cover property (@(posedge clk) disable iff (!rst_n)
      $fell(b_rx_rst_n) && a_rx_rst_n && traffic);

  cp_reset_core :
  cover property (@(posedge clk)
      $fell(rst_n) && a_rx_rst_n && b_rx_rst_n && $past(traffic));

  // The depth ends count good flits of either kind, so that runs without
  // payload count too.
  cp_param_eb_4 :
  cover property (@(posedge clk) disable iff (!rst_n) EB_DEPTH == 4 && (a_good_flit || b_good_flit));

  cp_param_eb_16 :
  cover property (@(posedge clk) disable iff (!rst_n) EB_DEPTH == 16 && (a_good_flit || b_good_flit));

endmodule

bind mrt_top mrt_top_chk #(
    .EB_DEPTH(EB_DEPTH)
) u_mrt_top_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .a_rx_rst_n       (a_rx_rst_n),
    .b_rx_rst_n       (b_rx_rst_n),
    .a_commit_keep    (u_port_a.lrx_commit_keep),
    .b_commit_keep    (u_port_b.lrx_commit_keep),
    .a_good_flit      (u_port_a.u_lrx.lrx_good_flit),
    .b_good_flit      (u_port_b.u_lrx.lrx_good_flit)
);
