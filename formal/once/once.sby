[tasks]
link_window induct_task split_task
link_out    induct_task split_task
link_rows   induct_task split_task
link_die    induct_task split_task
link_grant  induct_task split_task
counts      induct_task split_task
epoch       induct_task
tags        induct_task split_task
wait        pdr_task
wait_reach
wait_ack_reach
cover

[options]
pdr_task: mode prove
pdr_task: timeout 1200
induct_task: mode prove
link_window: depth 1
link_out: depth 1
link_rows: depth 1
link_die: depth 1
link_grant: depth 1
counts: depth 2
epoch: depth 2
tags: depth 1
cover: mode cover
cover: depth 40
wait_reach: mode bmc
wait_reach: depth 40
wait_reach: vcd_sim on
wait_ack_reach: mode bmc
wait_ack_reach: depth 40
wait_ack_reach: vcd_sim on

[engines]
pdr_task: abc pdr
link_window: smtbmc bitwuzla
link_out: smtbmc yices
link_rows: smtbmc yices
link_die: smtbmc bitwuzla
link_grant: smtbmc bitwuzla
counts: smtbmc bitwuzla
epoch: smtbmc yices
tags: smtbmc bitwuzla
cover: smtbmc yices
wait_reach: abc bmc3
wait_ack_reach: abc bmc3

[script]
# One property group per prove task, the cover task keeps them all. The
# link group is proved in five tasks, each asserting its part and holding
# the rest from the cycle before. The epoch group is proved in two steps:
# counts proves the counter invariants and epoch takes them as given.
link_out: read_slang -DFORMAL -DTHC_ONCE_WINDOW_GIVEN=1 -DTHC_ONCE_ROWS_PROVE=16'h0000 -DTHC_NO_ASSERT -DTHC_ONCE_CHECK_ONCE=0 -DTHC_ONCE_CHECK_LINK=1 -DTHC_ONCE_CHECK_EPOCH=0 -DTHC_ONCE_CHECK_WAIT=0 -DTHC_ONCE_ASSUME_REST=0 -DTHC_ONCE_TAG_W=3 -DTHC_ONCE_WATCH_ONE=1 -DTHC_ONCE_WATCH=thc_once_formal.watch_i -DTHC_ONCE_LINK_BOUND=2 -DTHC_ONCE_PEER_BOUND=2 -DTHC_ONCE_DIE_BOUND=2 -DTHC_ONCE_RESTART_LATE=0 -I common thc_pkg.sv thc_ram_1r1w.sv thc_txn_pkg.sv thc_fab_port_queue.sv thc_fab_port_lines.sv thc_out_trk_pkg.sv thc_out_trk_free.sv thc_out_trk_open.sv thc_out_trk_ack.sv thc_out_trk_intake.sv thc_out_trk_bank.sv thc_out_trk.sv thc_once_check.sv thc_once_bind.sv thc_once_inv_rows.sv thc_once_inv_rows_bind.sv thc_once_window.sv thc_once_window_bind.sv thc_once_formal.sv --top thc_once_formal
link_window: read_slang -DFORMAL -DTHC_ONCE_ROWS_PROVE=16'h0000 -DTHC_ONCE_HELD_REST=1 -DTHC_NO_ASSERT -DTHC_ONCE_CHECK_ONCE=0 -DTHC_ONCE_CHECK_LINK=0 -DTHC_ONCE_CHECK_EPOCH=0 -DTHC_ONCE_CHECK_WAIT=0 -DTHC_ONCE_ASSUME_REST=1 -DTHC_ONCE_TAG_W=3 -DTHC_ONCE_WATCH_ONE=1 -DTHC_ONCE_WATCH=thc_once_formal.watch_i -DTHC_ONCE_LINK_BOUND=2 -DTHC_ONCE_PEER_BOUND=2 -DTHC_ONCE_DIE_BOUND=2 -DTHC_ONCE_RESTART_LATE=0 -I common thc_pkg.sv thc_ram_1r1w.sv thc_txn_pkg.sv thc_fab_port_queue.sv thc_fab_port_lines.sv thc_out_trk_pkg.sv thc_out_trk_free.sv thc_out_trk_open.sv thc_out_trk_ack.sv thc_out_trk_intake.sv thc_out_trk_bank.sv thc_out_trk.sv thc_once_check.sv thc_once_bind.sv thc_once_inv_rows.sv thc_once_inv_rows_bind.sv thc_once_window.sv thc_once_window_bind.sv thc_once_formal.sv --top thc_once_formal
link_rows: read_slang -DFORMAL -DTHC_ONCE_WINDOW_GIVEN=1 -DTHC_ONCE_ROWS_PROVE=16'hC1FF -DTHC_ONCE_HELD_REST=1 -DTHC_NO_ASSERT -DTHC_ONCE_CHECK_ONCE=0 -DTHC_ONCE_CHECK_LINK=0 -DTHC_ONCE_CHECK_EPOCH=0 -DTHC_ONCE_CHECK_WAIT=0 -DTHC_ONCE_ASSUME_REST=1 -DTHC_ONCE_TAG_W=3 -DTHC_ONCE_WATCH_ONE=1 -DTHC_ONCE_WATCH=thc_once_formal.watch_i -DTHC_ONCE_LINK_BOUND=2 -DTHC_ONCE_PEER_BOUND=2 -DTHC_ONCE_DIE_BOUND=2 -DTHC_ONCE_RESTART_LATE=0 -I common thc_pkg.sv thc_ram_1r1w.sv thc_txn_pkg.sv thc_fab_port_queue.sv thc_fab_port_lines.sv thc_out_trk_pkg.sv thc_out_trk_free.sv thc_out_trk_open.sv thc_out_trk_ack.sv thc_out_trk_intake.sv thc_out_trk_bank.sv thc_out_trk.sv thc_once_check.sv thc_once_bind.sv thc_once_inv_rows.sv thc_once_inv_rows_bind.sv thc_once_window.sv thc_once_window_bind.sv thc_once_formal.sv --top thc_once_formal
link_die: read_slang -DFORMAL -DTHC_ONCE_ROWS_PROVE=16'h3C00 -DTHC_ONCE_WINDOW_GIVEN=1 -DTHC_ONCE_HELD_REST=1 -DTHC_NO_ASSERT -DTHC_ONCE_CHECK_ONCE=0 -DTHC_ONCE_CHECK_LINK=0 -DTHC_ONCE_CHECK_EPOCH=0 -DTHC_ONCE_CHECK_WAIT=0 -DTHC_ONCE_ASSUME_REST=1 -DTHC_ONCE_TAG_W=3 -DTHC_ONCE_WATCH_ONE=1 -DTHC_ONCE_WATCH=thc_once_formal.watch_i -DTHC_ONCE_LINK_BOUND=2 -DTHC_ONCE_PEER_BOUND=2 -DTHC_ONCE_DIE_BOUND=2 -DTHC_ONCE_RESTART_LATE=0 -I common thc_pkg.sv thc_ram_1r1w.sv thc_txn_pkg.sv thc_fab_port_queue.sv thc_fab_port_lines.sv thc_out_trk_pkg.sv thc_out_trk_free.sv thc_out_trk_open.sv thc_out_trk_ack.sv thc_out_trk_intake.sv thc_out_trk_bank.sv thc_out_trk.sv thc_once_check.sv thc_once_bind.sv thc_once_inv_rows.sv thc_once_inv_rows_bind.sv thc_once_window.sv thc_once_window_bind.sv thc_once_formal.sv --top thc_once_formal
link_grant: read_slang -DFORMAL -DTHC_ONCE_ROWS_PROVE=16'h0200 -DTHC_ONCE_WINDOW_GIVEN=1 -DTHC_ONCE_HELD_REST=1 -DTHC_NO_ASSERT -DTHC_ONCE_CHECK_ONCE=0 -DTHC_ONCE_CHECK_LINK=0 -DTHC_ONCE_CHECK_EPOCH=0 -DTHC_ONCE_CHECK_WAIT=0 -DTHC_ONCE_ASSUME_REST=1 -DTHC_ONCE_TAG_W=3 -DTHC_ONCE_WATCH_ONE=1 -DTHC_ONCE_WATCH=thc_once_formal.watch_i -DTHC_ONCE_LINK_BOUND=2 -DTHC_ONCE_PEER_BOUND=2 -DTHC_ONCE_DIE_BOUND=2 -DTHC_ONCE_RESTART_LATE=0 -I common thc_pkg.sv thc_ram_1r1w.sv thc_txn_pkg.sv thc_fab_port_queue.sv thc_fab_port_lines.sv thc_out_trk_pkg.sv thc_out_trk_free.sv thc_out_trk_open.sv thc_out_trk_ack.sv thc_out_trk_intake.sv thc_out_trk_bank.sv thc_out_trk.sv thc_once_check.sv thc_once_bind.sv thc_once_inv_rows.sv thc_once_inv_rows_bind.sv thc_once_window.sv thc_once_window_bind.sv thc_once_formal.sv --top thc_once_formal
counts: read_slang -DFORMAL -DTHC_NO_ASSERT -DTHC_ONCE_CHECK_ONCE=0 -DTHC_ONCE_CHECK_LINK=0 -DTHC_ONCE_CHECK_EPOCH=0 -DTHC_ONCE_CHECK_WAIT=0 -DTHC_ONCE_ASSUME_REST=0 -DTHC_ONCE_TAG_W=3 -DTHC_ONCE_WATCH_ONE=1 -DTHC_ONCE_WATCH=thc_once_formal.watch_i -DTHC_ONCE_LINK_BOUND=2 -DTHC_ONCE_PEER_BOUND=2 -DTHC_ONCE_DIE_BOUND=2 -DTHC_ONCE_RESTART_LATE=0 -I common thc_pkg.sv thc_ram_1r1w.sv thc_txn_pkg.sv thc_fab_port_queue.sv thc_fab_port_lines.sv thc_out_trk_pkg.sv thc_out_trk_free.sv thc_out_trk_open.sv thc_out_trk_ack.sv thc_out_trk_intake.sv thc_out_trk_bank.sv thc_out_trk.sv thc_once_check.sv thc_once_bind.sv thc_once_inv_rows.sv thc_once_inv_rows_bind.sv thc_once_inv_epoch.sv thc_once_inv_epoch_bind.sv thc_once_formal.sv --top thc_once_formal
epoch: read_slang -DFORMAL -DTHC_NO_ASSERT -DTHC_ONCE_CHECK_ONCE=0 -DTHC_ONCE_CHECK_LINK=0 -DTHC_ONCE_CHECK_EPOCH=1 -DTHC_ONCE_EPOCH_GIVEN=1 -DTHC_ONCE_CHECK_WAIT=0 -DTHC_ONCE_ASSUME_REST=0 -DTHC_ONCE_TAG_W=3 -DTHC_ONCE_WATCH_ONE=1 -DTHC_ONCE_WATCH=thc_once_formal.watch_i -DTHC_ONCE_LINK_BOUND=2 -DTHC_ONCE_PEER_BOUND=2 -DTHC_ONCE_DIE_BOUND=2 -DTHC_ONCE_RESTART_LATE=0 -I common thc_pkg.sv thc_ram_1r1w.sv thc_txn_pkg.sv thc_fab_port_queue.sv thc_fab_port_lines.sv thc_out_trk_pkg.sv thc_out_trk_free.sv thc_out_trk_open.sv thc_out_trk_ack.sv thc_out_trk_intake.sv thc_out_trk_bank.sv thc_out_trk.sv thc_once_check.sv thc_once_bind.sv thc_once_inv_epoch.sv thc_once_inv_epoch_bind.sv thc_once_formal.sv --top thc_once_formal
tags: read_slang -DFORMAL -DTHC_ONCE_WINDOW_GIVEN=1 -DTHC_ONCE_ROWS_GIVEN=1 -DTHC_NO_ASSERT -DTHC_ONCE_CHECK_ONCE=1 -DTHC_ONCE_CHECK_LINK=0 -DTHC_ONCE_CHECK_EPOCH=0 -DTHC_ONCE_CHECK_WAIT=0 -DTHC_ONCE_ASSUME_REST=1 -DTHC_ONCE_TAG_W=3 -DTHC_ONCE_WATCH_ONE=1 -DTHC_ONCE_WATCH=thc_once_formal.watch_i -DTHC_ONCE_LINK_BOUND=2 -DTHC_ONCE_PEER_BOUND=2 -DTHC_ONCE_DIE_BOUND=2 -DTHC_ONCE_RESTART_LATE=0 -I common thc_pkg.sv thc_ram_1r1w.sv thc_txn_pkg.sv thc_fab_port_queue.sv thc_fab_port_lines.sv thc_out_trk_pkg.sv thc_out_trk_free.sv thc_out_trk_open.sv thc_out_trk_ack.sv thc_out_trk_intake.sv thc_out_trk_bank.sv thc_out_trk.sv thc_once_check.sv thc_once_bind.sv thc_once_inv_rows.sv thc_once_inv_rows_bind.sv thc_once_inv_tags.sv thc_once_inv_tags_bind.sv thc_once_window.sv thc_once_window_bind.sv thc_once_formal.sv --top thc_once_formal
wait: read_slang -DFORMAL -DTHC_ONCE_WINDOW_GIVEN=1 -DTHC_ONCE_TIMED -DTHC_ONCE_TAGS_GIVEN=1 -DTHC_NO_ASSERT -DTHC_ONCE_CHECK_ONCE=0 -DTHC_ONCE_CHECK_LINK=0 -DTHC_ONCE_CHECK_EPOCH=0 -DTHC_ONCE_CHECK_WAIT=1 -DTHC_ONCE_ASSUME_REST=1 -DTHC_ONCE_TAG_W=3 -DTHC_ONCE_WATCH_ONE=1 -DTHC_ONCE_WATCH=thc_once_formal.watch_i -DTHC_ONCE_LINK_BOUND=2 -DTHC_ONCE_PEER_BOUND=2 -DTHC_ONCE_DIE_BOUND=2 -DTHC_ONCE_RESTART_LATE=0 -I common thc_pkg.sv thc_ram_1r1w.sv thc_txn_pkg.sv thc_fab_port_queue.sv thc_fab_port_lines.sv thc_out_trk_pkg.sv thc_out_trk_free.sv thc_out_trk_open.sv thc_out_trk_ack.sv thc_out_trk_intake.sv thc_out_trk_bank.sv thc_out_trk.sv thc_once_check.sv thc_once_bind.sv thc_once_inv_tags.sv thc_once_inv_tags_bind.sv thc_once_window.sv thc_once_window_bind.sv thc_once_formal.sv --top thc_once_formal
wait_reach: read_slang -DFORMAL -DTHC_ONCE_WINDOW_GIVEN=1 -DTHC_ONCE_TIMED -DTHC_ONCE_REACH -DTHC_ONCE_TAGS_GIVEN=1 -DTHC_NO_ASSERT -DTHC_ONCE_CHECK_ONCE=0 -DTHC_ONCE_CHECK_LINK=0 -DTHC_ONCE_CHECK_EPOCH=0 -DTHC_ONCE_CHECK_WAIT=0 -DTHC_ONCE_ASSUME_REST=1 -DTHC_ONCE_TAG_W=3 -DTHC_ONCE_WATCH_ONE=1 -DTHC_ONCE_WATCH=thc_once_formal.watch_i -DTHC_ONCE_LINK_BOUND=2 -DTHC_ONCE_PEER_BOUND=2 -DTHC_ONCE_DIE_BOUND=2 -DTHC_ONCE_RESTART_LATE=0 -I common thc_pkg.sv thc_ram_1r1w.sv thc_txn_pkg.sv thc_fab_port_queue.sv thc_fab_port_lines.sv thc_out_trk_pkg.sv thc_out_trk_free.sv thc_out_trk_open.sv thc_out_trk_ack.sv thc_out_trk_intake.sv thc_out_trk_bank.sv thc_out_trk.sv thc_once_check.sv thc_once_bind.sv thc_once_inv_tags.sv thc_once_inv_tags_bind.sv thc_once_window.sv thc_once_window_bind.sv thc_once_formal.sv --top thc_once_formal
wait_ack_reach: read_slang -DFORMAL -DTHC_ONCE_WINDOW_GIVEN=1 -DTHC_ONCE_TIMED -DTHC_ONCE_REACH_ACK -DTHC_ONCE_TAGS_GIVEN=1 -DTHC_NO_ASSERT -DTHC_ONCE_CHECK_ONCE=0 -DTHC_ONCE_CHECK_LINK=0 -DTHC_ONCE_CHECK_EPOCH=0 -DTHC_ONCE_CHECK_WAIT=0 -DTHC_ONCE_ASSUME_REST=1 -DTHC_ONCE_TAG_W=3 -DTHC_ONCE_WATCH_ONE=1 -DTHC_ONCE_WATCH=thc_once_formal.watch_i -DTHC_ONCE_LINK_BOUND=2 -DTHC_ONCE_PEER_BOUND=2 -DTHC_ONCE_DIE_BOUND=2 -DTHC_ONCE_RESTART_LATE=0 -I common thc_pkg.sv thc_ram_1r1w.sv thc_txn_pkg.sv thc_fab_port_queue.sv thc_fab_port_lines.sv thc_out_trk_pkg.sv thc_out_trk_free.sv thc_out_trk_open.sv thc_out_trk_ack.sv thc_out_trk_intake.sv thc_out_trk_bank.sv thc_out_trk.sv thc_once_check.sv thc_once_bind.sv thc_once_inv_tags.sv thc_once_inv_tags_bind.sv thc_once_window.sv thc_once_window_bind.sv thc_once_formal.sv --top thc_once_formal
cover: read_slang -DFORMAL -DTHC_NO_ASSERT -DTHC_ONCE_TAG_W=3 -DTHC_ONCE_WATCH_ONE=1 -DTHC_ONCE_WATCH=thc_once_formal.watch_i -DTHC_ONCE_LINK_BOUND=2 -DTHC_ONCE_PEER_BOUND=2 -DTHC_ONCE_DIE_BOUND=2 -DTHC_ONCE_RESTART_LATE=0 -I common thc_pkg.sv thc_ram_1r1w.sv thc_txn_pkg.sv thc_fab_port_queue.sv thc_fab_port_lines.sv thc_out_trk_pkg.sv thc_out_trk_free.sv thc_out_trk_open.sv thc_out_trk_ack.sv thc_out_trk_intake.sv thc_out_trk_bank.sv thc_out_trk.sv thc_once_check.sv thc_once_bind.sv thc_once_formal.sv --top thc_once_formal
prep -flatten -top thc_once_formal
pdr_task: chformal -cover -remove
wait_reach: chformal -cover -remove
wait_ack_reach: chformal -cover -remove
induct_task: chformal -cover -remove
# The epoch invariants need only the free-row part of the row invariants.
counts: chformal -remove thc_once_formal/u_out_trk.u_once_inv_rows.inv_* thc_once_formal/u_out_trk.u_once_inv_rows.inv_rows_* %d thc_once_formal/u_out_trk.u_once_inv_rows.inv_alloc_free %d
memory_map
opt -fast
# Line data shares its registers with the header fields, so the registers
# are split by bit and the unused data bits drop out.
splitcells
opt -fast
opt_clean
# The induction reads every register bit, so the write muxes of the queues
# are taken apart to the bit and the line data falls away with them.
split_task: bmuxmap
split_task: demuxmap
split_task: simplemap t:$bwmux
split_task: opt_clean
split_task: splitcells
split_task: opt_clean
split_task: splitcells
split_task: opt_clean
split_task: splitcells
split_task: opt_clean

[files]
common/thc_assert.svh ../../rtl/common/thc_assert.svh
thc_pkg.sv ../../build/once/src/thc_pkg.sv
../../rtl/common/thc_ram_1r1w.sv
../../rtl/txn/thc_txn_pkg.sv
../../rtl/txn/thc_fab_port_queue.sv
../../rtl/txn/thc_fab_port_lines.sv
../../rtl/txn/thc_out_trk_pkg.sv
../../rtl/txn/thc_out_trk_free.sv
../../rtl/txn/thc_out_trk_open.sv
../../rtl/txn/thc_out_trk_ack.sv
../../rtl/txn/thc_out_trk_intake.sv
../../rtl/txn/thc_out_trk_bank.sv
../../rtl/txn/thc_out_trk.sv
thc_once_check.sv
thc_once_bind.sv
thc_once_inv_rows.sv
thc_once_inv_rows_bind.sv
thc_once_inv_epoch.sv
thc_once_inv_epoch_bind.sv
thc_once_inv_tags.sv
thc_once_inv_tags_bind.sv
thc_once_window.sv
thc_once_window_bind.sv
thc_once_formal.sv
