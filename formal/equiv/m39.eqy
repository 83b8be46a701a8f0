# =============================================================================
# m39.eqy : thc_llr_tsrc against its m39 reset-value mutant
# =============================================================================

# Both sides start from their own reset state, taken by a one-cycle reset
# simulation, because the two differ only in the reset value of last_q. The
# prefetch RAM has no reset, so its cells start at zero on both sides alike,
# as do undefined values after mapping.
#
# The unit is proved with 32 slot bits instead of 952, because the full
# prefetch RAM keeps the solver from finishing within the time of make
# formal. last_q reaches only the header bits below 25 and the last flag.
# Every slot bit from 25 up passes from the replay RAM to the output in the
# same way, under the same control, so the narrow unit stands for the full
# one. The plane parameter only sets a constant header bit, and plane 0 is
# proved.

[gold]
read_slang -DTHC_NO_ASSERT -f gold.f --top thc_llr_tsrc -G SlotW=32
prep -flatten -top thc_llr_tsrc
memory_map
opt_clean
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w
techmap
setundef -zero -init
opt -fast

[gate]
read_slang -DTHC_NO_ASSERT -f gate.f --top thc_llr_tsrc -G SlotW=32
prep -flatten -top thc_llr_tsrc
memory_map
opt_clean
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w
techmap
setundef -zero -init
opt -fast

# top-level ports only, so every register stays inside one partition
[match thc_llr_tsrc]
final-gold-match clk_i
final-gold-match rst_ni
final-gold-match tunnel_valid_i
final-gold-match tunnel_from_i
final-gold-match next_seq_i
final-gold-match ram_free_i
final-gold-match ram_rdata_i
final-gold-match out_ready_i
final-gold-match busy_o
final-gold-match ram_read_o
final-gold-match ram_addr_o
final-gold-match out_valid_o
final-gold-match out_slots_o
final-gold-match done_o
final-gold-match high_o
gold-nomatch *
gate-nomatch *

# each output in a partition of its own, all of its bits together
[collect thc_llr_tsrc]
group busy_o
group ram_read_o
group ram_addr_o
group out_valid_o
group out_slots_o
group done_o
group high_o

[strategy pdr]
use sby
engine abc pdr
xprop off
