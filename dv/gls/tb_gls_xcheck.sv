// =============================================================================
// tb_gls_xcheck.sv : control outputs known after reset
// =============================================================================

module tb_gls_xcheck
  import thc_pkg::*;
#(
    localparam int unsigned ControlW = ReqLanes + SnpLanes + RspLanes + DatLanes + 4 * CrdW + 3
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic      [ ControlW-1:0] control_i,
    input phy_word_t [NumPlanes-1:0] phy_tx_i
);

  longint unsigned checked = 0;
  longint unsigned failed  = 0;
  bit              reported_phy;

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
