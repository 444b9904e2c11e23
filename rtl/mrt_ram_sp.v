// Single-port RAM with one cycle of read latency. rdata shows the word read
// by an en & !we cycle from the next cycle on and holds until the next read.
// With MRT_ASAP7_MACROS defined the array is a grid of fakeram7_64x256
// macros (64 words x 256 bits), padded up to whole macros in both directions.
module mrt_ram_sp #(
    parameter WIDTH      = 32,
    parameter DEPTH      = 64,
    parameter ADDR_WIDTH = $clog2(DEPTH)
) (
    input  wire                  clk,
    input  wire                  en,
    input  wire                  we,
    input  wire [ADDR_WIDTH-1:0] addr,
    input  wire [     WIDTH-1:0] wdata,
    output wire [     WIDTH-1:0] rdata
);

`ifndef MRT_ASAP7_MACROS

  reg [WIDTH-1:0] ram_array[0:DEPTH-1];
  reg [WIDTH-1:0] ram_rdata_q;

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        ram_array[addr] <= wdata;
      end else begin
        ram_rdata_q <= ram_array[addr];
      end
    end
  end

  assign rdata = ram_rdata_q;

`else

  localparam MACRO_WORDS = 64;
  localparam MACRO_BITS = 256;
  localparam MACRO_ADDR_WIDTH = 6;
  localparam GRID_COLS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam GRID_ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam GRID_WIDTH = GRID_COLS * MACRO_BITS;
  localparam GRID_ADDR_WIDTH = (ADDR_WIDTH > MACRO_ADDR_WIDTH) ? ADDR_WIDTH : MACRO_ADDR_WIDTH;
  localparam ROW_WIDTH = (GRID_ADDR_WIDTH > MACRO_ADDR_WIDTH) ? GRID_ADDR_WIDTH - MACRO_ADDR_WIDTH : 1;

  wire [GRID_ADDR_WIDTH-1:0] ram_grid_addr;
  wire [      ROW_WIDTH-1:0] ram_row;
  wire [     GRID_WIDTH-1:0] ram_grid_wdata;
  wire [     GRID_WIDTH-1:0] ram_row_rdata  [0:GRID_ROWS-1];
  reg  [      ROW_WIDTH-1:0] ram_rd_row_q;
  /* verilator lint_off UNUSEDSIGNAL */  // pad columns beyond WIDTH are never read
  wire [     GRID_WIDTH-1:0] ram_grid_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // pad address and data to the grid
  generate
    if (ADDR_WIDTH < MACRO_ADDR_WIDTH) begin : g_addr_pad
      assign ram_grid_addr = {{(MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, addr};
    end else begin : g_addr_full
      assign ram_grid_addr = addr;
    end

    if (GRID_ADDR_WIDTH > MACRO_ADDR_WIDTH) begin : g_row_sel
      assign ram_row = ram_grid_addr[GRID_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
    end else begin : g_row_one
      assign ram_row = 1'b0;
    end

    if (WIDTH < GRID_WIDTH) begin : g_data_pad
      assign ram_grid_wdata = {{(GRID_WIDTH - WIDTH) {1'b0}}, wdata};
    end else begin : g_data_full
      assign ram_grid_wdata = wdata;
    end
  endgenerate

  // macro grid
  genvar row;
  genvar column;
  generate
    for (row = 0; row < GRID_ROWS; row = row + 1) begin : g_row
      wire ram_row_ce;

      assign ram_row_ce = en & (ram_row == row);

      for (column = 0; column < GRID_COLS; column = column + 1) begin : g_col
        fakeram7_64x256 u_macro (
            .rd_out (ram_row_rdata[row][column*MACRO_BITS+:MACRO_BITS]),
            .addr_in(ram_grid_addr[MACRO_ADDR_WIDTH-1:0]),
            .we_in  (we),
            .wd_in  (ram_grid_wdata[column*MACRO_BITS+:MACRO_BITS]),
            .clk    (clk),
            .ce_in  (ram_row_ce)
        );
      end
    end
  endgenerate

  // output row select, kept with the last read
  always @(posedge clk) begin
    if (en & ~we) begin
      ram_rd_row_q <= ram_row;
    end
  end

  assign ram_grid_rdata = ram_row_rdata[ram_rd_row_q];

  assign rdata = ram_grid_rdata[WIDTH-1:0];

`endif

endmodule
