// Verdict timing and output invariants for mrt_fdec.
module mrt_fdec_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        rxeb_rd_valid,
    input logic [ 2:0] rxeb_rd_tag,
    input logic        fdec_verdict_valid,
    input logic        fdec_clean,
    input logic        fdec_fixable,
    input logic [63:0] fdec_syndromes,
    input logic        fdec_fix_valid,
    input logic [ 2:0] fdec_fix_count
);

  localparam int TAG_SKIP = 2;
  localparam logic [1:0] IDX_CLOSE = 2'd3;
  localparam logic [2:0] MAX_FIXES = 3'd4;

  logic closing;
  assign closing = rxeb_rd_valid && !rxeb_rd_tag[TAG_SKIP] && (rxeb_rd_tag[1:0] == IDX_CLOSE);

  // one verdict per closing beat, two cycles later
  a_verdict_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) closing |-> ##2 fdec_verdict_valid)
  else $error("mrt_fdec: closing beat without a verdict two cycles later");

  a_verdict_has_close :
  assert property (@(posedge clk) disable iff (!rst_n) fdec_verdict_valid |-> $past(closing, 2))
  else $error("mrt_fdec: verdict without a closing beat two cycles earlier");

  // verdict contents
  a_verdict_known :
  assert property (@(posedge clk) disable iff (!rst_n) fdec_verdict_valid |-> !$isunknown(
      {fdec_clean, fdec_fixable, fdec_syndromes}
  ));

  a_clean_is_zero :
  assert property (@(posedge clk) disable iff (!rst_n) fdec_verdict_valid |-> (fdec_clean == (fdec_syndromes == '0)))
  else $error("mrt_fdec: clean flag disagrees with the syndromes");

  a_clean_not_fixable :
  assert property (@(posedge clk) disable iff (!rst_n) fdec_verdict_valid |-> !(fdec_clean && fdec_fixable));

  a_fix_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) fdec_fix_valid |-> (fdec_fix_count <= MAX_FIXES));

endmodule

bind mrt_fdec mrt_fdec_chk u_mrt_fdec_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .rxeb_rd_valid     (rxeb_rd_valid),
    .rxeb_rd_tag       (rxeb_rd_tag),
    .fdec_verdict_valid(fdec_verdict_valid),
    .fdec_clean        (fdec_clean),
    .fdec_fixable      (fdec_fixable),
    .fdec_syndromes    (fdec_syndromes),
    .fdec_fix_valid    (fdec_fix_valid),
    .fdec_fix_count    (fdec_fix_count)
);
