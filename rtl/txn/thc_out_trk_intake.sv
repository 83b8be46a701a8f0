// =============================================================================
// thc_out_trk_intake.sv : request queue and allocation of one stream
// =============================================================================

`include "thc_assert.svh"

module thc_out_trk_intake
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_out_trk_pkg::*;
#(
    parameter  logic        Stream     = 1'b0,
    localparam int unsigned InReqCntW  = $clog2(InReqDepth + 1),
    localparam int unsigned LinkWbCntW = $clog2(LinkWbDepth + 1)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // requests of this stream, on any lanes
    input  logic         [  ReqLanes-1:0]           push_i,
    input  req_in_t      [  ReqLanes-1:0]           push_data_i,
    output logic         [ InReqCntW-1:0]           space_o,
    // issue conditions
    input  logic                                    blocked_i,
    input  logic                                    die_room_i,
    input  logic                                    link_room_i,
    input  logic         [LinkWbCntW-1:0]           wb_places_i,
    input  epoch_t                                  epoch_i,
    // bank of this stream, one port per parity
    input  logic         [           1:0]           avail_i,
    input  logic         [           1:0][RowW-1:0] free_row_i,
    output logic         [           1:0]           alloc_o,
    output entry_state_e [           1:0]           alloc_state_o,
    output entry_t       [           1:0]           alloc_entry_o,
    // link request queue of this stream
    output logic         [  ReqLanes-1:0]           link_push_o,
    output txn_msg_t     [  ReqLanes-1:0]           link_msg_o,
    // writeback grants and refusals for the die
    output logic         [  ReqLanes-1:0]           die_push_o,
    output fab_msg_t     [  ReqLanes-1:0]           die_msg_o,
    output logic         [           1:0]           grant_count_o,
    output logic         [           1:0]           alloc_count_o
);

  localparam int unsigned WaitCntW = $clog2(WbWaitDepth + 1);

  logic     [  ReqLanes-1:0] head_valid;
  req_in_t  [  ReqLanes-1:0] head;
  logic     [  ReqLanes-1:0] take;
  logic     [  ReqLanes-1:0] parity;
  logic     [  ReqLanes-1:0] reject;
  logic     [  ReqLanes-1:0] wait_push;
  wb_wait_t [  ReqLanes-1:0] wait_entry;
  logic     [           1:0] pop;

  logic     [  ReqLanes-1:0] wait_valid;
  wb_wait_t [  ReqLanes-1:0] wait_head;
  logic     [  ReqLanes-1:0] grant;
  logic     [           1:0] wait_pop;
  logic     [  WaitCntW-1:0] wait_count;
  logic     [  WaitCntW-1:0] wait_space;
  logic     [  ReqLanes-1:0] direct;
  logic     [LinkWbCntW-1:0] places_left;

  // the count is implied by the space
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [ InReqCntW-1:0] count;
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
  // Grants
  // ===========================================================================

  // A writeback that finds no line place is allocated like any other request
  // and then waits here, so the requests behind it are not held by the link
  // writeback credits of the peer. Grants leave in allocation order and take
  // the die lanes ahead of refusals.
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

  always_comb begin
    logic                  older;
    logic [LinkWbCntW-1:0] places;
    places   = wb_places_i;
    older    = 1'b1;
    grant    = '0;
    wait_pop = '0;
    for (int unsigned lane = 0; lane < ReqLanes; lane++) begin
      if (wait_valid[lane] && older && places != '0 && die_room_i) begin
        grant[lane] = 1'b1;
        places      = places - 1'b1;
        wait_pop    = wait_pop + 1'b1;
      end
      older = grant[lane];
    end
    places_left = places;
  end

  // ===========================================================================
  // Allocation
  // ===========================================================================

  // Up to two requests a cycle in order. Two requests take the even and the
  // odd half of the bank, so every RAM sees one write. A writeback is granted
  // at once while no older one waits and a line place is free, and otherwise
  // needs a place in the grant queue instead of room in the link request
  // queue. A refusal needs a die lane that no grant has taken.
  always_comb begin
    logic [           1:0] left;
    logic                  older;
    logic [  WaitCntW-1:0] waits;
    logic [LinkWbCntW-1:0] places;
    left          = avail_i;
    places        = places_left;
    waits         = '0;
    older         = 1'b1;
    take          = '0;
    parity        = '0;
    reject        = '0;
    direct        = '0;
    wait_push     = '0;
    alloc_o       = '0;
    alloc_count_o = '0;
    grant_count_o = wait_pop;
    for (int unsigned lane = 0; lane < ReqLanes; lane++) begin
      logic is_wb;
      logic now;
      logic room;
      is_wb        = head[lane].msg.op == FOP_WB;
      parity[lane] = !left[0];
      now          = wait_count == '0 && waits == '0 && places != '0 && die_room_i;
      room         = is_wb ? (now || wait_space > waits) : link_room_i;
      if (head_valid[lane] && older) begin
        if (blocked_i) begin
          take[lane]   = die_room_i && (32'(wait_pop) + lane < ReqLanes);
          reject[lane] = take[lane];
        end else if (left != '0 && room) begin
          take[lane]            = 1'b1;
          alloc_o[parity[lane]] = 1'b1;
          left[parity[lane]]    = 1'b0;
          alloc_count_o         = alloc_count_o + 1'b1;
          if (is_wb && now) begin
            direct[lane]  = 1'b1;
            places        = places - 1'b1;
            grant_count_o = grant_count_o + 1'b1;
          end else if (is_wb) begin
            wait_push[lane] = 1'b1;
            waits           = waits + 1'b1;
          end
        end
      end
      older = take[lane];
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
      fab_msg_t                  msg;
      /* verilator lint_on UNUSEDSIGNAL */
      entry_t                    entry;
      entry_state_e              state;
      msg_type_e                 mtype;
      logic         [OutIdW-1:0] id;
      msg = head[lane].msg;
      id = {Stream, bank_index(free_row_i[parity[lane]], parity[lane])};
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

      if (take[lane] && !reject[lane]) begin
        alloc_state_o[parity[lane]] = state;
        alloc_entry_o[parity[lane]] = entry;
        link_push_o[lane]           = !wait_push[lane] && !direct[lane];
      end
      link_msg_o[lane].mtype = mtype;
      link_msg_o[lane].body.addr = entry.addr;
      link_msg_o[lane].body.state = entry.state;
      link_msg_o[lane].body.id_a = IdW'(id);
      link_msg_o[lane].body.epoch = epoch_i;
      wait_entry[lane] = '{tag: msg.tag, addr: msg.addr, id: id};
    end
  end

  // Grants fill the die lanes from lane 0 and refusals follow them. Requests
  // refused after a peer loss complete at once with ERR. A queued grant and a
  // request of this cycle carry the same fields, so one message serves both.
  always_comb begin
    die_push_o = '0;
    die_msg_o  = '0;
    for (int unsigned slot = 0; slot < ReqLanes; slot++) begin
      int unsigned lane;
      logic        is_grant;
      wb_wait_t    source;
      lane     = slot - 32'(wait_pop);
      is_grant = grant[slot] || direct[lane];
      source   = grant[slot] ? wait_head[slot] : wait_entry[lane];
      if (grant[slot] || reject[lane] || direct[lane]) begin
        die_push_o[slot] = 1'b1;
        die_msg_o[slot] = '{
            op: is_grant ? FOP_WB_GRANT : FOP_ERR,
            addr: source.addr,
            tag: source.tag,
            ack_id: is_grant ? FabTagW'(source.id) : '0,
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
  `THC_ASSERT(intake_one_per_half, !(alloc_count_o == 2'd2 && parity[0] == parity[1]), clk_i,
              rst_ni)
  `THC_ASSERT(intake_grant_in_order, (grant & (grant + 1'b1)) == '0, clk_i, rst_ni)
  `THC_ASSERT(intake_die_lanes, 32'(grant_count_o) + 32'($countones(reject)) <= ReqLanes, clk_i,
              rst_ni)
  `THC_ASSERT(intake_direct_alone, direct != '0 |-> wait_count == '0 && wait_pop == '0, clk_i,
              rst_ni)
  `THC_ASSERT(intake_wait_room, 32'($countones(wait_push)) <= 32'(wait_space), clk_i, rst_ni)
  `THC_ASSERT_KNOWN(intake_control_known, {push_i, take, blocked_i, grant}, clk_i, rst_ni)

endmodule
