// Simulation model of the ASAP7 fakeram7_64x256 macro (64 x 256, one port).
// Pins follow the platform LEF. ce_in and we_in are active high, data and
// address are sampled at the rising clk edge and a read shows on rd_out after
// that edge. rd_out keeps its value on cycles without a read, writes included.
module fakeram7_64x256 (
    output reg  [255:0] rd_out,
    input  wire [  5:0] addr_in,
    input  wire         we_in,
    input  wire [255:0] wd_in,
    input  wire         clk,
    input  wire         ce_in
);

  reg [255:0] mem[0:63];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
