// Result timing and byte list invariants for mrt_fdec_fix.
module mrt_fdec_fix_chk #(
    parameter int LATENCY = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic        fdec_fix_start,
    input logic        fdec_fix_valid,
    input logic [31:0] fdec_fix_bytes,
    input logic [31:0] fdec_fix_values,
    input logic [ 2:0] fdec_fix_count
);

  localparam int SLOTS = 4;

  // one result per start, LATENCY cycles later
  a_result_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) fdec_fix_start |-> ##LATENCY fdec_fix_valid)
  else $error("mrt_fdec_fix: start without a result");

  a_result_has_start :
  assert property (@(posedge clk) disable iff (!rst_n) fdec_fix_valid |-> $past(
      fdec_fix_start, LATENCY
  ))
  else $error("mrt_fdec_fix: result without a start");

  // byte list
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) fdec_fix_count <= 3'(SLOTS));

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !fdec_fix_valid |-> (fdec_fix_count == '0));

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    a_unused_zero :
    assert property (@(posedge clk) disable iff (!rst_n) (fdec_fix_count <= 3'(slot)) |-> (
        {fdec_fix_bytes[8*slot+:8], fdec_fix_values[8*slot+:8]} == '0));

    a_value_nonzero :
    assert property (@(posedge clk) disable iff (!rst_n) (fdec_fix_count > 3'(slot)) |-> (
        fdec_fix_values[8*slot+:8] != '0));

    for (genvar other = 0; other < slot; other++) begin : g_other
      a_bytes_distinct :
      assert property (@(posedge clk) disable iff (!rst_n) (fdec_fix_count > 3'(slot)) |-> (
          fdec_fix_bytes[8*slot+:8] != fdec_fix_bytes[8*other+:8]));
    end
  end

endmodule

bind mrt_fdec_fix mrt_fdec_fix_chk #(
    .LATENCY(FIX_LATENCY)
) u_mrt_fdec_fix_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .fdec_fix_start (fdec_fix_start),
    .fdec_fix_valid (fdec_fix_valid),
    .fdec_fix_bytes (fdec_fix_bytes),
    .fdec_fix_values(fdec_fix_values),
    .fdec_fix_count (fdec_fix_count)
);
