// =============================================================================
// thc_ram_1p_asap7.sv : single-port RAM on ASAP7 fakeram tiles
// =============================================================================

`include "thc_assert.svh"

// Arrays over 4,096 bits go onto fakeram7_64x256 or fakeram7_256x256 tiles,
// smaller ones stay in flops. The tiles have no defined output after a write
// or an idle cycle, so the last read word is held here.
module thc_ram_1p_asap7 #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // ===========================================================================
  // Tiling
  // ===========================================================================

  localparam int unsigned MacroMinBits = 4096;
  localparam bit          UseMacro     = (Depth * Width) > MacroMinBits;
  localparam int unsigned TileDepth    = (Depth <= 64) ? 64 : 256;
  localparam int unsigned TileWidth    = 256;
  localparam int unsigned TileAddrW    = $clog2(TileDepth);
  localparam int unsigned Banks        = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned Columns      = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned BankW        = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned PadWidth     = Columns * TileWidth;

  if (UseMacro) begin : g_macro

    logic [TileAddrW-1:0]               tile_addr;
    logic [    BankW-1:0]               bank;
    logic [ PadWidth-1:0]               tile_wdata;
    logic [    Banks-1:0][PadWidth-1:0] tile_rdata;
    logic                               read_q;
    logic [    Width-1:0]               hold_q;
    logic [    Width-1:0]               read_word;

    // address split
    if (Depth >= TileDepth) begin : g_full_tile
      assign tile_addr = addr_i[TileAddrW-1:0];
    end else begin : g_part_tile
      assign tile_addr = TileAddrW'(addr_i);
    end

    if (Banks > 1) begin : g_banks
      logic [BankW-1:0] read_bank_q;

      assign bank = addr_i[AddrW-1:TileAddrW];

      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          read_bank_q <= bank;
        end
      end

      assign read_word = tile_rdata[read_bank_q][Width-1:0];
    end else begin : g_one_bank
      assign bank      = '0;
      assign read_word = tile_rdata[0][Width-1:0];
    end

    assign tile_wdata = PadWidth'(wdata_i);

    // tile array
    for (genvar b = 0; b < Banks; b++) begin : g_bank
      for (genvar c = 0; c < Columns; c++) begin : g_column
        logic tile_ce;

        assign tile_ce = req_i && (bank == BankW'(b));

        if (TileDepth == 64) begin : g_64x256
          fakeram7_64x256 u_tile (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata[c*TileWidth+:TileWidth]),
              .rd_out (tile_rdata[b][c*TileWidth+:TileWidth])
          );
        end else begin : g_256x256
          fakeram7_256x256 u_tile (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata[c*TileWidth+:TileWidth]),
              .rd_out (tile_rdata[b][c*TileWidth+:TileWidth])
          );
        end
      end
    end

    // read data and hold
    always_ff @(posedge clk_i) begin
      read_q <= req_i && !we_i;
      if (read_q) begin
        hold_q <= read_word;
      end
    end

    assign rdata_o = read_q ? read_word : hold_q;

  end else begin : g_flops

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end

  `THC_ASSERT_INIT(ram_1p_asap7_depth_pow2, (Depth & (Depth - 1)) == 0)

endmodule
