// =============================================================================
// thc_snp_retry_keep.sv : retained snoop answer lines
// =============================================================================

`include "thc_assert.svh"

// Line r is {row, bank}. in_trk reserves a line with each new snoop entry,
// so a data answer from a cache always finds its line.
module thc_snp_retry_keep
  import thc_pkg::*;
  import thc_in_trk_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 flush_i,
    output logic       [NumBanks-1:0]            avail_o,
    output logic       [NumBanks-1:0][KeepW-1:0] line_o,
    input  logic       [NumBanks-1:0]            take_i,
    input  logic                                 write_i,
    input  logic       [   KeepW-1:0]            write_line_i,
    input  keep_line_t                           write_data_i,
    input  logic                                 read_i,
    input  logic       [   KeepW-1:0]            read_line_i,
    output keep_line_t                           read_data_o,
    input  logic                                 release_i,
    input  logic       [   KeepW-1:0]            release_line_i,
    output logic                                 empty_o
);

  logic [NumBanks-1:0][KeepRows-1:0] free_mask;
  logic [NumBanks-1:0][   KeepW-2:0] free_row;
  logic [NumBanks-1:0]               bank_empty;

  always_comb begin
    free_mask = '0;
    if (release_i) begin
      free_mask[release_line_i[0]][release_line_i[KeepW-1:1]] = 1'b1;
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    thc_in_trk_free #(
        .Entries(KeepRows)
    ) u_free (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush_i),
        .avail_o(avail_o[bank]),
        .index_o(free_row[bank]),
        .take_i (take_i[bank]),
        .free_i (flush_i ? '0 : free_mask[bank]),
        .empty_o(bank_empty[bank])
    );

    assign line_o[bank] = {free_row[bank], 1'(bank)};
  end

  thc_ram_1r1w #(
      .Depth(RetainLines),
      .Width($bits(keep_line_t))
  ) u_lines (
      .clk_i  (clk_i),
      .we_i   (write_i),
      .waddr_i(write_line_i),
      .wdata_i(write_data_i),
      .re_i   (read_i),
      .raddr_i(read_line_i),
      .rdata_o(read_data_o)
  );

  assign empty_o = &bank_empty;

  `THC_ASSERT(keep_no_take_in_flush, flush_i |-> take_i == '0, clk_i, rst_ni)
  `THC_ASSERT(keep_write_read_apart, write_i && read_i |-> write_line_i != read_line_i, clk_i,
              rst_ni)

endmodule
