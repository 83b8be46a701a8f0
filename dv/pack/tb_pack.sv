// =============================================================================
// tb_pack.sv : two pack and unpack pairs over an ideal channel
// =============================================================================

module tb_pack;

  import thc_pkg::*;
  import thc_txn_pkg::*;

  localparam int unsigned NumSides = 2;
  localparam int unsigned ShortLatency = 6;
  localparam int unsigned LongLatency = 96;  // 192-cycle modeled round trip
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned DrainLimit = 20000;
  localparam int unsigned SatWarmup = 1000;
  localparam int unsigned SatWindow = 4000;
  localparam real OccupancyTarget = 0.90;

  typedef logic [NumSides-1:0][NumStreams-1:0][NumQc-1:0][TxLanes-1:0] lane_bits_t;
  typedef txn_dat_t [NumSides-1:0][NumStreams-1:0][NumQc-1:0][TxLanes-1:0] lane_msgs_t;
  typedef logic [NumSides-1:0][NumStreams-1:0][NumQc-1:0] class_bits_t;

  // ===========================================================================
  // Clock, reset and bench controls
  // ===========================================================================

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic        [ NumSides-1:0]                 rst_n;
  logic        [ NumSides-1:0]                 flush;
  int unsigned                                 cycle;
  int unsigned                                 errors;
  logic                                        err_phase;  // error flags expected
  logic        [ NumSides-1:0][           3:0] err_seen;

  int unsigned                                 gen_pct;  // offer rate at the tracker ports
  int unsigned                                 take_pct;  // take rate at the unpack outputs
  int unsigned                                 tx_pct;  // link retry ready rate
  class_bits_t                                 gen_on;
  class_bits_t                                 take_block;
  logic        [NumPlanes-1:0]                 plane_up;
  logic        [NumPlanes-1:0]                 chan_open;  // link retry of the plane takes flits
  int unsigned                                 latency;  // channel delay each way

  // ===========================================================================
  // Tracker-side ports of both sides
  // ===========================================================================

  lane_bits_t                                  in_valid;
  lane_msgs_t                                  in_msg;
  class_bits_t                                 in_ready;
  lane_bits_t                                  out_valid;
  lane_msgs_t                                  out_msg;
  lane_bits_t                                  out_ready;

  logic        [ NumSides-1:0][ NumPlanes-1:0] tx_valid;
  slots_t      [ NumSides-1:0][ NumPlanes-1:0] tx_slots;
  logic        [ NumSides-1:0][ NumPlanes-1:0] tx_ready;
  logic        [ NumSides-1:0][ NumPlanes-1:0] dlv_valid;
  slots_t      [ NumSides-1:0][ NumPlanes-1:0] dlv_slots;
  logic        [ NumSides-1:0][ NumPlanes-1:0] pdown_valid;
  pdown_body_t [ NumSides-1:0][ NumPlanes-1:0] pdown_body;
  logic        [ NumSides-1:0][ NumPlanes-1:0] pdown_ready;
  logic        [ NumSides-1:0][ NumPlanes-1:0] pdown_rx_valid;
  pdown_body_t [ NumSides-1:0][ NumPlanes-1:0] pdown_rx;

  crd_vec_t    [ NumSides-1:0][NumStreams-1:0] credit;
  crd_vec_t    [ NumSides-1:0][NumStreams-1:0] pending;
  crd_vec_t    [ NumSides-1:0][NumStreams-1:0] rx_count;
  logic        [ NumSides-1:0][           3:0] dut_err;
  err_info_t   [ NumSides-1:0][           1:0] dut_crd_info;  // pack, unpack
  msg_type_e   [ NumSides-1:0][           1:0] dut_mtype;  // opcode, clash
  err_info_t   [           1:0]                crd_info_seen;
  msg_type_e   [           1:0]                mtype_seen;

  logic        [ NumSides-1:0][NumStreams-1:0] route_plane;
  logic        [ NumSides-1:0][NumStreams-1:0] route_hold;

  // ===========================================================================
  // Devices under test
  // ===========================================================================

  for (genvar side = 0; side < NumSides; side++) begin : g_side
    logic        [NumStreams-1:0][TxLanes-1:0] req_valid;
    txn_msg_t    [NumStreams-1:0][TxLanes-1:0] req_msg;
    logic        [NumStreams-1:0][TxLanes-1:0] snp_valid;
    txn_msg_t    [NumStreams-1:0][TxLanes-1:0] snp_msg;
    logic        [NumStreams-1:0][TxLanes-1:0] rsp_valid;
    txn_msg_t    [NumStreams-1:0][TxLanes-1:0] rsp_msg;
    logic        [NumStreams-1:0][TxLanes-1:0] rdat_valid;
    txn_dat_t    [NumStreams-1:0][TxLanes-1:0] rdat_msg;
    logic        [NumStreams-1:0][TxLanes-1:0] wdat_valid;
    txn_dat_t    [NumStreams-1:0][TxLanes-1:0] wdat_msg;
    logic        [NumStreams-1:0]              req_ready;
    logic        [NumStreams-1:0]              snp_ready;
    logic        [NumStreams-1:0]              rsp_ready;
    logic        [NumStreams-1:0]              rdat_ready;
    logic        [NumStreams-1:0]              wdat_ready;

    logic        [NumStreams-1:0][RxLanes-1:0] req_out_valid;
    txn_msg_t    [NumStreams-1:0][RxLanes-1:0] req_out;
    logic        [NumStreams-1:0][RxLanes-1:0] snp_out_valid;
    txn_msg_t    [NumStreams-1:0][RxLanes-1:0] snp_out;
    logic        [NumStreams-1:0][RxLanes-1:0] rsp_out_valid;
    txn_msg_t    [NumStreams-1:0][RxLanes-1:0] rsp_out;
    logic        [NumStreams-1:0]              rdat_out_valid;
    txn_dat_t    [NumStreams-1:0]              rdat_out;
    logic        [NumStreams-1:0]              wdat_out_valid;
    txn_dat_t    [NumStreams-1:0]              wdat_out;
    logic        [NumStreams-1:0][RxLanes-1:0] req_out_ready;
    logic        [NumStreams-1:0][RxLanes-1:0] snp_out_ready;
    logic        [NumStreams-1:0][RxLanes-1:0] rsp_out_ready;
    logic        [NumStreams-1:0]              rdat_out_ready;
    logic        [NumStreams-1:0]              wdat_out_ready;

    logic        [NumStreams-1:0]              crd_rx_valid;
    crd_rx_vec_t [NumStreams-1:0]              crd_rx;
    crd_free_t   [NumStreams-1:0]              crd_free;

    // port mapping
    always_comb begin
      for (int s = 0; s < NumStreams; s++) begin
        for (int lane = 0; lane < TxLanes; lane++) begin
          req_valid[s][lane]  = in_valid[side][s][QcReq][lane];
          snp_valid[s][lane]  = in_valid[side][s][QcSnp][lane];
          rsp_valid[s][lane]  = in_valid[side][s][QcRsp][lane];
          rdat_valid[s][lane] = in_valid[side][s][QcRdat][lane];
          wdat_valid[s][lane] = in_valid[side][s][QcWdat][lane];
          req_msg[s][lane]    = in_msg[side][s][QcReq][lane].msg;
          snp_msg[s][lane]    = in_msg[side][s][QcSnp][lane].msg;
          rsp_msg[s][lane]    = in_msg[side][s][QcRsp][lane].msg;
          rdat_msg[s][lane]   = in_msg[side][s][QcRdat][lane];
          wdat_msg[s][lane]   = in_msg[side][s][QcWdat][lane];
        end
        in_ready[side][s][QcReq] = req_ready[s];
        in_ready[side][s][QcSnp] = snp_ready[s];
        in_ready[side][s][QcRsp] = rsp_ready[s];
        in_ready[side][s][QcRdat] = rdat_ready[s];
        in_ready[side][s][QcWdat] = wdat_ready[s];

        out_valid[side][s] = '0;
        out_msg[side][s] = '0;
        for (int lane = 0; lane < RxLanes; lane++) begin
          out_valid[side][s][QcReq][lane]   = req_out_valid[s][lane];
          out_valid[side][s][QcSnp][lane]   = snp_out_valid[s][lane];
          out_valid[side][s][QcRsp][lane]   = rsp_out_valid[s][lane];
          out_msg[side][s][QcReq][lane].msg = req_out[s][lane];
          out_msg[side][s][QcSnp][lane].msg = snp_out[s][lane];
          out_msg[side][s][QcRsp][lane].msg = rsp_out[s][lane];
          req_out_ready[s][lane]            = out_ready[side][s][QcReq][lane];
          snp_out_ready[s][lane]            = out_ready[side][s][QcSnp][lane];
          rsp_out_ready[s][lane]            = out_ready[side][s][QcRsp][lane];
        end
        out_valid[side][s][QcRdat][0] = rdat_out_valid[s];
        out_valid[side][s][QcWdat][0] = wdat_out_valid[s];
        out_msg[side][s][QcRdat][0]   = rdat_out[s];
        out_msg[side][s][QcWdat][0]   = wdat_out[s];
        rdat_out_ready[s]             = out_ready[side][s][QcRdat][0];
        wdat_out_ready[s]             = out_ready[side][s][QcWdat][0];
      end
    end

    thc_pack u_pack (
        .clk_i         (clk),
        .rst_ni        (rst_n[side]),
        .flush_i       (flush[side]),
        .req_valid_i   (req_valid),
        .req_i         (req_msg),
        .req_ready_o   (req_ready),
        .snp_valid_i   (snp_valid),
        .snp_i         (snp_msg),
        .snp_ready_o   (snp_ready),
        .rsp_valid_i   (rsp_valid),
        .rsp_i         (rsp_msg),
        .rsp_ready_o   (rsp_ready),
        .rdat_valid_i  (rdat_valid),
        .rdat_i        (rdat_msg),
        .rdat_ready_o  (rdat_ready),
        .wdat_valid_i  (wdat_valid),
        .wdat_i        (wdat_msg),
        .wdat_ready_o  (wdat_ready),
        .stream_plane_i(route_plane[side]),
        .stream_hold_i (route_hold[side]),
        .pdown_valid_i (pdown_valid[side]),
        .pdown_i       (pdown_body[side]),
        .pdown_ready_o (pdown_ready[side]),
        .crd_rx_valid_i(crd_rx_valid),
        .crd_rx_i      (crd_rx),
        .crd_free_i    (crd_free),
        .tx_valid_o    (tx_valid[side]),
        .tx_slots_o    (tx_slots[side]),
        .tx_ready_i    (tx_ready[side]),
        .credit_o      (credit[side]),
        .pending_o     (pending[side]),
        .err_crd_ovf_o (dut_err[side][0]),
        .err_crd_info_o(dut_crd_info[side][0])
    );

    thc_unpack u_unpack (
        .clk_i           (clk),
        .rst_ni          (rst_n[side]),
        .flush_i         (flush[side]),
        .dlv_valid_i     (dlv_valid[side]),
        .dlv_slots_i     (dlv_slots[side]),
        .req_valid_o     (req_out_valid),
        .req_o           (req_out),
        .req_ready_i     (req_out_ready),
        .snp_valid_o     (snp_out_valid),
        .snp_o           (snp_out),
        .snp_ready_i     (snp_out_ready),
        .rsp_valid_o     (rsp_out_valid),
        .rsp_o           (rsp_out),
        .rsp_ready_i     (rsp_out_ready),
        .rdat_valid_o    (rdat_out_valid),
        .rdat_o          (rdat_out),
        .rdat_ready_i    (rdat_out_ready),
        .wdat_valid_o    (wdat_out_valid),
        .wdat_o          (wdat_out),
        .wdat_ready_i    (wdat_out_ready),
        .crd_rx_valid_o  (crd_rx_valid),
        .crd_rx_o        (crd_rx),
        .crd_free_o      (crd_free),
        .pdown_valid_o   (pdown_rx_valid[side]),
        .pdown_o         (pdown_rx[side]),
        .count_o         (rx_count[side]),
        .err_crd_ovf_o    (dut_err[side][1]),
        .err_crd_info_o   (dut_crd_info[side][1]),
        .err_bad_opcode_o (dut_err[side][2]),
        .err_bad_mtype_o  (dut_mtype[side][0]),
        .err_clash_o      (dut_err[side][3]),
        .err_clash_mtype_o(dut_mtype[side][1])
    );
  end

  // ===========================================================================
  // Reference model: one FIFO per source side, stream and class
  // ===========================================================================

  txn_dat_t    expect_q      [NumSides][NumStreams] [NumQc] [$];
  int unsigned stamp_q       [NumSides][NumStreams] [NumQc] [$];
  int unsigned min_latency;
  pdown_body_t pdown_expect_q[NumSides][ NumPlanes] [    $];

  // counts since the last reset, per direction (source side)
  int unsigned hdr_sent      [NumSides][NumStreams] [NumQc];
  int unsigned crd_back      [NumSides][NumStreams] [NumQc];
  int unsigned delivered     [NumSides][NumStreams] [NumQc];
  int unsigned accepted      [NumSides][NumStreams] [NumQc];

  // occupancy counters, per source side and plane
  int unsigned sat_cycles;
  int unsigned sat_taken     [NumSides][     NumQc];
  int unsigned sat_data      [NumSides][ NumPlanes];
  logic        sat_measure;

  function automatic msg_type_e random_type(int unsigned qc);
    int unsigned pick;
    pick = $urandom;
    unique case (qc)
      QcReq: begin
        msg_type_e types[3] = '{MSG_RD_SHARED, MSG_RD_UNIQUE, MSG_UPGRADE};
        return types[pick%3];
      end
      QcSnp: begin
        msg_type_e types[2] = '{MSG_SNP_SHARED, MSG_SNP_INV};
        return types[pick%2];
      end
      QcRsp: begin
        msg_type_e types[5] = '{MSG_COMP, MSG_COMP_ACK, MSG_SNP_RSP, MSG_SNP_ACK, MSG_ERR_RSP};
        return types[pick%5];
      end
      QcRdat: begin
        msg_type_e types[2] = '{MSG_COMP_DATA, MSG_SNP_DATA};
        return types[pick%2];
      end
      default: return MSG_WB_DATA;
    endcase
  endfunction

  function automatic txn_dat_t random_msg(int unsigned stream, int unsigned qc);
    txn_dat_t msg;
    msg = '0;
    msg.msg.mtype = random_type(qc);
    msg.msg.body.addr = line_addr_t'({$urandom, $urandom});
    if (stream_of(msg.msg.body.addr) != 1'(stream)) begin
      msg.msg.body.addr[0] = ~msg.msg.body.addr[0];
    end
    msg.msg.body.state = moesi_e'($urandom % 5);
    msg.msg.body.id_a  = msg_id_t'($urandom);
    msg.msg.body.id_b  = msg_id_t'($urandom);
    msg.msg.body.gen   = 1'($urandom);
    msg.msg.body.epoch = epoch_t'($urandom);
    if (qc >= QcRdat) begin
      for (int word = 0; word < DataBits / 32; word++) begin
        msg.data[word*32+:32] = $urandom;
      end
    end
    return msg;
  endfunction

  function automatic logic chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  // ===========================================================================
  // Tracker-side stimulus and consumers
  // ===========================================================================

  // Offers are held until taken. Lane 1 is offered only with lane 0.
  always @(posedge clk) begin
    for (int side = 0; side < NumSides; side++) begin
      for (int s = 0; s < NumStreams; s++) begin
        for (int qc = 0; qc < NumQc; qc++) begin
          if (!rst_n[side] || flush[side]) begin
            in_valid[side][s][qc] <= '0;
          end else begin
            if (in_ready[side][s][qc]) begin
              for (int lane = 0; lane < TxLanes; lane++) begin
                if (in_valid[side][s][qc][lane]) begin
                  expect_q[side][s][qc].push_back(in_msg[side][s][qc][lane]);
                  stamp_q[side][s][qc].push_back(cycle);
                  accepted[side][s][qc]++;
                end
              end
            end
            if (in_ready[side][s][qc] || in_valid[side][s][qc] == '0) begin
              logic [TxLanes-1:0] offer;
              offer = '0;
              if (gen_on[side][s][qc] && chance(gen_pct)) begin
                offer[0] = 1'b1;
                offer[1] = chance(gen_pct);
              end
              in_valid[side][s][qc] <= offer;
              for (int lane = 0; lane < TxLanes; lane++) begin
                in_msg[side][s][qc][lane] <= random_msg(s, qc);
              end
            end
          end
        end
      end
    end
  end

  // Deliveries are checked against the source side's FIFO.
  always @(posedge clk) begin
    for (int side = 0; side < NumSides; side++) begin
      for (int s = 0; s < NumStreams; s++) begin
        for (int qc = 0; qc < NumQc; qc++) begin
          logic [RxLanes-1:0] take;
          if (rst_n[side] && !flush[side]) begin
            for (int lane = 0; lane < RxLanes; lane++) begin
              if (out_valid[side][s][qc][lane] && out_ready[side][s][qc][lane]) begin
                txn_dat_t    got;
                txn_dat_t    want;
                int unsigned waited;
                got = out_msg[side][s][qc][lane];
                if (expect_q[1-side][s][qc].size() == 0) begin
                  $error("side %0d stream %0d class %0d: unexpected message %h", side, s, qc, got);
                  errors++;
                end else begin
                  want   = expect_q[1-side][s][qc].pop_front();
                  waited = cycle - stamp_q[1-side][s][qc][0];
                  if (!err_phase && latency == ShortLatency && waited < min_latency) begin
                    min_latency = waited;
                  end
                  void'(stamp_q[1-side][s][qc].pop_front());
                  if (qc < QcRdat) begin
                    want.data = '0;
                  end
                  if (got !== want) begin
                    $error("side %0d stream %0d class %0d: got %h want %h", side, s, qc, got.msg,
                           want.msg);
                    errors++;
                  end
                end
                delivered[1-side][s][qc]++;
                if (sat_measure) begin
                  sat_taken[side][qc]++;
                end
              end
            end
          end
          take = '0;
          if (!take_block[side][s][qc] && chance(take_pct)) begin
            take[0] = 1'b1;
            take[1] = (qc < QcRdat) && chance(take_pct);
          end
          out_ready[side][s][qc] <= take;
        end
      end
    end
  end

  // ===========================================================================
  // Ideal in-order channel standing in for link retry
  // ===========================================================================

  slots_t      chan_q    [NumSides][NumPlanes][$];
  int unsigned chan_due_q[NumSides][NumPlanes][$];

  always @(posedge clk) begin
    for (int side = 0; side < NumSides; side++) begin
      for (int p = 0; p < NumPlanes; p++) begin
        // transmit
        if (tx_valid[side][p] && tx_ready[side][p] && rst_n[side] && !flush[side]) begin
          logic has_data;
          has_data = 1'b0;
          chan_q[side][p].push_back(tx_slots[side][p]);
          chan_due_q[side][p].push_back(cycle + latency);
          for (int slot = 0; slot < NumHdrSlots; slot++) begin
            hdr_t hdr;
            hdr = tx_slots[side][p].hdr[slot];
            has_data |= hdr.has_data;
            if (hdr.mtype == MSG_CREDIT) begin
              crd_back[1-side][hdr.stream][QcReq] += int'(hdr.body.credit.req);
              crd_back[1-side][hdr.stream][QcSnp] += int'(hdr.body.credit.snp);
              crd_back[1-side][hdr.stream][QcRsp] += int'(hdr.body.credit.rsp);
              crd_back[1-side][hdr.stream][QcRdat] += int'(hdr.body.credit.rdat);
              crd_back[1-side][hdr.stream][QcWdat] += int'(hdr.body.credit.wdat);
            end else if (hdr.mtype != MSG_NONE && hdr.mtype != MSG_PLANE_DOWN) begin
              hdr_sent[side][hdr.stream][class_index(hdr.mtype)]++;
            end
          end
          if (sat_measure && has_data) begin
            sat_data[side][p]++;
          end
        end
        tx_ready[side][p]  <= chance(tx_pct) && chan_open[p];

        // deliver
        dlv_valid[side][p] <= 1'b0;
        if (chan_q[1-side][p].size() != 0 && chan_due_q[1-side][p][0] <= cycle) begin
          dlv_valid[side][p] <= 1'b1;
          dlv_slots[side][p] <= chan_q[1-side][p].pop_front();
          void'(chan_due_q[1-side][p].pop_front());
        end
      end
    end
    if (sat_measure) begin
      sat_cycles++;
    end
  end

  function automatic int unsigned class_index(msg_type_e mtype);
    unique case (mtype)
      MSG_RD_SHARED, MSG_RD_UNIQUE, MSG_UPGRADE:             return QcReq;
      MSG_SNP_SHARED, MSG_SNP_INV:                           return QcSnp;
      MSG_COMP_DATA, MSG_SNP_DATA:                           return QcRdat;
      MSG_WB_DATA:                                           return QcWdat;
      default:                                               return QcRsp;
    endcase
  endfunction

  // ===========================================================================
  // Plane-down reports
  // ===========================================================================

  always @(posedge clk) begin
    for (int side = 0; side < NumSides; side++) begin
      for (int p = 0; p < NumPlanes; p++) begin
        if (pdown_valid[side][p] && pdown_ready[side][p]) begin
          pdown_expect_q[side][p].push_back(pdown_body[side][p]);
          pdown_valid[side][p] <= 1'b0;
        end
        if (pdown_rx_valid[side][p]) begin
          if (pdown_expect_q[1-side][p].size() == 0) begin
            $error("side %0d plane %0d: unexpected plane-down report", side, p);
            errors++;
          end else if (pdown_rx[side][p] !== pdown_expect_q[1-side][p].pop_front()) begin
            $error("side %0d plane %0d: plane-down body differs", side, p);
            errors++;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Route model: map and stream holds
  // ===========================================================================

  // The model stands in for route, whose failover needs a link and a peer.
  // Streams move as soon as a plane goes down or comes back.
  logic [NumSides-1:0][NumStreams-1:0] model_map;

  always_comb begin
    for (int side = 0; side < NumSides; side++) begin
      route_plane[side] = model_map[side];
      for (int s = 0; s < NumStreams; s++) begin
        route_hold[side][s] = !plane_up[model_map[side][s]];
      end
    end
  end

  function automatic logic [NumStreams-1:0] map_for(logic [NumPlanes-1:0] up,
                                                    logic [NumStreams-1:0] keep);
    unique case (up)
      2'b11:   return 2'b10;
      2'b01:   return 2'b00;
      2'b10:   return 2'b11;
      default: return keep;
    endcase
  endfunction

  always @(posedge clk) begin
    for (int side = 0; side < NumSides; side++) begin
      if (!rst_n[side]) begin
        model_map[side] <= 2'b10;
      end else begin
        model_map[side] <= map_for(plane_up, model_map[side]);
      end
    end
  end

  // ===========================================================================
  // Checks that hold on every cycle
  // ===========================================================================

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $error("watchdog: %0d cycles", cycle);
      $display("FAIL pack: watchdog");
      $finish;
    end
    for (int side = 0; side < NumSides; side++) begin
      if (err_phase) begin
        // context of side 1's first error of each kind
        if (side == 1) begin
          for (int kind = 0; kind < 2; kind++) begin
            if (dut_err[side][kind] && !err_seen[side][kind]) begin
              crd_info_seen[kind] = dut_crd_info[side][kind];
            end
            if (dut_err[side][2+kind] && !err_seen[side][2+kind]) begin
              mtype_seen[kind] = dut_mtype[side][kind];
            end
          end
        end
        err_seen[side] |= dut_err[side];
      end else if (rst_n[side] && !flush[side] && dut_err[side] != '0) begin
        $error("side %0d: error flag %b", side, dut_err[side]);
        errors++;
      end
      if (!rst_n[side] && in_ready[side] != '0) begin
        $error("side %0d: a tracker port is ready in reset", side);
        errors++;
      end
    end
  end

  // ===========================================================================
  // Phase helpers
  // ===========================================================================

  task automatic clear_model();
    for (int s = 0; s < NumStreams; s++) begin
      for (int qc = 0; qc < NumQc; qc++) begin
        for (int other = 0; other < NumSides; other++) begin
          expect_q[other][s][qc].delete();
          stamp_q[other][s][qc].delete();
          hdr_sent[other][s][qc]  = 0;
          crd_back[other][s][qc]  = 0;
          delivered[other][s][qc] = 0;
          accepted[other][s][qc]  = 0;
        end
      end
    end
    for (int p = 0; p < NumPlanes; p++) begin
      for (int other = 0; other < NumSides; other++) begin
        chan_q[other][p].delete();
        chan_due_q[other][p].delete();
        pdown_expect_q[other][p].delete();
      end
    end
  endtask

  function automatic int unsigned in_flight();
    int unsigned total;
    total = 0;
    for (int side = 0; side < NumSides; side++) begin
      for (int s = 0; s < NumStreams; s++) begin
        for (int qc = 0; qc < NumQc; qc++) begin
          total += expect_q[side][s][qc].size();
        end
      end
      for (int p = 0; p < NumPlanes; p++) begin
        total += chan_q[side][p].size();
      end
    end
    return total;
  endfunction

  function automatic logic credits_home();
    for (int side = 0; side < NumSides; side++) begin
      for (int s = 0; s < NumStreams; s++) begin
        if (credit[side][s] != CrdMax || pending[side][s] != '0) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Stop the sources, open every sink, wait for the model to empty and for
  // every credit to come home, then check conservation.
  task automatic drain(string name);
    int unsigned waited;
    gen_on     = '0;
    take_block = '0;
    take_pct   = 100;
    tx_pct     = 100;
    waited     = 0;
    repeat (4) @(posedge clk);
    while ((in_flight() != 0 || in_valid != '0 || !credits_home()) && waited < DrainLimit) begin
      @(posedge clk);
      waited++;
    end
    repeat (latency + 8) @(posedge clk);
    if (waited >= DrainLimit) begin
      $error("%s: no quiescence after %0d cycles (%0d messages in flight)", name, waited,
             in_flight());
      errors++;
    end
    for (int side = 0; side < NumSides; side++) begin
      for (int s = 0; s < NumStreams; s++) begin
        for (int qc = 0; qc < NumQc; qc++) begin
          if (hdr_sent[side][s][qc] != accepted[side][s][qc] ||
              delivered[side][s][qc] != accepted[side][s][qc]) begin
            $error("%s: side %0d stream %0d class %0d accepted %0d sent %0d delivered %0d", name,
                   side, s, qc, accepted[side][s][qc], hdr_sent[side][s][qc],
                   delivered[side][s][qc]);
            errors++;
          end
          if (crd_back[side][s][qc] != int'(CrdMax[qc]) + hdr_sent[side][s][qc]) begin
            $error("%s: side %0d stream %0d class %0d credits returned %0d, expected %0d", name,
                   side, s, qc, crd_back[side][s][qc], int'(CrdMax[qc]) + hdr_sent[side][s][qc]);
            errors++;
          end
          if (credit[side][s][qc] != CrdMax[qc] || rx_count[side][s][qc] != '0) begin
            $error("%s: side %0d stream %0d class %0d credit %0d receive count %0d", name, side, s,
                   qc, credit[side][s][qc], rx_count[side][s][qc]);
            errors++;
          end
        end
      end
    end
    for (int side = 0; side < NumSides; side++) begin
      for (int p = 0; p < NumPlanes; p++) begin
        if (pdown_expect_q[side][p].size() != 0) begin
          $error("%s: side %0d plane %0d plane-down report not delivered", name, side, p);
          errors++;
        end
      end
    end
    $display("%s: quiescent after %0d cycles, cycle %0d", name, waited, cycle);
  endtask

  function automatic int unsigned total_accepted();
    int unsigned total;
    total = 0;
    for (int side = 0; side < NumSides; side++) begin
      for (int s = 0; s < NumStreams; s++) begin
        for (int qc = 0; qc < NumQc; qc++) begin
          total += accepted[side][s][qc];
        end
      end
    end
    return total;
  endfunction

  function automatic txn_msg_t msg_of(hdr_t hdr);
    txn_msg_t msg;
    msg.mtype = hdr.mtype;
    msg.body  = hdr.body.txn;
    return msg;
  endfunction

  function automatic slots_t snoop_flit(int unsigned stream);
    slots_t flit;
    flit = '0;
    for (int slot = 0; slot < NumHdrSlots; slot++) begin
      txn_dat_t msg;
      msg = random_msg(stream, QcSnp);
      flit.hdr[slot] = hdr_of(msg.msg, 1'(stream), 1'b0);
    end
    return flit;
  endfunction

  function automatic txn_dat_t kept_msg(hdr_t hdr);
    txn_dat_t msg;
    msg     = '0;
    msg.msg = msg_of(hdr);
    return msg;
  endfunction

  // Flits go straight into the channel from side 0 to side 1, and the
  // messages that side 1 must keep go into the model.
  task automatic error_cases();
    slots_t      flit;
    int unsigned flits;
    msg_type_e   clash_type;

    err_phase = 1'b1;
    err_seen = '0;

    // undefined type, and a second header with data (the first is kept)
    flit = '0;
    flit.hdr[0].mtype = msg_type_e'(5'd3);
    flit.hdr[1] = hdr_of(random_msg(0, QcRdat).msg, 1'b0, 1'b1);
    flit.hdr[2] = hdr_of(random_msg(0, QcRdat).msg, 1'b0, 1'b1);
    expect_q[0][0][QcRdat].push_back(kept_msg(flit.hdr[1]));
    stamp_q[0][0][QcRdat].push_back(cycle);
    chan_q[0][0].push_back(flit);
    chan_due_q[0][0].push_back(cycle);
    repeat (8) @(posedge clk);

    // a credit return above the queue size
    flit = '0;
    flit.hdr[0].mtype = MSG_CREDIT;
    flit.hdr[0].body.credit.req = 8'd1;
    chan_q[0][0].push_back(flit);
    chan_due_q[0][0].push_back(cycle);
    repeat (8) @(posedge clk);

    // one stream on both planes in one cycle, plane 0 kept
    flit = '0;
    flit.hdr[0] = hdr_of(random_msg(0, QcRsp).msg, 1'b0, 1'b0);
    expect_q[0][0][QcRsp].push_back(kept_msg(flit.hdr[0]));
    stamp_q[0][0][QcRsp].push_back(cycle);
    chan_q[0][0].push_back(flit);
    chan_due_q[0][0].push_back(cycle);
    flit.hdr[0] = hdr_of(random_msg(0, QcRsp).msg, 1'b0, 1'b0);
    clash_type = flit.hdr[0].mtype;
    chan_q[0][1].push_back(flit);
    chan_due_q[0][1].push_back(cycle);
    repeat (8) @(posedge clk);

    // snoops past the receive queue while its consumer waits, last flit lost
    take_block[1][0][QcSnp] = 1'b1;
    flits = int'(CrdMax[QcSnp]) / NumHdrSlots + 1;
    for (int unsigned index = 0; index < flits; index++) begin
      flit = snoop_flit(0);
      if (index + 1 < flits) begin
        for (int slot = 0; slot < NumHdrSlots; slot++) begin
          expect_q[0][0][QcSnp].push_back(kept_msg(flit.hdr[slot]));
          stamp_q[0][0][QcSnp].push_back(cycle);
        end
      end
      chan_q[0][0].push_back(flit);
      chan_due_q[0][0].push_back(cycle);
      @(posedge clk);
    end
    repeat (16) @(posedge clk);
    take_block[1][0][QcSnp] = 1'b0;
    repeat (64) @(posedge clk);

    err_phase = 1'b0;
    $display("errors: side 1 flags %b (clash, opcode, receive overflow, credit overflow)",
             err_seen[1]);
    if (err_seen[1] != 4'b1111) begin
      $error("errors: side 1 flags %b, expected 1111", err_seen[1]);
      errors++;
    end
    // ERR_CREDIT_OVF context: [2:0] class, [30] return; ERR_BAD_OPCODE type
    if (crd_info_seen[0] != '{plane: 1'b0, stream: 1'b0, mtype: 5'd0, ctx: {1'b0, 1'b1, 27'd0, CLS_REQ}} ||
        crd_info_seen[1] != '{plane: 1'b0, stream: 1'b0, mtype: 5'd0, ctx: {29'd0, CLS_SNP}} ||
        mtype_seen[0] != msg_type_e'(5'd3) || mtype_seen[1] != clash_type) begin
      $error("error context: return %h, receive %h, opcode type %0d, clash type %0d (expected %0d)",
             crd_info_seen[0], crd_info_seen[1], mtype_seen[0], mtype_seen[1], clash_type);
      errors++;
    end
    for (int qc = 0; qc < NumQc; qc++) begin
      if (expect_q[0][0][qc].size() != 0) begin
        $error("errors: %0d messages of class %0d not delivered", expect_q[0][0][qc].size(), qc);
        errors++;
      end
    end
  endtask

  task automatic random_traffic(int unsigned cycles, int unsigned gen, int unsigned take,
                                int unsigned tx);
    gen_on   = '1;
    gen_pct  = gen;
    take_pct = take;
    tx_pct   = tx;
    repeat (cycles) @(posedge clk);
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    int unsigned accepted_before;
    int unsigned blocked_req;
    int unsigned other_done;
    real         occupancy;

    cycle       = 0;
    errors      = 0;
    min_latency = Watchdog;
    err_phase   = 1'b0;
    err_seen    = '0;
    rst_n       = '1;
    flush       = '0;
    gen_on      = '0;
    take_block  = '0;
    gen_pct     = 0;
    take_pct    = 100;
    tx_pct      = 100;
    plane_up <= 2'b11;
    chan_open   = '1;
    latency     = ShortLatency;
    sat_measure = 1'b0;
    sat_cycles  = 0;
    pdown_valid = '0;
    pdown_body  = '0;
    clear_model();

    // Reset falls before the first clock edge, so flops that start at any
    // value are cleared before anything is sampled.
    #0.25 rst_n = '0;
    $display("credits: req %0d snp %0d rsp %0d rdat %0d wdat %0d", CrdMax[QcReq], CrdMax[QcSnp],
             CrdMax[QcRsp], CrdMax[QcRdat], CrdMax[QcWdat]);
    repeat (4) @(posedge clk);
    rst_n = '1;

    // random traffic with backpressure on every side
    random_traffic(3000, 60, 70, 80);
    drain("random");

    // requests blocked at the receiver, everything else flows
    take_block = '0;
    for (int s = 0; s < NumStreams; s++) begin
      take_block[1][s][QcReq] = 1'b1;
    end
    random_traffic(3000, 60, 80, 90);
    gen_on[0] = '0;
    repeat (2000) @(posedge clk);
    blocked_req = 0;
    other_done  = 1;
    for (int s = 0; s < NumStreams; s++) begin
      blocked_req += expect_q[0][s][QcReq].size();
      if (credit[0][s][QcReq] != '0) begin
        $error("independence: stream %0d request credits %0d, expected none left", s,
               credit[0][s][QcReq]);
        errors++;
      end
      for (int qc = 0; qc < NumQc; qc++) begin
        if (qc != QcReq && expect_q[0][s][qc].size() != 0) begin
          other_done = 0;
        end
      end
    end
    $display("independence: %0d requests held, other classes drained %0d", blocked_req, other_done);
    if (blocked_req < ReqCredits || other_done == 0) begin
      $error("independence: requests held %0d (want at least %0d), other classes drained %0d",
             blocked_req, ReqCredits, other_done);
      errors++;
    end
    drain("independence");

    // writeback lines held at the receiver: the pool takes exactly its
    // credits and the other classes, response data among them, still flow
    take_block = '0;
    for (int s = 0; s < NumStreams; s++) begin
      take_block[1][s][QcWdat] = 1'b1;
    end
    random_traffic(4000, 60, 80, 90);
    gen_on[0] = '0;
    repeat (2000) @(posedge clk);
    other_done = 1;
    for (int s = 0; s < NumStreams; s++) begin
      $display("writeback pool: stream %0d holds %0d lines, %0d credits left", s,
               rx_count[1][s][QcWdat], credit[0][s][QcWdat]);
      if (rx_count[1][s][QcWdat] != crd_cnt_t'(WdatCredits) || credit[0][s][QcWdat] != '0) begin
        $error("writeback pool: stream %0d holds %0d lines with %0d credits left, expected %0d and none",
               s, rx_count[1][s][QcWdat], credit[0][s][QcWdat], WdatCredits);
        errors++;
      end
      for (int qc = 0; qc < NumQc; qc++) begin
        if (qc != QcWdat && expect_q[0][s][qc].size() != 0) begin
          other_done = 0;
        end
      end
    end
    if (other_done == 0) begin
      $error("writeback pool: other classes did not drain while writeback lines were held");
      errors++;
    end
    drain("writeback pool");

    // read data held at the receiver: the same for the read data pool
    take_block = '0;
    for (int s = 0; s < NumStreams; s++) begin
      take_block[1][s][QcRdat] = 1'b1;
    end
    random_traffic(4000, 60, 80, 90);
    gen_on[0] = '0;
    repeat (2000) @(posedge clk);
    other_done = 1;
    for (int s = 0; s < NumStreams; s++) begin
      $display("read data pool: stream %0d holds %0d lines, %0d credits left", s,
               rx_count[1][s][QcRdat], credit[0][s][QcRdat]);
      if (rx_count[1][s][QcRdat] != crd_cnt_t'(RdatCredits) || credit[0][s][QcRdat] != '0) begin
        $error("read data pool: stream %0d holds %0d lines with %0d credits left, expected %0d and none",
               s, rx_count[1][s][QcRdat], credit[0][s][QcRdat], RdatCredits);
        errors++;
      end
      for (int qc = 0; qc < NumQc; qc++) begin
        if (qc != QcRdat && expect_q[0][s][qc].size() != 0) begin
          other_done = 0;
        end
      end
    end
    if (other_done == 0) begin
      $error("read data pool: other classes did not drain while read data was held");
      errors++;
    end
    drain("read data pool");

    // one plane up at a time, so route puts both streams on it, with
    // plane-down reports
    plane_up <= 2'b01;
    fork
      random_traffic(2000, 60, 75, 85);
      begin
        repeat (300) @(posedge clk);
        for (int side = 0; side < NumSides; side++) begin
          pdown_body[side][0].last_good <= seq_t'($urandom);
          pdown_body[side][0].plane <= 1'($urandom);
          pdown_valid[side][0] <= 1'b1;
        end
      end
    join
    drain("one plane");
    for (int side = 0; side < NumSides; side++) begin
      if (pdown_valid[side][0]) begin
        $error("plane-down report on side %0d not taken", side);
        errors++;
      end
    end
    plane_up <= 2'b10;
    random_traffic(1000, 60, 75, 85);
    drain("other plane");
    plane_up <= 2'b11;

    // saturation over the modeled round trip: data slot occupancy
    latency = LongLatency;
    random_traffic(SatWarmup, 100, 100, 100);
    sat_measure = 1'b1;
    repeat (SatWindow) @(posedge clk);
    sat_measure = 1'b0;
    for (int side = 0; side < NumSides; side++) begin
      $display(
          "delivery: side %0d per cycle, both streams: req %0.2f snp %0.2f rsp %0.2f rdat %0.2f wdat %0.2f",
          side, real'(sat_taken[side][QcReq]) / real'(sat_cycles),
          real'(sat_taken[side][QcSnp]) / real'(sat_cycles),
          real'(sat_taken[side][QcRsp]) / real'(sat_cycles),
          real'(sat_taken[side][QcRdat]) / real'(sat_cycles),
          real'(sat_taken[side][QcWdat]) / real'(sat_cycles));
    end
    for (int side = 0; side < NumSides; side++) begin
      for (int p = 0; p < NumPlanes; p++) begin
        occupancy = real'(sat_data[side][p]) / real'(sat_cycles);
        $display("occupancy: side %0d plane %0d data slots %0d of %0d cycles = %0.3f", side, p,
                 sat_data[side][p], sat_cycles, occupancy);
        if (occupancy < OccupancyTarget) begin
          $error("occupancy %0.3f below %0.2f", occupancy, OccupancyTarget);
          errors++;
        end
      end
    end
    drain("saturation");
    latency = ShortLatency;

    // Reset of side 0 in mid-traffic, side 1 flushed as on peer loss. Plane 1
    // takes no flit from the reset on and is down after it, so every initial
    // credit return must find its way onto plane 0. The flush ends two cycles
    // after the reset, once pack holds the new map, because a flit loaded for
    // plane 1 under the old map would never leave.
    fork
      random_traffic(2500, 60, 75, 85);
      begin
        repeat (400 + $urandom % 400) @(posedge clk);
        accepted_before = total_accepted();
        rst_n[0]  <= 1'b0;
        flush[1]  <= 1'b1;
        chan_open <= 2'b01;
        @(posedge clk);
        clear_model();
        repeat (3) @(posedge clk);
        clear_model();
        rst_n[0] <= 1'b1;
        plane_up <= 2'b01;
        repeat (2) @(posedge clk);
        flush[1] <= 1'b0;
        $display("reset: side 0 reset at cycle %0d after %0d messages", cycle, accepted_before);
        repeat (3) @(posedge clk);
        if (total_accepted() == 0) begin
          $error("reset: no message taken in the first cycle after reset");
          errors++;
        end
      end
    join
    drain("reset");
    plane_up  <= 2'b11;
    chan_open <= '1;
    repeat (8) @(posedge clk);

    // error cases at the end, since they leave credits unbalanced
    error_cases();

    $display(
        "latency: at least %0d cycles from pack input to unpack output over a %0d-cycle channel",
        min_latency, ShortLatency);
    if (errors == 0) begin
      $display("PASS pack");
    end else begin
      $display("FAIL pack: %0d errors", errors);
      $error("test failed");
    end
    $finish;
  end

endmodule
