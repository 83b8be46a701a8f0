// =============================================================================
// thc_snp_retry_answer.sv : peer answers, hold register and ID match
// =============================================================================

`include "thc_assert.svh"

// Lane 0 takes SNP_DATA and lane 1 SNP_RSP, each from one stream a cycle.
// Lane 1 waits when both name the same bank of IDs. The answers are held
// in a register and checked in the next cycle, which is the cycle that
// counts as their arrival against the timer. The home record of a taken
// answer is read in its take cycle, so an accepted answer goes to the home
// in its check cycle.
module thc_snp_retry_answer
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_in_trk_pkg::*;
  import thc_snp_retry_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         room_i,
    input  logic                                         cleanup_i,
    // link, from unpack
    input  logic       [NumStreams-1:0][    RxLanes-1:0] unpack_rsp_valid_i,
    input  txn_msg_t   [NumStreams-1:0][    RxLanes-1:0] unpack_rsp_i,
    output logic       [NumStreams-1:0][    RxLanes-1:0] unpack_rsp_ready_o,
    input  logic       [NumStreams-1:0]                  unpack_rdat_valid_i,
    input  txn_dat_t   [NumStreams-1:0]                  unpack_rdat_i,
    output logic       [NumStreams-1:0]                  unpack_rdat_ready_o,
    // taken this cycle, for the home record read
    output logic       [           1:0]                  take_o,
    output logic       [           1:0][   SnpBankW-1:0] take_bank_o,
    output logic       [           1:0][SnpBankRowW-1:0] take_row_o,
    // new IDs whose home records are written this cycle
    input  logic       [  SnpBanks-1:0]                  commit_i,
    input  logic       [  SnpBanks-1:0][SnpBankRowW-1:0] commit_row_i,
    // ID state
    input  logic       [  SnpBanks-1:0][SnpBankRows-1:0] active_i,
    input  logic       [  SnpBanks-1:0][SnpBankRows-1:0] gen_i,
    input  epoch_t     [  SnpBanks-1:0][SnpBankRows-1:0] epoch_i,
    // check cycle
    output logic       [           1:0]                  held_o,
    output txn_msg_t   [           1:0]                  held_msg_o,
    output logic       [           1:0]                  held_stream_o,
    output logic       [           1:0]                  accept_o,
    output logic       [           1:0]                  stale_o,
    output logic       [           1:0][   SnpBankW-1:0] bank_o,
    output logic       [           1:0][SnpBankRowW-1:0] row_o,
    output line_data_t                                   held_line_o,
    // SNP_ACK of the data answer accepted one cycle earlier
    output logic                                         ack_o,
    output txn_msg_t                                     ack_msg_o,
    output logic                                         ack_stream_o
);

  logic             dat_pick_q;
  logic             dat_pick;
  logic             rsp_pick_q;
  logic             rsp_pick;
  logic       [1:0] ans_valid;
  txn_msg_t   [1:0] ans_msg;
  logic       [1:0] ans_stream;
  logic       [1:0] ans_take;
  logic       [1:0] ans_accept;
  logic       [1:0] ans_stale;
  logic       [1:0] early;
  logic       [1:0] early_q;
  logic       [1:0] held_q;
  txn_msg_t   [1:0] held_msg_q;
  logic       [1:0] held_stream_q;
  line_data_t       held_line_q;
  logic             ack_q;
  txn_msg_t         ack_msg_q;
  logic             ack_stream_q;

  // ===========================================================================
  // Take
  // ===========================================================================

  assign dat_pick = unpack_rdat_valid_i[dat_pick_q] ? dat_pick_q : !dat_pick_q;
  assign rsp_pick = unpack_rsp_valid_i[rsp_pick_q][0] ? rsp_pick_q : !rsp_pick_q;

  always_comb begin
    logic same_bank;
    ans_valid[0] = unpack_rdat_valid_i[dat_pick];
    ans_msg[0] = unpack_rdat_i[dat_pick].msg;
    ans_stream[0] = dat_pick;
    ans_valid[1] = unpack_rsp_valid_i[rsp_pick][0];
    ans_msg[1] = unpack_rsp_i[rsp_pick][0];
    ans_stream[1] = rsp_pick;
    same_bank = ans_msg[0].body.id_a[SnpIdW-1] == ans_msg[1].body.id_a[SnpIdW-1] &&
                ans_msg[0].body.id_a[0] == ans_msg[1].body.id_a[0];
    ans_take[0] = ans_valid[0] && room_i;
    ans_take[1] = ans_valid[1] && room_i && !(ans_valid[0] && same_bank);
  end

  always_comb begin
    unpack_rdat_ready_o             = '0;
    unpack_rdat_ready_o[dat_pick]   = ans_take[0];
    unpack_rsp_ready_o              = '0;
    unpack_rsp_ready_o[rsp_pick][0] = ans_take[1];
  end

  // An answer taken in the commit cycle of its ID reads the record of the
  // ID's last generation, and cannot answer the new snoop, which leaves in
  // that cycle. It is marked, and dropped as stale in its check cycle.
  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      take_o[lane] = ans_take[lane];
      take_bank_o[lane] = snp_bank(ans_msg[lane].body.id_a[SnpIdW-1:0]);
      take_row_o[lane] = snp_row(ans_msg[lane].body.id_a[SnpIdW-1:0]);
      early[lane]       = commit_i[take_bank_o[lane]] &&
                          commit_row_i[take_bank_o[lane]] == take_row_o[lane];
    end
  end

  // ===========================================================================
  // Check
  // ===========================================================================

  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      logic [SnpIdW-1:0] sid;
      logic              fits;
      logic              match;
      sid = held_msg_q[lane].body.id_a[SnpIdW-1:0];
      bank_o[lane] = snp_bank(sid);
      row_o[lane] = snp_row(sid);
      fits = answer_fits(held_msg_q[lane], lane, gen_i[bank_o[lane]][row_o[lane]],
                         epoch_i[bank_o[lane]][row_o[lane]]);
      match = held_msg_q[lane].body.id_a[IdW-1:SnpIdW] == '0 &&
              active_i[bank_o[lane]][row_o[lane]] && fits && !early_q[lane];
      // an answer held when the walk starts is dropped, the walk closes its ID
      ans_accept[lane] = held_q[lane] && match && !cleanup_i;
      ans_stale[lane] = held_q[lane] && !match && !cleanup_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_pick_q <= 1'b0;
      rsp_pick_q <= 1'b0;
      held_q     <= '0;
      ack_q      <= 1'b0;
    end else begin
      if (ans_valid[0]) begin
        dat_pick_q <= !dat_pick;
      end
      if (ans_valid[1]) begin
        rsp_pick_q <= !rsp_pick;
      end
      held_q <= ans_take;
      ack_q  <= ans_accept[0];
    end
  end

  always_ff @(posedge clk_i) begin
    held_msg_q          <= ans_msg;
    early_q             <= early;
    held_stream_q       <= ans_stream;
    held_line_q         <= unpack_rdat_i[dat_pick].data;
    ack_msg_q           <= '0;
    ack_msg_q.mtype     <= MSG_SNP_ACK;
    ack_msg_q.body.id_a <= held_msg_q[0].body.id_a;
    ack_msg_q.body.gen  <= held_msg_q[0].body.gen;
    ack_msg_q.body.addr <= held_msg_q[0].body.addr;
    ack_stream_q        <= held_stream_q[0];
  end

  assign held_o        = held_q;
  assign held_msg_o    = held_msg_q;
  assign held_stream_o = held_stream_q;
  assign accept_o      = ans_accept;
  assign stale_o       = ans_stale;
  assign held_line_o   = held_line_q;
  assign ack_o         = ack_q;
  assign ack_msg_o     = ack_msg_q;
  assign ack_stream_o  = ack_stream_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `THC_ASSERT(snp_answer_banks, &ans_accept |-> bank_o[0] != bank_o[1], clk_i, rst_ni)
  `THC_ASSERT(snp_answer_take_banks, &ans_take |-> take_bank_o[0] != take_bank_o[1], clk_i, rst_ni)
  `THC_ASSERT_KNOWN(snp_answer_valid_known, {unpack_rsp_valid_i, unpack_rdat_valid_i}, clk_i,
                    rst_ni)

endmodule
