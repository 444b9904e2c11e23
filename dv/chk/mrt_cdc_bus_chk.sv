// Protocol and invariant checks for mrt_cdc_bus.
module mrt_cdc_bus_chk #(
    parameter int WIDTH = 32
) (
    input logic             src_clk,
    input logic             src_rst_n,
    input logic             src_valid,
    input logic             src_busy,
    input logic             cdc_src_load,
    input logic [WIDTH-1:0] cdc_src_data_q,
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic [WIDTH-1:0] dst_data,
    input logic             dst_valid
);

  // A reset that is already low at time zero gives no edge, so the flops behind it
  // keep their random start values until the first clock. Checks start once
  // each side has seen its reset at a clock edge.
  bit src_reset_seen = 1'b0;
  bit dst_reset_seen = 1'b0;

  always @(posedge src_clk) if (!src_rst_n) src_reset_seen <= 1'b1;
  always @(posedge dst_clk) if (!dst_rst_n) dst_reset_seen <= 1'b1;

  // source protocol
  a_src_valid_not_busy :
  assert property (@(posedge src_clk) disable iff (!src_rst_n || !src_reset_seen) !(src_valid && src_busy))
  else $error("mrt_cdc_bus: src_valid while src_busy, value dropped");

  a_src_busy_after_load :
  assert property (@(posedge src_clk) disable iff (!src_rst_n || !src_reset_seen) $rose(
      src_busy
  ) |-> $past(
      cdc_src_load
  ));

  // source register stable while in flight
  a_src_data_held :
  assert property (@(posedge src_clk) disable iff (!src_rst_n || !src_reset_seen) (src_busy && $past(
      src_busy
  )) |-> $stable(
      cdc_src_data_q
  ));

  // destination pulse and hold
  a_dst_valid_pulse :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || !dst_reset_seen) dst_valid |=> !dst_valid);

  a_dst_data_held :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || !dst_reset_seen) !dst_valid |-> $stable(dst_data));

endmodule

bind mrt_cdc_bus mrt_cdc_bus_chk #(
    .WIDTH(WIDTH)
) u_mrt_cdc_bus_chk (
    .src_clk       (src_clk),
    .src_rst_n     (src_rst_n),
    .src_valid     (src_valid),
    .src_busy      (src_busy),
    .cdc_src_load  (cdc_src_load),
    .cdc_src_data_q(cdc_src_data_q),
    .dst_clk       (dst_clk),
    .dst_rst_n     (dst_rst_n),
    .dst_data      (dst_data),
    .dst_valid     (dst_valid)
);
