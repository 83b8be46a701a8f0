# =============================================================================
# m36.eqy : thc_route against its m36 reset-value mutant
# =============================================================================

# Both sides start from their own reset state, taken by a one-cycle reset
# simulation, because the two differ only in the reset value of peer_g_q.
# Undefined values are set to zero on both sides alike after mapping.

[gold]
read_slang -DTHC_NO_ASSERT -f gold.f --top thc_route
prep -flatten -top thc_route
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w
techmap
setundef -zero
opt -fast

[gate]
read_slang -DTHC_NO_ASSERT -f gate.f --top thc_route
prep -flatten -top thc_route
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w
techmap
setundef -zero
opt -fast

# Every other net is matched by name. The reported last good numbers and
# their valid bits stay inside one partition, because the mutant's value of
# peer_g_q is read only while peer_g_valid_q is set.
[match thc_route]
gold-nomatch peer_g_q*
gold-nomatch peer_g_d*
gold-nomatch peer_g_valid_*
gate-nomatch peer_g_q*
gate-nomatch peer_g_d*
gate-nomatch peer_g_valid_*

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
xprop off
