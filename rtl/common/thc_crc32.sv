// =============================================================================
// thc_crc32.sv : pipelined CRC-32 over a wide message
// =============================================================================

`include "thc_assert.svh"

// early_i is reduced per chunk into registered partials, and late_i joins in
// the fold behind them, so a control field that changes late costs only a
// short XOR tree. crc_o therefore belongs to the early_i of the previous cycle
// and the late_i of this one. With fill_en_i set, the early part is taken as
// fill_i repeated (early bit i = fill_i[i % FillW]) and the registered partials
// are ignored, which lets a late pseudo-random fill replace it. The message is
// {early_i, late_i} in zlib's bit order, byte 0 first and bit 0 first.
module thc_crc32 #(
    parameter  int unsigned EarlyBits = 952,
    parameter  int unsigned LateBits  = 24,
    parameter  int unsigned Chunks    = 14,
    parameter  int unsigned FillW     = 32,
    localparam int unsigned MsgBits   = EarlyBits + LateBits,
    localparam int unsigned ChunkBits = EarlyBits / Chunks,
    localparam int unsigned CrcW      = 32
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 valid_i,
    input  logic [EarlyBits-1:0] early_i,
    input  logic [ LateBits-1:0] late_i,
    input  logic                 fill_en_i,
    input  logic [    FillW-1:0] fill_i,
    output logic                 valid_o,
    output logic [     CrcW-1:0] crc_o
);

  // ===========================================================================
  // Constant matrices
  // ===========================================================================

  localparam logic [CrcW-1:0] Poly = 32'hEDB8_8320;

  function automatic logic [CrcW-1:0] crc_step(logic [CrcW-1:0] state);
    return state[0] ? ((state >> 1) ^ Poly) : (state >> 1);
  endfunction

  // contribution of each message bit to the final register
  function automatic logic [MsgBits-1:0][CrcW-1:0] crc_columns();
    logic [MsgBits-1:0][CrcW-1:0] columns;
    logic [CrcW-1:0] state;
    state = Poly;
    for (int k = MsgBits - 1; k >= 0; k--) begin
      columns[k] = state;
      state = crc_step(state);
    end
    return columns;
  endfunction

  // all-ones preset and final inversion over a zero message
  function automatic logic [CrcW-1:0] crc_offset();
    logic [CrcW-1:0] state;
    state = '1;
    for (int k = 0; k < MsgBits; k++) begin
      state = crc_step(state);
    end
    return state ^ '1;
  endfunction

  localparam logic [MsgBits-1:0][CrcW-1:0] Columns = crc_columns();
  localparam logic [CrcW-1:0] Offset = crc_offset();

  function automatic logic [ChunkBits-1:0] chunk_mask(int unsigned chunk_index,
                                                      logic [4:0] bit_index);
    logic [ChunkBits-1:0] mask;
    for (int unsigned i = 0; i < ChunkBits; i++) begin
      mask[i] = Columns[LateBits+chunk_index*ChunkBits+i][bit_index];
    end
    return mask;
  endfunction

  function automatic logic [FillW-1:0] fill_mask(logic [4:0] bit_index);
    logic [FillW-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < EarlyBits; i++) begin
      mask[i%FillW] ^= Columns[LateBits+i][bit_index];
    end
    return mask;
  endfunction

  function automatic logic [LateBits-1:0] late_mask(logic [4:0] bit_index);
    logic [LateBits-1:0] mask;
    for (int unsigned i = 0; i < LateBits; i++) begin
      mask[i] = Columns[i][bit_index];
    end
    return mask;
  endfunction

  // ===========================================================================
  // Stage 1: chunk partials
  // ===========================================================================

  logic [Chunks-1:0][ChunkBits-1:0] chunk;
  logic [Chunks-1:0][CrcW-1:0] partial_d;
  logic [Chunks-1:0][CrcW-1:0] partial_q;
  logic valid_q;

  assign chunk = early_i;

  for (genvar c = 0; c < Chunks; c++) begin : g_chunk
    for (genvar j = 0; j < CrcW; j++) begin : g_bit
      localparam logic [ChunkBits-1:0] Mask = chunk_mask(c, 5'(j));
      assign partial_d[c][j] = ^(chunk[c] & Mask);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    partial_q <= partial_d;
  end

  // ===========================================================================
  // Stage 2: fold with the late field
  // ===========================================================================

  // one balanced reduction per bit over the partials, the late bits and the fill
  logic [Chunks-1:0] chunk_keep;
  logic [ FillW-1:0] fill_keep;

  assign chunk_keep = {Chunks{!fill_en_i}};
  assign fill_keep  = fill_en_i ? fill_i : '0;

  for (genvar j = 0; j < CrcW; j++) begin : g_fold
    localparam logic [LateBits-1:0] LateMask = late_mask(5'(j));
    localparam logic [FillW-1:0] FillMask = fill_mask(5'(j));
    logic [Chunks-1:0] column;
    for (genvar c = 0; c < Chunks; c++) begin : g_column
      assign column[c] = partial_q[c][j];
    end
    assign crc_o[j] = Offset[j] ^ (^{column & chunk_keep, late_i & LateMask, fill_keep & FillMask});
  end

  assign valid_o = valid_q;

  `THC_ASSERT_INIT(crc32_chunks_even, EarlyBits % Chunks == 0)
  `THC_ASSERT_KNOWN(crc32_out_known, valid_q ? crc_o : '0, clk_i, rst_ni)

endmodule
