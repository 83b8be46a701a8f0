// =============================================================================
// tb_lane_model_pkg.sv : reference model of the flit product code
// =============================================================================

package tb_lane_model_pkg;

  localparam int Rows = 64;
  localparam int Cols = 17;
  localparam int DataCols = 16;
  localparam int DataRows = 63;
  localparam int PayBits = 1008;
  localparam int Lanes = 18;
  localparam int Spare = 17;

  typedef bit [PayBits-1:0] pay_t;
  typedef bit matrix_t[Cols][Rows];

  typedef enum int {
    DEC_CLEAN,
    DEC_CORRECTED,
    DEC_BAD
  } dec_kind_e;

  typedef struct {
    dec_kind_e     kind;
    pay_t          payload;
    bit [Cols-1:0] col_syn;
  } dec_result_t;

  // payload bit k goes to row k / 16, column k % 16
  function automatic void encode(input pay_t payload, output matrix_t m);
    for (int c = 0; c < Cols; c++) begin
      for (int r = 0; r < Rows; r++) begin
        m[c][r] = 0;
      end
    end
    foreach (payload[k]) begin
      m[k%DataCols][k/DataCols] = payload[k];
    end
    for (int r = 0; r < DataRows; r++) begin
      bit p = 0;
      for (int c = 0; c < DataCols; c++) p ^= m[c][r];
      m[DataCols][r] = p;
    end
    for (int c = 0; c < DataCols; c++) begin
      bit p = 0;
      for (int r = 0; r < DataRows; r++) p ^= m[c][r];
      m[c][DataRows] = p;
    end
    begin
      bit u = 0;
      foreach (payload[k]) u ^= payload[k];
      m[DataCols][DataRows] = u;
    end
  endfunction

  function automatic dec_result_t decode(input matrix_t m);
    dec_result_t res;
    int rows_failing[$];
    int cols_failing[$];
    matrix_t fixed;
    fixed = m;
    for (int r = 0; r < Rows; r++) begin
      bit p = 0;
      for (int c = 0; c < Cols; c++) p ^= m[c][r];
      if (p) rows_failing.push_back(r);
    end
    for (int c = 0; c < Cols; c++) begin
      bit p = 0;
      for (int r = 0; r < Rows; r++) p ^= m[c][r];
      res.col_syn[c] = p;
      if (p) cols_failing.push_back(c);
    end
    if (rows_failing.size() == 0 && cols_failing.size() == 0) begin
      res.kind = DEC_CLEAN;
    end else if (rows_failing.size() == 1 && cols_failing.size() == 1) begin
      res.kind = DEC_CORRECTED;
      fixed[cols_failing[0]][rows_failing[0]] ^= 1'b1;
    end else begin
      res.kind = DEC_BAD;
    end
    for (int k = 0; k < PayBits; k++) begin
      res.payload[k] = fixed[k%DataCols][k/DataCols];
    end
    return res;
  endfunction

  // Check pattern as the lane unit datasheet defines it: the base word
  // rotated left by the lane number.
  localparam bit [63:0] PatternBase = 64'h3C5A_96F0_E1A5_0F69;

  function automatic bit [63:0] pattern_of(int lane);
    bit [63:0] p;
    p = PatternBase;
    for (int i = 0; i < lane; i++) p = {p[62:0], p[63]};
    return p;
  endfunction

endpackage
