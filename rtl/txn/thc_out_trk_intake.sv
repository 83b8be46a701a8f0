// =============================================================================
// thc_out_trk_intake.sv : request queue and allocation of one stream
// =============================================================================

`include "thc_assert.svh"

module thc_out_trk_intake
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_out_trk_pkg::*;
#(
    parameter  logic        Stream    = 1'b0,
    localparam int unsigned InReqCntW = $clog2(InReqDepth + 1)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // requests of this stream, on any lanes
    input  logic         [ ReqLanes-1:0]           push_i,
    input  req_in_t      [ ReqLanes-1:0]           push_data_i,
    output logic         [InReqCntW-1:0]           space_o,
    // issue conditions
    input  logic                                   blocked_i,
    input  logic                                   die_room_i,
    input  logic                                   link_room_i,
    input  logic         [          1:0]           grant_room_i,
    input  epoch_t                                 epoch_i,
    // bank of this stream, one port per parity
    input  logic         [          1:0]           avail_i,
    input  logic         [          1:0][RowW-1:0] free_row_i,
    output logic         [          1:0]           alloc_o,
    output entry_state_e [          1:0]           alloc_state_o,
    output entry_t       [          1:0]           alloc_entry_o,
    // link request queue of this stream
    output logic         [ ReqLanes-1:0]           link_push_o,
    output txn_msg_t     [ ReqLanes-1:0]           link_msg_o,
    // writeback grants and refusals for the die
    output logic         [ ReqLanes-1:0]           die_push_o,
    output fab_msg_t     [ ReqLanes-1:0]           die_msg_o,
    output logic         [          1:0]           grant_count_o,
    output logic         [          1:0]           alloc_count_o
);

  localparam int unsigned WaitCntW = $clog2(WbWaitDepth + 1);
  localparam int unsigned LaneW = $clog2(ReqLanes);

  logic     [ ReqLanes-1:0]             head_valid;
  req_in_t  [ ReqLanes-1:0]             head;
  logic     [ ReqLanes-1:0]             take;
  logic     [ ReqLanes-1:0]             parity;
  logic     [ ReqLanes-1:0]             reject;
  logic     [ ReqLanes-1:0]             wait_push;
  logic     [ ReqLanes-1:0]             entry_take;
  wb_wait_t [ ReqLanes-1:0]             wait_entry;
  logic     [          1:0]             pop;

  logic     [ ReqLanes-1:0]             wait_valid;
  wb_wait_t [ ReqLanes-1:0]             wait_head;
  logic     [ ReqLanes-1:0]             wait_take;
  logic     [ ReqLanes-1:0]             grant;
  logic     [ ReqLanes-1:0]             wait_parity;
  logic     [          1:0]             wait_left;
  logic     [          1:0]             wait_pop;
  logic     [ WaitCntW-1:0]             wait_space;
  logic     [ ReqLanes-1:0][OutIdW-1:0] lane_id;
  logic     [ ReqLanes-1:0][OutIdW-1:0] wait_id;

  // the counts are implied by the spaces
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [InReqCntW-1:0]             count;
  logic     [ WaitCntW-1:0]             wait_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Queue
  // ===========================================================================

  thc_fab_port_queue #(
      .Depth   (InReqDepth),
      .Width   ($bits(req_in_t)),
      .InLanes (ReqLanes),
      .OutLanes(ReqLanes),
      .Packed  (1'b0)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (push_i),
      .push_data_i (push_data_i),
      .head_valid_o(head_valid),
      .head_o      (head),
      .pop_i       (pop),
      .count_o     (count),
      .space_o     (space_o)
  );

  // ===========================================================================
  // Grant queue
  // ===========================================================================

  // A writeback that cannot be granted at once waits here with its whole
  // request and no entry, so the requests behind it keep the bank and the
  // link. It takes its entry at the grant.
  thc_fab_port_queue #(
      .Depth   (WbWaitDepth),
      .Width   ($bits(wb_wait_t)),
      .InLanes (ReqLanes),
      .OutLanes(ReqLanes),
      .Packed  (1'b0)
  ) u_wait (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (wait_push),
      .push_data_i (wait_entry),
      .head_valid_o(wait_valid),
      .head_o      (wait_head),
      .pop_i       (wait_pop),
      .count_o     (wait_count),
      .space_o     (wait_space)
  );

  // ===========================================================================
  // Grants and allocation
  // ===========================================================================

  // Every writeback passes through the grant queue, which takes it without
  // an entry. Its head is granted while an entry, a line place, room under
  // WbOpenMax and the die queue are free, up to two a cycle in order, and
  // while allocation is blocked it is refused with ERR instead. The other
  // requests of the cycle then take the bank halves that are left, up to
  // two in order, and a refusal needs a die lane that the grant queue has
  // not taken. No grant depends on the request queue's head, which keeps the
  // head's decode off the die lanes.
  always_comb begin
    logic [1:0] left;
    logic [1:0] room;
    logic       older;
    left        = avail_i;
    room        = grant_room_i;
    older       = 1'b1;
    wait_take   = '0;
    grant       = '0;
    wait_parity = '0;
    wait_pop    = '0;
    for (int unsigned lane = 0; lane < ReqLanes; lane++) begin
      wait_parity[lane] = !left[0];
      if (wait_valid[lane] && older && die_room_i) begin
        if (blocked_i) begin
          wait_take[lane] = 1'b1;
        end else if (left != '0 && room != '0) begin
          wait_take[lane]         = 1'b1;
          grant[lane]             = 1'b1;
          left[wait_parity[lane]] = 1'b0;
          room                    = room - 1'b1;
        end
      end
      if (wait_take[lane]) begin
        wait_pop = wait_pop + 1'b1;
      end
      older = wait_take[lane];
    end
    wait_left = left;
  end

  always_comb begin
    logic [         1:0] left;
    logic [WaitCntW-1:0] waits;
    logic                older;
    left      = wait_left;
    waits     = '0;
    older     = 1'b1;
    take      = '0;
    parity    = '0;
    reject    = '0;
    wait_push = '0;
    for (int unsigned lane = 0; lane < ReqLanes; lane++) begin
      logic is_wb;
      is_wb        = head[lane].msg.op == FOP_WB;
      parity[lane] = !left[0];
      if (head_valid[lane] && older) begin
        if (blocked_i) begin
          take[lane]   = die_room_i && (32'(wait_pop) + lane < ReqLanes);
          reject[lane] = take[lane];
        end else if (is_wb) begin
          take[lane]      = wait_space > waits;
          wait_push[lane] = take[lane];
          waits           = waits + WaitCntW'(take[lane]);
        end else if (left != '0 && link_room_i) begin
          take[lane]         = 1'b1;
          left[parity[lane]] = 1'b0;
        end
      end
      older = take[lane];
    end

    // allocations on each half
    entry_take    = take & ~reject & ~wait_push;
    alloc_o       = '0;
    alloc_count_o = '0;
    grant_count_o = '0;
    for (int unsigned lane = 0; lane < ReqLanes; lane++) begin
      if (grant[lane]) begin
        alloc_o[wait_parity[lane]] = 1'b1;
      end
      if (entry_take[lane]) begin
        alloc_o[parity[lane]] = 1'b1;
      end
      alloc_count_o = alloc_count_o + 2'(grant[lane]) + 2'(entry_take[lane]);
      grant_count_o = grant_count_o + 2'(grant[lane]);
    end

    pop = '0;
    for (int unsigned lane = 0; lane < ReqLanes; lane++) begin
      if (take[lane]) begin
        pop = pop + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Entry payload and messages
  // ===========================================================================

  always_comb begin
    alloc_state_o = '0;
    alloc_entry_o = '0;
    link_push_o   = '0;
    link_msg_o    = '0;
    wait_entry    = '0;
    for (int unsigned lane = 0; lane < ReqLanes; lane++) begin
      // a request carries no ack_id
      /* verilator lint_off UNUSEDSIGNAL */
      fab_msg_t     msg;
      /* verilator lint_on UNUSEDSIGNAL */
      entry_t       entry;
      entry_state_e state;
      msg_type_e    mtype;
      msg = head[lane].msg;
      lane_id[lane] = {Stream, bank_index(free_row_i[parity[lane]], parity[lane])};
      entry = '{
          plane: head[lane].plane,
          epoch: epoch_i,
          state: (msg.op == FOP_WB) ? msg.state : ST_I,
          op: msg.op[1:0],
          tag: msg.tag,
          addr: msg.addr
      };
      unique case (msg.op)
        FOP_RD_SHARED: begin
          state = ENT_READ;
          mtype = MSG_RD_SHARED;
        end
        FOP_RD_UNIQUE: begin
          state = ENT_READ;
          mtype = MSG_RD_UNIQUE;
        end
        FOP_UPGRADE: begin
          state = ENT_UPGRADE;
          mtype = MSG_UPGRADE;
        end
        default: begin
          state = ENT_WB_DATA;
          mtype = MSG_NONE;
        end
      endcase

      if (entry_take[lane]) begin
        alloc_state_o[parity[lane]] = state;
        alloc_entry_o[parity[lane]] = entry;
        link_push_o[lane]           = 1'b1;
      end
      link_msg_o[lane].mtype = mtype;
      link_msg_o[lane].body.addr = entry.addr;
      link_msg_o[lane].body.state = entry.state;
      link_msg_o[lane].body.id_a = IdW'(lane_id[lane]);
      link_msg_o[lane].body.epoch = epoch_i;
      wait_entry[lane] = '{
          plane: head[lane].plane,
          state: msg.state,
          tag: msg.tag,
          addr: msg.addr
      };
    end

    // queued grants, each on the half its lane took
    for (int unsigned lane = 0; lane < ReqLanes; lane++) begin
      wait_id[lane] = {Stream, bank_index(free_row_i[wait_parity[lane]], wait_parity[lane])};
      if (grant[lane]) begin
        alloc_state_o[wait_parity[lane]] = ENT_WB_DATA;
        alloc_entry_o[wait_parity[lane]] = '{
            plane: wait_head[lane].plane,
            epoch: epoch_i,
            state: wait_head[lane].state,
            op: FOP_WB[1:0],
            tag: wait_head[lane].tag,
            addr: wait_head[lane].addr
        };
      end
    end
  end

  // Grants and refusals of the grant queue fill the die lanes from lane 0,
  // and refusals of this cycle's requests follow them.
  always_comb begin
    die_push_o = '0;
    die_msg_o  = '0;
    for (int unsigned slot = 0; slot < ReqLanes; slot++) begin
      logic [LaneW-1:0] lane;
      logic             queued;
      lane   = LaneW'(slot - 32'(wait_pop));
      queued = wait_take[slot];
      if (queued || reject[lane]) begin
        die_push_o[slot] = 1'b1;
        die_msg_o[slot] = '{
            op: grant[slot] ? FOP_WB_GRANT : FOP_ERR,
            addr: queued ? wait_head[slot].addr : head[lane].msg.addr,
            tag: queued ? wait_head[slot].tag : head[lane].msg.tag,
            ack_id: grant[slot] ? FabTagW'(wait_id[slot]) : '0,
            state: ST_I
        };
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `THC_ASSERT(intake_stream_hash, head_valid[0] |-> head[0].stream == Stream && stream_of(
                                  head[0].msg.addr) == Stream, clk_i, rst_ni)
  `THC_ASSERT(intake_in_order, (take & (take + 1'b1)) == '0, clk_i, rst_ni)
  `THC_ASSERT(intake_one_per_half, 32'(alloc_count_o) == 32'($countones(alloc_o)), clk_i, rst_ni)
  `THC_ASSERT(intake_alloc_avail, (alloc_o & ~avail_i) == '0, clk_i, rst_ni)
  `THC_ASSERT(intake_grant_in_order, (wait_take & (wait_take + 1'b1)) == '0, clk_i, rst_ni)
  `THC_ASSERT(intake_grant_room, grant_count_o <= grant_room_i, clk_i, rst_ni)
  `THC_ASSERT(intake_die_lanes, 32'(wait_pop) + 32'($countones(reject)) <= ReqLanes, clk_i, rst_ni)
  `THC_ASSERT(intake_wait_room, 32'($countones(wait_push)) <= 32'(wait_space), clk_i, rst_ni)
  `THC_ASSERT_KNOWN(intake_control_known, {push_i, take, blocked_i, wait_take}, clk_i, rst_ni)

endmodule
