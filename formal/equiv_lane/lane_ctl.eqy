# =============================================================================
# lane_ctl.eqy : lane control against its go_seq_q reset mutant
# =============================================================================

# Both sides start from their own reset state, taken by a one-cycle reset
# simulation, because the two differ only in the reset value of go_seq_q.
# Undefined values (out-of-range selects, don't-care defaults) are set to zero
# on both sides alike after mapping, so they cannot differ between the two.

[gold]
read_slang -DTHC_NO_ASSERT -I gold gold/thc_pkg.sv gold/thc_lane_pkg.sv gold/thc_lane_ctl.sv --top thc_lane_ctl
prep -top thc_lane_ctl
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w
techmap
setundef -zero
opt -fast

[gate]
read_slang -DTHC_NO_ASSERT -I gate gate/thc_pkg.sv gate/thc_lane_pkg.sv gate/thc_lane_ctl.sv --top thc_lane_ctl
prep -top thc_lane_ctl
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w
techmap
setundef -zero
opt -fast

# ports only, so the registers stay inside one partition
[match thc_lane_ctl]
final-gold-match *_i
final-gold-match *_o
gold-nomatch *
gate-nomatch *

# every output in one partition, proved together
[collect thc_lane_ctl]
group *_o

[strategy pdr]
use sby
engine abc pdr
xprop off
