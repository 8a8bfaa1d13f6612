// Single-port RAM wrapper

module bzt_ram_sp #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 32,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             req_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

`include "bzt_assert.svh"

`ifdef BZT_RAM_MACROS
  // Map arrays over 4,096 bits to the kit's macros
  localparam int unsigned MacroBits = 4096;
  localparam bit UseMacros = (Depth * Width) > MacroBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : g_macro
`ifdef BZT_RAM_MACROS
    // Tile with 2048 x 39 macros where a word fits one, otherwise with
    // 256 x 256 macros, or 64 x 256 where the array is shallow
    localparam int unsigned NarrowWidth = 39;
    localparam bit Narrow = Width <= NarrowWidth;
    localparam int unsigned TileDepth = Narrow ? 2048 : (Depth <= 64) ? 64 : 256;
    localparam int unsigned TileWidth = Narrow ? NarrowWidth : 256;
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowSelW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Rows-1:0][Cols*TileWidth-1:0] tile_rdata;
    logic [Cols*TileWidth-1:0]           tile_wdata;
    logic [RowSelW-1:0]                  row_sel;
    logic [RowSelW-1:0]                  row_sel_q;

    logic [TileAddrW-1:0] tile_addr;

    assign tile_wdata = {{(Cols * TileWidth - Width) {1'b0}}, wdata_i};
    assign tile_addr  = TileAddrW'(addr_i);

    if (Rows > 1) begin : g_row_sel
      assign row_sel = RowSelW'(addr_i >> TileAddrW);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    // Hold the tile row of the last read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        row_sel_q <= '0;
      end else if (req_i && !we_i) begin
        row_sel_q <= row_sel;
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : g_rows
      for (genvar col = 0; col < Cols; col++) begin : g_cols
        if (Narrow) begin : g_narrow
          fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (req_i && (row_sel == RowSelW'(row))),
            .we_in  (we_i),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata[col*TileWidth+:TileWidth]),
            .rd_out (tile_rdata[row][col*TileWidth+:TileWidth])
          );
        end else if (TileDepth == 64) begin : g_shallow
          fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (req_i && (row_sel == RowSelW'(row))),
            .we_in  (we_i),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata[col*TileWidth+:TileWidth]),
            .rd_out (tile_rdata[row][col*TileWidth+:TileWidth])
          );
        end else begin : g_deep
          fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (req_i && (row_sel == RowSelW'(row))),
            .we_in  (we_i),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata[col*TileWidth+:TileWidth]),
            .rd_out (tile_rdata[row][col*TileWidth+:TileWidth])
          );
        end
      end
    end

    if (Rows > 1) begin : g_row_mux
      assign rdata_o = tile_rdata[row_sel_q][Width-1:0];
    end else begin : g_row_one
      assign rdata_o = tile_rdata[0][Width-1:0];
    end
`endif
  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    // Write or read one word
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

`ifndef SYNTHESIS
    // Show read data only in the cycle after a read, as the macros do, so
    // that no unit comes to rely on it being held
    logic read_q;

    always_ff @(posedge clk_i) read_q <= req_i && !we_i;

    assign rdata_o = read_q ? rdata_q : 'x;
`else
    assign rdata_o = rdata_q;
`endif
  end

  `BZT_ASSERT(AddrInRange, req_i |-> (32'(addr_i) < Depth))
  `BZT_ASSERT_KNOWN(ReqKnown, req_i)

endmodule
