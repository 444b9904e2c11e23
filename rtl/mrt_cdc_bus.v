// Multi-bit crossing by toggle handshake. A src_valid pulse loads src_data
// into a source register and flips a request toggle, which reaches dst_clk
// through mrt_sync. The destination then copies the register, stable by now,
// into dst_data with a one-cycle dst_valid and sends the toggle back as the
// acknowledge. src_busy covers the whole round trip and a src_valid while
// busy is dropped.
//
// Either reset may come first. Until its own reset, the destination can
// take the request toggle cleared by a source reset as one more request, and
// so deliver the last value again or finish a transfer in flight. The source
// register holds through a source reset (src_busy stays set), so such a copy
// is always a value that was sent. A destination reset clears the
// acknowledge, so src_busy can rise without a load until the source is reset
// too.
module mrt_cdc_bus #(
    parameter WIDTH = 32
) (
    input  wire             src_clk,
    input  wire             src_rst_n,
    input  wire [WIDTH-1:0] src_data,
    input  wire             src_valid,
    output wire             src_busy,
    input  wire             dst_clk,
    input  wire             dst_rst_n,
    output reg  [WIDTH-1:0] dst_data,
    output reg              dst_valid
);

  // source side
  reg  [WIDTH-1:0] cdc_src_data_q;
  reg              cdc_src_run;
  reg              cdc_src_req_tgl;
  wire             cdc_src_ack_tgl;
  wire             cdc_src_load;

  assign cdc_src_load = src_valid & ~src_busy;
  assign src_busy     = ~cdc_src_run | (cdc_src_req_tgl ^ cdc_src_ack_tgl);

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      cdc_src_run     <= 1'b0;
      cdc_src_req_tgl <= 1'b0;
    end else begin
      cdc_src_run <= 1'b1;
      if (cdc_src_load) begin
        cdc_src_req_tgl <= ~cdc_src_req_tgl;
      end
    end
  end

  always @(posedge src_clk) begin
    if (cdc_src_load) begin
      cdc_src_data_q <= src_data;
    end
  end

  // request into the destination
  wire cdc_dst_req_tgl;
  reg  cdc_dst_ack_tgl;

  mrt_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (cdc_src_req_tgl),
      .q    (cdc_dst_req_tgl)
  );

  // destination side
  wire cdc_dst_take;

  assign cdc_dst_take = cdc_dst_req_tgl ^ cdc_dst_ack_tgl;

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      cdc_dst_ack_tgl <= 1'b0;
      dst_valid       <= 1'b0;
    end else begin
      cdc_dst_ack_tgl <= cdc_dst_req_tgl;
      dst_valid       <= cdc_dst_take;
    end
  end

  // cdc_src_data_q is quasi-static here: it last changed at least two
  // dst_clk edges before cdc_dst_take, so this path is a false path.
  always @(posedge dst_clk) begin
    if (cdc_dst_take) begin
      dst_data <= cdc_src_data_q;
    end
  end

  // acknowledge back to the source
  mrt_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d    (cdc_dst_ack_tgl),
      .q    (cdc_src_ack_tgl)
  );

endmodule
