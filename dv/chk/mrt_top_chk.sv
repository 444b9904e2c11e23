// Top-level checks of mrt_top: the transmit start phase against the sfb RAM
// phase, resets in mid-traffic and the elastic buffer depths.
module mrt_top_chk #(
    parameter int EB_DEPTH = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic        core_rst_n,
    input logic        a_rx_rst_n,
    input logic        b_rx_rst_n,
    input logic        a_commit_keep,
    input logic        b_commit_keep,
    input logic        a_good_flit,
    input logic        b_good_flit,
    input logic        a_ftx_phase,
    input logic        b_ftx_phase,
    input logic        a_ftx_width8,
    input logic        b_ftx_width8,
    input logic        a_ftx_ready,
    input logic        b_ftx_ready,
    input logic        ab_sfb_phase,
    input logic        ba_sfb_phase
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

  // transmit start phase
  // Port A reads sfb_ba and port B reads sfb_ab. mrt_ftx uses its copy of
  // the RAM phase only to leave idle, but both copies and the sfb flops toggle
  // in every cycle of clk from the same core reset and nothing else loads
  // them, so no retrain, degrade or receive reset can set them apart.
  a_ftx_phase_a :
  assert property (@(posedge clk) disable iff (!core_rst_n) a_ftx_phase == ba_sfb_phase)
  else $error("mrt_top: RAM phase of ftx A differs from sfb_ba");

  a_ftx_phase_b :
  assert property (@(posedge clk) disable iff (!core_rst_n) b_ftx_phase == ab_sfb_phase)
  else $error("mrt_top: RAM phase of ftx B differs from sfb_ab");

  // What the phase is for: at 8 lanes a beat is taken only in the even cycle
  // right after a read returns its first beat. Every retrain passes through
  // DETECT with the transmitter idle, so this holds after a degrade as well.
  a_ftx_take_even_a :
  assert property (@(posedge clk) disable iff (!core_rst_n) a_ftx_width8 && a_ftx_ready |-> !ba_sfb_phase)
  else $error("mrt_top: ftx A takes an 8-lane beat in an odd cycle of the sfb RAM phase");

  a_ftx_take_even_b :
  assert property (@(posedge clk) disable iff (!core_rst_n) b_ftx_width8 && b_ftx_ready |-> !ab_sfb_phase)
  else $error("mrt_top: ftx B takes an 8-lane beat in an odd cycle of the sfb RAM phase");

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
    .core_rst_n       (core_rst_n),
    .a_rx_rst_n       (a_rx_rst_n),
    .b_rx_rst_n       (b_rx_rst_n),
    .a_commit_keep    (u_port_a.lrx_commit_keep),
    .b_commit_keep    (u_port_b.lrx_commit_keep),
    .a_good_flit      (u_port_a.u_lrx.lrx_good_flit),
    .b_good_flit      (u_port_b.u_lrx.lrx_good_flit),
    .a_ftx_phase      (u_port_a.u_ftx.ftx_ram_phase_q),
    .b_ftx_phase      (u_port_b.u_ftx.ftx_ram_phase_q),
    .a_ftx_width8     (u_port_a.u_ftx.ftx_width8_q),
    .b_ftx_width8     (u_port_b.u_ftx.ftx_width8_q),
    .a_ftx_ready      (u_port_a.u_ftx.ftx_beat_ready),
    .b_ftx_ready      (u_port_b.u_ftx.ftx_beat_ready),
    .ab_sfb_phase     (u_sfb_ab.sfb_phase_odd),
    .ba_sfb_phase     (u_sfb_ba.sfb_phase_odd)
);
