// =============================================================================
// thc_csr_tb.sv : register block bench against the C header
// =============================================================================

`timescale 1ns / 1ps

module thc_csr_tb;
  import thc_pkg::*;

  import "DPI-C" function int thc_reg_count();
  import "DPI-C" function int thc_reg_offset(int i);
  import "DPI-C" function int thc_reg_reset(int i);
  import "DPI-C" function int thc_reg_access(int i);
  import "DPI-C" function int thc_reg_fields(int i);
  import "DPI-C" function int thc_ctrl_plane_en_mask();
  import "DPI-C" function int thc_int_err_mask();
  import "DPI-C" function int thc_off_int_status();
  import "DPI-C" function int thc_off_int_enable();
  import "DPI-C" function int thc_off_err_log();
  import "DPI-C" function int thc_off_err_ctx();
  import "DPI-C" function int thc_off_ctrl();
  import "DPI-C" function int thc_off_counter(int plane, int index);

  localparam int unsigned NumCounters = 7;
  localparam int unsigned AccessRo = 0;
  localparam int unsigned AccessRw = 1;

  // ===========================================================================
  // Clock, reset, DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                               psel = 1'b0;
  logic                               penable = 1'b0;
  logic                               pwrite = 1'b0;
  logic      [ApbAddrW-1:0]           paddr = '0;
  logic      [31:0]                   pwdata = '0;
  logic      [3:0]                    pstrb = '0;
  logic      [31:0]                   prdata;
  logic                               pready;
  logic                               pslverr;
  logic                               irq;
  logic      [NumPlanes-1:0]          plane_en;
  logic      [NumPlanes-1:0]          retrain;
  lane_vec_t [NumPlanes-1:0]          lane_en;
  logic      [15:0]                   cfg_window;
  logic      [7:0]                    cfg_threshold;
  logic      [15:0]                   cfg_check_len;
  logic      [19:0]                   cfg_snp_timeout;
  logic      [15:0]                   cfg_ack_timeout;
  logic      [7:0]                    cfg_replay_limit;
  logic      [7:0]                    cfg_undec_limit;
  logic      [31:0]                   cfg_peer_lost;
  logic      [23:0]                   cfg_recovery_tmo;
  logic      [NumStreams-1:0]         stream_plane = 2'b10;
  epoch_t                             epoch = '0;
  logic      [1:0]                    peer_state = '0;
  logic                               state_kept = 1'b0;
  logic                               cleanup = 1'b0;
  logic                               recovering = 1'b0;
  logic                               recovery_done = 1'b0;
  logic      [NumPlanes-1:0]          plane_up = '0;
  logic      [NumPlanes-1:0]          training = '0;
  logic      [NumPlanes-1:0]          peer_valid = '0;
  logic      [NumPlanes-1:0]          reversed = '0;
  logic      [NumPlanes-1:0]          llr_idle = '1;
  seq_t      [NumPlanes-1:0]          last_good = '{default: 8'hFF};
  lane_map_t [NumPlanes-1:0]          rx_map = '0;
  lane_map_t [NumPlanes-1:0]          tx_map = '0;
  lane_vec_t [NumPlanes-1:0]          lock_fail = '0;
  logic      [NumPlanes-1:0][NumCounters-1:0][1:0] cnt_event = '0;
  logic      [NumErrCodes-1:0]        err_valid = '0;
  err_info_t [NumErrCodes-1:0]        err_info = '0;

  thc_csr u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .psel_i            (psel),
      .penable_i         (penable),
      .pwrite_i          (pwrite),
      .paddr_i           (paddr),
      .pwdata_i          (pwdata),
      .pstrb_i           (pstrb),
      .pprot_i           (3'b000),
      .prdata_o          (prdata),
      .pready_o          (pready),
      .pslverr_o         (pslverr),
      .irq_o             (irq),
      .plane_en_o        (plane_en),
      .retrain_o         (retrain),
      .lane_en_o         (lane_en),
      .cfg_window_o      (cfg_window),
      .cfg_threshold_o   (cfg_threshold),
      .cfg_check_len_o   (cfg_check_len),
      .cfg_snp_timeout_o (cfg_snp_timeout),
      .cfg_ack_timeout_o (cfg_ack_timeout),
      .cfg_replay_limit_o(cfg_replay_limit),
      .cfg_undec_limit_o (cfg_undec_limit),
      .cfg_peer_lost_o   (cfg_peer_lost),
      .cfg_recovery_tmo_o(cfg_recovery_tmo),
      .stream_plane_i    (stream_plane),
      .epoch_i           (epoch),
      .peer_state_i      (peer_state),
      .state_kept_i      (state_kept),
      .cleanup_i         (cleanup),
      .recovering_i      (recovering),
      .recovery_done_i   (recovery_done),
      .plane_up_i        (plane_up),
      .training_i        (training),
      .peer_valid_i      (peer_valid),
      .reversed_i        (reversed),
      .llr_idle_i        (llr_idle),
      .last_good_i       (last_good),
      .rx_map_i          (rx_map),
      .tx_map_i          (tx_map),
      .lock_fail_i       (lock_fail),
      .cnt_tx_flit_i     ({cnt_event[1][0][0], cnt_event[0][0][0]}),
      .cnt_rx_flit_i     ({cnt_event[1][1][0], cnt_event[0][1][0]}),
      .cnt_replay_i      ({cnt_event[1][2][0], cnt_event[0][2][0]}),
      .cnt_nak_i         ({cnt_event[1][3][0], cnt_event[0][3][0]}),
      .cnt_corrected_i   ({cnt_event[1][4][0], cnt_event[0][4][0]}),
      .cnt_snp_retry_i   ({cnt_event[1][5], cnt_event[0][5]}),
      .cnt_stale_i       ({cnt_event[1][6], cnt_event[0][6]}),
      .err_valid_i       (err_valid),
      .err_info_i        (err_info)
  );

  // ===========================================================================
  // APB master
  // ===========================================================================

  int errors = 0;

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  task automatic apb(input logic write, input logic [ApbAddrW-1:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    int waits;
    @(posedge clk);
    #0.1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'b0000;
    @(posedge clk);
    #0.1;
    penable = 1'b1;
    #0.1;
    waits   = 0;
    while (!pready) begin
      @(posedge clk);
      #0.2;
      waits++;
      if (waits > 20) begin
        fail($sformatf("no pready at 0x%03h", addr));
        break;
      end
    end
    rdata  = prdata;
    slverr = pslverr;
    @(posedge clk);
    #0.1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic rd(input int addr, output logic [31:0] rdata);
    logic slverr;
    apb(1'b0, ApbAddrW'(addr), '0, 4'h0, rdata, slverr);
    if (slverr) fail($sformatf("slverr on read of mapped 0x%03h", addr));
  endtask

  task automatic wr(input int addr, input logic [31:0] wdata, input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic        slverr;
    apb(1'b1, ApbAddrW'(addr), wdata, strb, rdata, slverr);
    if (slverr) fail($sformatf("slverr on write of mapped 0x%03h", addr));
  endtask

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  function automatic bit mapped(int addr);
    for (int i = 0; i < thc_reg_count(); i++) begin
      if (thc_reg_offset(i) == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic check_resets();
    logic [31:0] value;
    for (int i = 0; i < thc_reg_count(); i++) begin
      rd(thc_reg_offset(i), value);
      if (value !== 32'(thc_reg_reset(i))) begin
        fail($sformatf("reset of 0x%03h: read %08h, header %08h", thc_reg_offset(i), value,
                       thc_reg_reset(i)));
      end
    end
  endtask

  task automatic check_rw();
    logic [31:0] value, expected, wdata, fields;
    logic [ 3:0] strb;
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < thc_reg_count(); i++) begin
        if (thc_reg_access(i) != AccessRw) continue;
        if (thc_reg_offset(i) == thc_off_int_enable()) continue;
        fields = 32'(thc_reg_fields(i));
        rd(thc_reg_offset(i), expected);
        wdata = $urandom();
        strb  = 4'($urandom());
        // zero values are outside the verified range of every counter limit
        if ((wdata & fields & strobe_mask(strb)) == 0) wdata |= 32'h1;
        wr(thc_reg_offset(i), wdata, strb);
        expected = (expected & ~strobe_mask(strb)) | (wdata & strobe_mask(strb));
        expected &= fields;
        rd(thc_reg_offset(i), value);
        if (value !== expected) begin
          fail($sformatf("RW 0x%03h: read %08h, expected %08h", thc_reg_offset(i), value,
                         expected));
        end
      end
    end
  endtask

  task automatic check_unmapped();
    logic [31:0] value;
    logic        slverr;
    int          addr;
    for (int n = 0; n < 200; n++) begin
      addr = $urandom_range(0, (1 << ApbAddrW) - 1);
      if (mapped(addr)) continue;
      apb(n[0], ApbAddrW'(addr), $urandom(), 4'hF, value, slverr);
      if (!slverr) fail($sformatf("no slverr at unmapped 0x%03h", addr));
      if (!n[0] && value !== '0) fail($sformatf("unmapped 0x%03h read %08h", addr, value));
    end
  endtask

  // counters against a bench count
  int unsigned expected_count[NumPlanes][NumCounters];

  task automatic check_counters();
    logic [31:0] value;
    for (int cycle = 0; cycle < 500; cycle++) begin
      @(posedge clk);
      #0.1;
      for (int p = 0; p < NumPlanes; p++) begin
        for (int c = 0; c < NumCounters; c++) begin
          cnt_event[p][c] = (c >= 5) ? 2'($urandom_range(0, 2)) : 2'($urandom_range(0, 2) == 0);
        end
      end
      @(posedge clk);
      #0.1;
      for (int p = 0; p < NumPlanes; p++) begin
        for (int c = 0; c < NumCounters; c++) begin
          expected_count[p][c] += cnt_event[p][c];
        end
      end
      cnt_event = '0;
    end
    for (int p = 0; p < NumPlanes; p++) begin
      for (int c = 0; c < NumCounters; c++) begin
        rd(thc_off_counter(p, c), value);
        if (value !== expected_count[p][c]) begin
          fail($sformatf("counter %0d of plane %0d: %0d, expected %0d", c, p, value,
                         expected_count[p][c]));
        end
      end
    end
  endtask

  // error log: first error, lowest code, MORE, clear
  task automatic pulse_errors(logic [NumErrCodes-1:0] codes, err_info_t info);
    @(posedge clk);
    #0.1;
    err_valid = codes;
    for (int c = 0; c < NumErrCodes; c++) err_info[c] = info ^ err_info_t'(c);
    @(posedge clk);
    #0.1;
    err_valid = '0;
  endtask

  task automatic check_error_log();
    logic [31:0] value, ctx;
    err_info_t info;
    int lowest;
    logic [NumErrCodes-1:0] codes;
    for (int round = 0; round < 30; round++) begin
      codes = NumErrCodes'($urandom()) & ~NumErrCodes'(1);
      if (codes == '0) codes = NumErrCodes'(1) << 5;
      info = err_info_t'({$urandom(), $urandom()});
      pulse_errors(codes, info);
      lowest = 0;
      for (int c = NumErrCodes - 1; c >= 1; c--) if (codes[c]) lowest = c;
      if ($urandom_range(0, 1)) pulse_errors(NumErrCodes'(1) << 3, info);
      rd(thc_off_err_log(), value);
      rd(thc_off_err_ctx(), ctx);
      info = info ^ err_info_t'(lowest);
      if (!value[0] || value[12:8] != 5'(lowest) || value[16] != info.plane ||
          value[20] != info.stream || value[28:24] != info.mtype || ctx != info.ctx) begin
        fail($sformatf("error log %08h ctx %08h after codes %b", value, ctx, codes));
      end
      wr(thc_off_err_log(), 32'h1);
      rd(thc_off_err_log(), value);
      if (value !== '0) fail($sformatf("error log not cleared: %08h", value));
    end
  endtask

  // interrupts: set, enable, irq, W1C
  task automatic check_interrupts();
    logic [31:0] value;
    logic [31:0] enable;
    wr(thc_off_int_status(), 32'hFFFF_FFFF);
    wr(thc_off_err_log(), 32'h1);
    pulse_errors(NumErrCodes'(1) << 7, '0);
    rd(thc_off_int_status(), value);
    if (value !== (32'h1 << 7)) fail($sformatf("int status %08h after code 7", value));
    if (irq) fail("irq with nothing enabled");
    enable = 32'(thc_int_err_mask());
    wr(thc_off_int_enable(), enable);
    @(posedge clk);
    if (!irq) fail("no irq with code 7 enabled");
    wr(thc_off_int_status(), 32'h1 << 7);
    @(posedge clk);
    if (irq) fail("irq after W1C");
    // a set in the clearing cycle wins
    err_valid[9] = 1'b1;
    wr(thc_off_int_status(), 32'h1 << 9);
    err_valid[9] = 1'b0;
    rd(thc_off_int_status(), value);
    if (!value[9]) fail("W1C in the cycle of a set cleared the bit");
    wr(thc_off_int_status(), 32'h1 << 9);
    rd(thc_off_int_status(), value);
    if (value[9]) fail("W1C did not clear bit 9");
    wr(thc_off_err_log(), 32'h1);
    plane_up[1] = 1'b1;
    repeat (2) @(posedge clk);
    rd(thc_off_int_status(), value);
    if (value !== (32'h1 << 17)) fail($sformatf("int status %08h after plane 1 up", value));
    wr(thc_off_int_status(), 32'h1 << 17);
    plane_up[1] = 1'b0;
    wr(thc_off_int_enable(), 32'h0);
    wr(thc_off_err_log(), 32'h1);
  endtask

  // retrain strobe and plane enable outputs
  task automatic check_ctrl();
    int retrain_seen = 0;
    fork
      repeat (12) begin
        @(posedge clk);
        if (retrain[1]) retrain_seen++;
      end
      wr(thc_off_ctrl(), 32'h0000_0023);
    join
    if (retrain_seen != 1) fail($sformatf("retrain pulse seen %0d times", retrain_seen));
    if (plane_en !== 2'b11) fail("plane enables changed by retrain write");
    wr(thc_off_ctrl(), 32'h0000_0001);
    if (plane_en !== 2'b01) fail("plane enable write not applied");
  endtask

  // reset in the middle of an access, then an access at once
  task automatic check_reset_timing();
    logic [31:0] value;
    int          low_cycles;
    @(posedge clk);
    #0.1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = ApbAddrW'(thc_reg_offset(0));
    rst_n   = 1'b0;
    @(posedge clk);
    #0.1;
    penable = 1'b1;
    repeat (3) @(posedge clk);
    if (pready) fail("pready during reset");
    #0.1;
    rst_n = 1'b1;
    low_cycles = 0;
    while (!pready) begin
      @(posedge clk);
      #0.1;
      low_cycles++;
    end
    if (low_cycles != 1) fail($sformatf("pready low for %0d cycles after reset", low_cycles));
    if (prdata !== 32'(thc_reg_reset(0))) fail($sformatf("first read after reset %08h", prdata));
    @(posedge clk);
    #0.1;
    psel    = 1'b0;
    penable = 1'b0;
    for (int p = 0; p < NumPlanes; p++) for (int c = 0; c < NumCounters; c++) expected_count[p][c] = 0;
    rd(thc_reg_offset(2), value);
    if (value !== 32'(thc_reg_reset(2))) fail("CTRL not back to its reset value");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin : main
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    check_resets();
    check_rw();
    check_unmapped();
    check_counters();
    check_error_log();
    check_interrupts();
    check_ctrl();
    check_reset_timing();
    check_resets();
    if (errors == 0) $display("PASS csr");
    else $display("FAIL csr: %0d errors", errors);
    $finish;
  end

  initial begin : watchdog
    #2000000;
    $error("watchdog: run did not finish");
    $display("FAIL csr: watchdog");
    $finish;
  end

endmodule
