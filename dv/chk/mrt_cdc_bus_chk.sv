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

  // source protocol
  a_src_valid_not_busy :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) !(src_valid && src_busy))
  else $error("mrt_cdc_bus: src_valid while src_busy, value dropped");

  a_src_busy_after_load :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) $rose(
      src_busy
  ) |-> $past(
      cdc_src_load
  ));

  // source register stable while in flight
  a_src_data_held :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) (src_busy && $past(
      src_busy
  )) |-> $stable(
      cdc_src_data_q
  ));

  // destination pulse and hold
  a_dst_valid_pulse :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_valid |=> !dst_valid);

  a_dst_data_held :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) !dst_valid |-> $stable(dst_data));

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
