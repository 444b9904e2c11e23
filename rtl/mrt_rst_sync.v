// Reset synchronizer: rst_n_out falls as soon as rst_n_in falls and rises
// on the second rising clk edge after rst_n_in is released.
module mrt_rst_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  reg rst_meta;
  reg rst_hold;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      rst_meta <= 1'b0;
      rst_hold <= 1'b0;
    end else begin
      rst_meta <= 1'b1;
      rst_hold <= rst_meta;
    end
  end

  assign rst_n_out = rst_hold;

endmodule
