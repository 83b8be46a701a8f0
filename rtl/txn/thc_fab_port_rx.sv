// =============================================================================
// thc_fab_port_rx.sv : one die-to-bridge channel with credit return
// =============================================================================

`include "thc_assert.svh"

// The opcode is the top four bits of both fab_msg_t and fab_dat_t, so one
// module serves all four channels.
module thc_fab_port_rx
  import thc_pkg::*;
#(
    parameter  int unsigned        Lanes      = 2,
    parameter  int unsigned        Width      = $bits(fab_msg_t),
    parameter  int unsigned        Credits    = 16,
    parameter  logic        [15:0] AllowedOps = 16'h0000,
    parameter  logic        [15:0] SecondOps  = 16'h0000,
    parameter  bit                 PortReg    = 1'b1,
    parameter  bit                 StreamHash = 1'b0,
    parameter  bit                 HeadReg    = 1'b0,
    localparam int unsigned        OpW        = $bits(fab_op_e)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   ready_i,
    // die
    input  logic [Lanes-1:0]                       valid_i,
    input  logic [Lanes-1:0][Width-1:0]            msg_i,
    output logic [ CrdW-1:0]                       crd_o,
    // trackers, destination 0 and 1
    output logic [      1:0][Lanes-1:0]            dest_valid_o,
    output logic [      1:0][Lanes-1:0][Width-1:0] dest_o,
    output logic [      1:0][Lanes-1:0]            dest_stream_o,
    input  logic [      1:0][Lanes-1:0]            dest_ready_i,
    // errors
    output logic                                   err_bad_op_o,
    output logic [  OpW-1:0]                       err_op_o,
    output logic                                   err_crd_ovf_o,
    output logic                                   err_stream_o
);

  localparam int unsigned CntW = $clog2(Credits + 1);
  localparam int unsigned LaneCntW = $clog2(Lanes + 1);
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned MaxReturn = 4;
  localparam int unsigned RamMinBits = 4096;
  localparam int unsigned DeepBuffer = 32;

  typedef struct packed {
    logic             drop;
    logic             second;
    logic             stream;
    logic [Width-1:0] msg;
  } slot_t;

  logic  [    CntW-1:0]                          held_q;
  logic  [    CntW-1:0]                          held_d;
  logic  [    CntW-1:0]                          owed_q;
  logic  [    CntW-1:0]                          owed_d;
  logic  [    CrdW-1:0]                          crd_q;
  logic  [    CrdW-1:0]                          crd_d;

  logic  [   Lanes-1:0]                          in_valid;
  logic  [   Lanes-1:0][   Width-1:0]            in_msg;
  logic  [   Lanes-1:0]                          in_stream;
  logic  [   Lanes-1:0]                          credited;
  logic  [   Lanes-1:0]                          bad;
  slot_t [   Lanes-1:0]                          push_slot;
  logic  [LaneCntW-1:0]                          take_count;

  // the second push of a channel with one destination stays unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [         1:0][   Lanes-1:0]            push;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [         1:0][   Lanes-1:0]            head_valid;
  slot_t [         1:0][   Lanes-1:0]            head;
  logic  [         1:0][   Lanes-1:0]            take;
  logic  [         1:0][   Lanes-1:0][LaneW-1:0] dest_lane;
  logic  [         1:0][LaneCntW-1:0]            pop;
  logic  [         1:0][    CntW-1:0]            queue_count;
  logic  [    CntW-1:0]                          count;
  // space is implied by the credits
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [         1:0][    CntW-1:0]            space;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Port register
  // ===========================================================================

  // A channel without the register checks and buffers each lane in the
  // cycle it arrives, one cycle sooner.
  if (PortReg) begin : g_port_reg
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_valid <= '0;
      end else begin
        in_valid <= valid_i;
      end
    end

    always_ff @(posedge clk_i) begin
      in_msg <= msg_i;
    end
  end else begin : g_no_port_reg
    assign in_valid = valid_i;
    assign in_msg   = msg_i;
  end

  // ===========================================================================
  // Stream of a request
  // ===========================================================================

  // The stream hash of a request is formed on the way into the buffer and
  // kept with its slot, which keeps the hash off the tracker's ready path.
  if (StreamHash) begin : g_stream
    always_comb begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        // only the address is hashed
        /* verilator lint_off UNUSEDSIGNAL */
        fab_msg_t request;
        /* verilator lint_on UNUSEDSIGNAL */
        request         = fab_msg_t'(in_msg[lane]);
        in_stream[lane] = stream_of(request.addr);
      end
    end
  end else begin : g_no_stream
    assign in_stream = '0;
  end

  // ===========================================================================
  // Credit check and opcode check
  // ===========================================================================

  // A lane past the credits the die holds, or after a gap, is dropped without
  // a credit back.
  always_comb begin
    logic prefix;
    prefix     = 1'b1;
    take_count = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      logic [OpW-1:0] op;
      op                     = in_msg[lane][Width-1-:OpW];
      prefix                 = prefix && in_valid[lane];
      credited[lane]         = prefix && (CntW'(lane) < held_q);
      bad[lane]              = credited[lane] && !AllowedOps[op];
      push_slot[lane].drop   = !AllowedOps[op];
      push_slot[lane].second = SecondOps[op];
      push_slot[lane].stream = in_stream[lane];
      push_slot[lane].msg    = in_msg[lane];
      if (credited[lane]) begin
        take_count = take_count + 1'b1;
      end
    end
  end

  assign err_bad_op_o  = (bad != '0);
  assign err_crd_ovf_o = (in_valid & ~credited) != '0;

  // context of the lowest lane in error
  always_comb begin
    err_op_o     = '0;
    err_stream_o = 1'b0;
    for (int lane = Lanes - 1; lane >= 0; lane--) begin
      if (bad[lane]) begin
        err_op_o = in_msg[lane][Width-1-:OpW];
      end
      if (in_valid[lane] && !credited[lane]) begin
        err_stream_o = stream_of(in_msg[lane][Width-1-OpW-:LineAddrW]);
      end
    end
  end

  // ===========================================================================
  // Buffers, one per destination
  // ===========================================================================

  // Each destination has its own buffer of one slot per credit, so a message
  // for one tracker never waits behind a message for the other. A channel
  // with one destination builds only the first. A bad opcode goes to the
  // first buffer with a drop mark and is skipped at its head, where its
  // credit returns.
  always_comb begin
    push = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      logic dest;
      dest = !push_slot[lane].drop && push_slot[lane].second;
      push[dest][lane] = credited[lane];
    end
  end

  for (genvar dest = 0; dest < 2; dest++) begin : g_dest
    if (dest == 0 || SecondOps != '0) begin : g_used
      // The data buffer goes to RAM, and so does the deep response buffer,
      // whose head window would otherwise be a 32-way mux in front of the
      // dispatch.
      if (Credits * $bits(slot_t) > RamMinBits || Credits >= DeepBuffer) begin : g_lines
        thc_fab_port_lines #(
            .Depth (Credits),
            .Width ($bits(slot_t)),
            .Lanes (Lanes),
            .Packed(1'b0)
        ) u_queue (
            .clk_i       (clk_i),
            .rst_ni      (rst_ni),
            .flush_i     (1'b0),
            .push_i      (push[dest]),
            .push_data_i (push_slot),
            .head_valid_o(head_valid[dest]),
            .head_o      (head[dest]),
            .pop_i       (pop[dest]),
            .count_o     (queue_count[dest]),
            .space_o     (space[dest])
        );
      end else begin : g_flops
        thc_fab_port_queue #(
            .Depth   (Credits),
            .Width   ($bits(slot_t)),
            .InLanes (Lanes),
            .OutLanes(Lanes),
            .Packed  (1'b0),
            .HeadReg (HeadReg)
        ) u_queue (
            .clk_i       (clk_i),
            .rst_ni      (rst_ni),
            .flush_i     (1'b0),
            .push_i      (push[dest]),
            .push_data_i (push_slot),
            .head_valid_o(head_valid[dest]),
            .head_o      (head[dest]),
            .pop_i       (pop[dest]),
            .count_o     (queue_count[dest]),
            .space_o     (space[dest])
        );
      end
    end else begin : g_unused
      assign head_valid[dest]  = '0;
      assign head[dest]        = '0;
      assign queue_count[dest] = '0;
      assign space[dest]       = '0;
    end
  end

  // ===========================================================================
  // Dispatch in order per destination
  // ===========================================================================

  // A message is offered only when every older one of its buffer is taken.
  // Trackers give ready from their own room. Its lane at the tracker follows
  // from the drop marks alone, which keeps the message off the ready path.
  always_comb begin
    dest_o        = '0;
    dest_stream_o = '0;
    for (int unsigned dest = 0; dest < 2; dest++) begin
      logic [LaneW-1:0] used;
      used = '0;
      for (int unsigned slot = 0; slot < Lanes; slot++) begin
        dest_lane[dest][slot] = used;
        if (!head[dest][slot].drop) begin
          dest_o[dest][used]        = head[dest][slot].msg;
          dest_stream_o[dest][used] = head[dest][slot].stream;
          used                      = used + 1'b1;
        end
      end
    end
  end

  always_comb begin
    pop          = '0;
    take         = '0;
    dest_valid_o = '0;
    for (int unsigned dest = 0; dest < 2; dest++) begin
      logic older_taken;
      older_taken = 1'b1;
      for (int unsigned slot = 0; slot < Lanes; slot++) begin
        logic offer;
        logic lane_ready;
        offer = head_valid[dest][slot] && older_taken;
        lane_ready = dest_ready_i[dest][dest_lane[dest][slot]];
        take[dest][slot] = offer && (head[dest][slot].drop || lane_ready);
        if (offer && !head[dest][slot].drop) begin
          dest_valid_o[dest][dest_lane[dest][slot]] = 1'b1;
        end
        older_taken = take[dest][slot];
        if (take[dest][slot]) begin
          pop[dest] = pop[dest] + 1'b1;
        end
      end
    end
  end

  assign count = queue_count[0] + queue_count[1];

  // ===========================================================================
  // Credits
  // ===========================================================================

  // Initial credits are owed from reset and go out once the bridge is ready.
  always_comb begin
    crd_d = '0;
    if (ready_i) begin
      crd_d = (owed_q > CntW'(MaxReturn)) ? CrdW'(MaxReturn) : CrdW'(owed_q);
    end
    owed_d = owed_q - CntW'(crd_d) + CntW'(pop[0]) + CntW'(pop[1]);
    held_d = held_q + CntW'(crd_q) - CntW'(take_count);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      owed_q <= CntW'(Credits);
      crd_q  <= '0;
    end else begin
      held_q <= held_d;
      owed_q <= owed_d;
      crd_q  <= crd_d;
    end
  end

  assign crd_o = crd_q;

  `THC_ASSERT_INIT(rx_return_fits, MaxReturn < 2 ** CrdW && Lanes >= 2)
  `THC_ASSERT_INIT(rx_stream_of_requests, !StreamHash || Width == $bits(fab_msg_t))
  `THC_ASSERT(rx_credit_conserved, 32'(held_q) + 32'(owed_q) + 32'(crd_q) + 32'(count) == Credits,
              clk_i, rst_ni)
  `THC_ASSERT(
      rx_dest_ready_lanes,
      (dest_valid_o[0] & (dest_valid_o[0] + 1'b1)) == '0 && (dest_valid_o[1] & (dest_valid_o[1] + 1'b1)) == '0,
      clk_i, rst_ni)
  `THC_ASSERT_KNOWN(rx_valid_known, valid_i, clk_i, rst_ni)

endmodule
