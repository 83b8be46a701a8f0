// =============================================================================
// tb_gls_xcheck.sv : control outputs known after reset
// =============================================================================

module tb_gls_xcheck
  import thc_pkg::*;
#(
    localparam int unsigned ControlW = ReqLanes + SnpLanes + RspLanes + DatLanes + 4 * CrdW + 3,
    localparam int unsigned ValidW   = ReqLanes + SnpLanes + RspLanes + DatLanes,
    localparam int unsigned PayloadW = (ReqLanes + SnpLanes + RspLanes) * $bits(fab_msg_t)
                                     + DatLanes * $bits(fab_dat_t)
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic      [ ControlW-1:0] control_i,
    input phy_word_t [NumPlanes-1:0] phy_tx_i,
    input phy_word_t [NumPlanes-1:0] phy_rx_i,
    input logic      [   ValidW-1:0] d2b_valid_i,
    input logic      [ PayloadW-1:0] d2b_payload_i,
    input logic      [   4*CrdW-1:0] b2d_crd_i
);

  longint unsigned checked = 0;
  longint unsigned failed  = 0;
  bit              reported_phy;

  // Inputs are reported, not failed: an idle payload may be unknown by the
  // interface, and the first one seen tells where an unknown output came from.
  longint unsigned first_unknown[5] = '{default: 0};
  string           input_name[5] = '{"phy_tx_o", "phy_rx_i", "d2b valids", "d2b payload",
                                     "b2d credits"};

  function automatic int unsigned unknown_bits(logic [$bits(phy_tx_i)-1:0] bits);
    int unsigned count = 0;
    foreach (bits[i]) begin
      if ($isunknown(bits[i])) count++;
    end
    return count;
  endfunction

  // Every posedge with the reset input high counts, from its first release
  // to the end of the run.
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1) begin
      checked++;
      if ($isunknown(control_i)) begin
        failed++;
        if (failed <= 10) begin
          $error("gls: control output unknown after reset in %m: %b", control_i);
        end
      end
      for (int group = 0; group < 5; group++) begin
        bit unknown;
        case (group)
          0:       unknown = $isunknown(phy_tx_i);
          1:       unknown = $isunknown(phy_rx_i);
          2:       unknown = $isunknown(d2b_valid_i);
          3:       unknown = $isunknown(d2b_payload_i);
          default: unknown = $isunknown(b2d_crd_i);
        endcase
        if (unknown && first_unknown[group] == 0) begin
          first_unknown[group] = checked;
          $display("gls: %m %s first unknown %0d cycles out of reset", input_name[group],
                   checked);
        end
      end
      if (!reported_phy) begin
        reported_phy = 1'b1;
        $display("gls: %m phy_tx_o unknown bits at the first cycle out of reset: %0d",
                 unknown_bits(phy_tx_i));
      end
    end
  end

  final begin
    if (checked == 0) begin
      $error("gls: %m never left reset, control outputs not checked");
      $display("FAIL gls xcheck %m: no cycle out of reset");
    end else if (failed != 0) begin
      $display("FAIL gls xcheck %m: %0d of %0d cycles with an unknown control output", failed,
               checked);
    end else begin
      $display("PASS gls xcheck %m: %0d cycles out of reset, control outputs known", checked);
    end
  end

endmodule
