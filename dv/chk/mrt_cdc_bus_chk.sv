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
    input logic             cdc_dst_take,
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

  // A destination reset clears the acknowledge, which reaches src_busy through
  // the two synchronizer stages, so for three src_clk edges after it src_busy
  // may also rise without a load.
  bit dst_reset_recent;

  mrt_cdc_reset_recent u_dst_reset_recent (
      .clk        (src_clk),
      .other_rst_n(dst_rst_n),
      .recent     (dst_reset_recent)
  );

  a_src_busy_after_load :
  assert property (@(posedge src_clk) disable iff (!src_rst_n || !src_reset_seen) $rose(
      src_busy
  ) |-> $past(
      cdc_src_load
  ) || $past(
      dst_reset_recent
  ));

  // source register stable while in flight
  a_src_data_held :
  assert property (@(posedge src_clk) disable iff (!src_rst_n || !src_reset_seen) (src_busy && $past(
      src_busy
  )) |-> $stable(
      cdc_src_data_q
  ));

  // A source reset clears the request toggle, and the destination may take
  // that as one more request of the value it has just copied. When the reset
  // comes within a dst_clk cycle of a load, the two copies are back to back,
  // so for three dst_clk edges after it dst_valid may stay up a second cycle.
  bit src_reset_recent;

  mrt_cdc_reset_recent u_src_reset_recent (
      .clk        (dst_clk),
      .other_rst_n(src_rst_n),
      .recent     (src_reset_recent)
  );

  // destination pulse and hold
  a_dst_valid_pulse :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || !dst_reset_seen) dst_valid |=> !dst_valid ||
                   src_reset_recent);

  a_dst_data_held :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || !dst_reset_seen) !dst_valid |-> $stable(
      dst_data
  ));

  // Every copy the destination goes on to use must come from a source register
  // that stood still for a full dst_clk cycle before the copying edge. A copy
  // counts as used when dst_valid is still up at the next edge and no reset of
  // the destination comes with that edge, which is checked half a cycle on.
  realtime src_data_changed = -1.0e9;
  realtime src_data_before = -1.0e9;
  realtime dst_last_rise = -1.0e9;
  bit      copy_stable = 1'b1;
  bit      copy_used = 1'b0;

  always @(cdc_src_data_q) begin
    if ($realtime != src_data_changed) src_data_before = src_data_changed;
    src_data_changed = $realtime;
  end

  always @(posedge dst_clk) begin
    copy_used = dst_valid && dst_rst_n && dst_reset_seen;
    if (dst_rst_n && cdc_dst_take) begin
      copy_stable = ((src_data_changed == $realtime) ? src_data_before : src_data_changed) <
          dst_last_rise;
    end
    dst_last_rise = $realtime;
  end

  always @(negedge dst_clk) begin
    if (copy_used && dst_rst_n) begin
      a_dst_copy_stable :
      assert (copy_stable)
      else $error("mrt_cdc_bus: dst_data copied within a cycle of a change of the source register");
      copy_used = 1'b0;
    end
  end

endmodule

// Set at a clk edge while the other side's reset is low or fell within the
// last three edges of clk, for checks that allow the reset's effect through a
// synchronizer.
module mrt_cdc_reset_recent (
    input  logic clk,
    input  logic other_rst_n,
    output bit   recent
);

  realtime reset_fell = -1.0e9;
  realtime rises[3] = '{-1.0e9, -1.0e9, -1.0e9};

  initial recent = 1'b0;

  always @(negedge other_rst_n) reset_fell = $realtime;

  always @(posedge clk) begin
    recent <= !other_rst_n || reset_fell >= rises[2];
    rises = '{$realtime, rises[0], rises[1]};
  end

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
    .cdc_dst_take  (cdc_dst_take),
    .dst_data      (dst_data),
    .dst_valid     (dst_valid)
);
