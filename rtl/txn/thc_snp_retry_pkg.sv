// =============================================================================
// thc_snp_retry_pkg.sv : snp_retry ID banks and helpers
// =============================================================================

package thc_snp_retry_pkg;

  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_in_trk_pkg::*;

  // ===========================================================================
  // ID banks
  // ===========================================================================

  // Each stream owns an even and an odd bank of IDs. Bank b is {stream, half}
  // and snoop ID s is {stream, row, half}.
  localparam int unsigned SnpBanks = NumStreams * NumBanks;
  localparam int unsigned SnpBankW = $clog2(SnpBanks);
  localparam int unsigned SnpBankRows = SnpStreamIds / NumBanks;
  localparam int unsigned SnpBankRowW = $clog2(SnpBankRows);

  // ===========================================================================
  // Output queues
  // ===========================================================================

  localparam int unsigned SnpOutDepth = 8;
  localparam int unsigned SnpOutCntW = $clog2(SnpOutDepth + 1);
  // An unsent SNP_ACK holds a retained line of its stream at the peer, so a
  // queue of that many never fills and answers never wait for link credits.
  localparam int unsigned AckOutDepth = RetainLines / NumStreams;
  localparam int unsigned AckOutCntW = $clog2(AckOutDepth + 1);

  // new snoop and retry of one stream
  localparam int unsigned SnpPush = 2;

  // refusals of both streams, walk closures of every bank, one answer
  localparam int unsigned DieRspPush = NumStreams + SnpBanks + 1;

  // home tag and line of an open snoop
  typedef struct packed {
    line_addr_t addr;
    fab_tag_t   tag;
  } home_rec_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [SnpIdW-1:0] snp_id(logic [SnpBankW-1:0] bank,
                                               logic [SnpBankRowW-1:0] row);
    return {bank[1], row, bank[0]};
  endfunction

  function automatic logic [SnpBankW-1:0] snp_bank(logic [SnpIdW-1:0] sid);
    return {sid[SnpIdW-1], sid[0]};
  endfunction

  // the top and bottom bits of the ID name the bank, not the row
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SnpBankRowW-1:0] snp_row(logic [SnpIdW-1:0] sid);
    return sid[SnpIdW-2:1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lane 0 holds data answers and lane 1 the others. An answer fits an ID
  // whose generation and epoch it carries.
  function automatic logic answer_fits(txn_msg_t msg, int unsigned lane, logic gen, epoch_t epoch);
    return msg.body.gen == gen && msg.body.epoch == epoch &&
        msg.mtype == ((lane == 0) ? MSG_SNP_DATA : MSG_SNP_RSP);
  endfunction

endpackage
