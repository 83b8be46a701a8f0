// =============================================================================
// thc_ram_1r1w_asap7.sv : 1R1W RAM on ASAP7 fakeregfile tiles
// =============================================================================

`include "thc_assert.svh"

// Arrays over 4,096 bits go onto fakeregfile tiles (32x46, 64x64 or banks of
// 128x64), smaller ones stay in flops. The last read word is held here because
// the tile output is undefined in a cycle without a read.
module thc_ram_1r1w_asap7 #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  // ===========================================================================
  // Tiling
  // ===========================================================================

  localparam int unsigned MacroMinBits = 4096;
  localparam bit          UseMacro     = (Depth * Width) > MacroMinBits;
  localparam int unsigned TileDepth    = (Depth <= 32) ? 32 : (Depth <= 64) ? 64 : 128;
  localparam int unsigned TileWidth    = (TileDepth == 32) ? 46 : 64;
  localparam int unsigned TileAddrW    = $clog2(TileDepth);
  localparam int unsigned Banks        = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned Columns      = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned BankW        = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned PadWidth     = Columns * TileWidth;

  if (UseMacro) begin : g_macro

    logic [TileAddrW-1:0]               tile_waddr;
    logic [TileAddrW-1:0]               tile_raddr;
    logic [    BankW-1:0]               write_bank;
    logic [    BankW-1:0]               read_bank;
    logic [ PadWidth-1:0]               tile_wdata;
    logic [ PadWidth-1:0]               tile_wmask;
    logic [    Banks-1:0][PadWidth-1:0] tile_rdata;
    logic                               read_q;
    logic [    Width-1:0]               hold_q;
    logic [    Width-1:0]               read_word;

    // address split
    if (Depth >= TileDepth) begin : g_full_tile
      assign tile_waddr = waddr_i[TileAddrW-1:0];
      assign tile_raddr = raddr_i[TileAddrW-1:0];
    end else begin : g_part_tile
      assign tile_waddr = TileAddrW'(waddr_i);
      assign tile_raddr = TileAddrW'(raddr_i);
    end

    if (Banks > 1) begin : g_banks
      logic [BankW-1:0] read_bank_q;

      assign write_bank = waddr_i[AddrW-1:TileAddrW];
      assign read_bank  = raddr_i[AddrW-1:TileAddrW];

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_bank_q <= read_bank;
        end
      end

      assign read_word = tile_rdata[read_bank_q][Width-1:0];
    end else begin : g_one_bank
      assign write_bank = '0;
      assign read_bank  = '0;
      assign read_word  = tile_rdata[0][Width-1:0];
    end

    assign tile_wdata = PadWidth'(wdata_i);
    assign tile_wmask = PadWidth'({Width{1'b1}});

    // tile array
    for (genvar b = 0; b < Banks; b++) begin : g_bank
      for (genvar c = 0; c < Columns; c++) begin : g_column
        logic tile_wen;
        logic tile_ren;

        assign tile_wen = we_i && (write_bank == BankW'(b));
        assign tile_ren = re_i && (read_bank == BankW'(b));

        if (TileDepth == 32) begin : g_32x46
          fakeregfile_32x46 u_tile (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (tile_ren),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata[b][c*TileWidth+:TileWidth]),
              .wen_in   (tile_wen),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata[c*TileWidth+:TileWidth]),
              .wmask_in (tile_wmask[c*TileWidth+:TileWidth])
          );
        end else if (TileDepth == 64) begin : g_64x64
          fakeregfile_64x64 u_tile (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (tile_ren),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata[b][c*TileWidth+:TileWidth]),
              .wen_in   (tile_wen),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata[c*TileWidth+:TileWidth]),
              .wmask_in (tile_wmask[c*TileWidth+:TileWidth])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_tile (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (tile_ren),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata[b][c*TileWidth+:TileWidth]),
              .wen_in   (tile_wen),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata[c*TileWidth+:TileWidth]),
              .wmask_in (tile_wmask[c*TileWidth+:TileWidth])
          );
        end
      end
    end

    // read data and hold
    always_ff @(posedge clk_i) begin
      read_q <= re_i;
      if (read_q) begin
        hold_q <= read_word;
      end
    end

    assign rdata_o = read_q ? read_word : hold_q;

  end else begin : g_flops

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end

  `THC_ASSERT_INIT(ram_1r1w_asap7_depth_pow2, (Depth & (Depth - 1)) == 0)

endmodule
