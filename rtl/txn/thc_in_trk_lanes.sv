// =============================================================================
// thc_in_trk_lanes.sv : die answer queues and lanes of an in_trk half
// =============================================================================

`include "thc_assert.svh"

// Lanes 0 and 1 take the two oldest responses and lane 2 the oldest line.
// All valid lanes issue together while the half has room for the most they
// can push, so no lane is refused for another.
module thc_in_trk_lanes
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_in_trk_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // die answers of this half, from fab_port
    input  logic       [               RspLanes-1:0] rsp_push_i,
    input  fab_msg_t   [               RspLanes-1:0] rsp_i,
    output logic       [$clog2(DieRspInDepth+1)-1:0] rsp_count_o,
    input  logic       [               DatLanes-1:0] dat_push_i,
    input  fab_dat_t   [               DatLanes-1:0] dat_i,
    output logic       [$clog2(DieDatInDepth+1)-1:0] dat_count_o,
    // answers per class: in the lane register, and offered this cycle
    output ans_class_t                               held_o,
    output ans_class_t                               offer_o,
    input  logic                                     room_i,
    // lane register
    output logic       [               AnsLanes-1:0] valid_o,
    output fab_dat_t   [               AnsLanes-1:0] msg_o,
    output logic       [               AnsLanes-1:0] snoop_o
);

  logic     [         1:0] rsp_head_valid;
  fab_msg_t [         1:0] rsp_head;
  logic                    dat_head_valid;
  fab_dat_t                dat_head;
  logic     [AnsLanes-1:0] lane_valid;
  fab_dat_t [AnsLanes-1:0] lane_msg;
  logic     [AnsLanes-1:0] lane_issue;
  logic     [AnsLanes-1:0] valid_q;
  fab_dat_t [AnsLanes-1:0] msg_q;

  // answers by the queues they can push
  function automatic ans_class_t classes(logic [AnsLanes-1:0] valid, fab_dat_t [AnsLanes-1:0] msg);
    ans_class_t count;
    count = '0;
    for (int unsigned lane = 0; lane < AnsLanes; lane++) begin
      if (valid[lane]) begin
        unique case (msg[lane].hdr.op)
          FOP_COMP_DATA: begin
            count.rdat += 1'b1;
            count.complete += 1'b1;
          end
          FOP_COMP: begin
            count.rsp += 1'b1;
            count.complete += 1'b1;
          end
          FOP_ERR:                   count.rsp += 1'b1;
          FOP_WB_GRANT:              count.grant += 1'b1;
          FOP_SNP_RSP, FOP_SNP_DATA: count.snoop += 1'b1;
          default:                   ;
        endcase
      end
    end
    return count;
  endfunction

  // ===========================================================================
  // Queues
  // ===========================================================================

  thc_in_trk_queue #(
      .Depth   (DieRspInDepth),
      .Width   ($bits(fab_msg_t)),
      .InLanes (RspLanes),
      .OutLanes(2)
  ) u_rsp_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (rsp_push_i),
      .push_data_i (rsp_i),
      .head_valid_o(rsp_head_valid),
      .head_o      (rsp_head),
      .pop_i       (room_i ? 2'($countones(rsp_head_valid)) : 2'd0),
      .count_o     (rsp_count_o)
  );

  thc_in_trk_queue #(
      .Depth   (DieDatInDepth),
      .Width   ($bits(fab_dat_t)),
      .InLanes (DatLanes),
      .OutLanes(1)
  ) u_dat_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (dat_push_i),
      .push_data_i (dat_i),
      .head_valid_o(dat_head_valid),
      .head_o      (dat_head),
      .pop_i       (room_i && dat_head_valid),
      .count_o     (dat_count_o)
  );

  // ===========================================================================
  // Lanes
  // ===========================================================================

  always_comb begin
    lane_valid = {dat_head_valid, rsp_head_valid};
    lane_msg = {
      dat_head, fab_dat_t'{hdr: rsp_head[1], data: '0}, fab_dat_t'{hdr: rsp_head[0], data: '0}
    };
    lane_issue = room_i ? lane_valid : '0;
  end

  assign offer_o = classes(lane_valid, lane_msg);

  // The lanes are registered before the lookups, which keeps the input queue
  // read off the table update paths.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= lane_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    msg_q <= lane_msg;
  end

  assign held_o  = classes(valid_q, msg_q);
  assign valid_o = valid_q;
  assign msg_o   = msg_q;

  always_comb begin
    for (int unsigned lane = 0; lane < AnsLanes; lane++) begin
      snoop_o[lane] = msg_q[lane].hdr.op inside {FOP_SNP_RSP, FOP_SNP_DATA};
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `THC_ASSERT(lanes_rsp_prefix, rsp_head_valid[1] |-> rsp_head_valid[0], clk_i, rst_ni)
  `THC_ASSERT_KNOWN(lanes_valid_known, {rsp_push_i, dat_push_i}, clk_i, rst_ni)

endmodule
