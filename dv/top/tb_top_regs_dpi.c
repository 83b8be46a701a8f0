/* =============================================================================
 * tb_top_regs_dpi.c : register offsets and fields for the top bench
 * ========================================================================== */

#include "../../sw/thc_regs.h"

/* offsets */
int thc_top_off_id(void) { return (int)THC_ID_OFFSET; }
int thc_top_off_version(void) { return (int)THC_VERSION_OFFSET; }
int thc_top_off_ctrl(void) { return (int)THC_CTRL_OFFSET; }
int thc_top_off_status(void) { return (int)THC_STATUS_OFFSET; }
int thc_top_off_err_log(void) { return (int)THC_ERR_LOG_OFFSET; }
int thc_top_off_int_status(void) { return (int)THC_INT_STATUS_OFFSET; }

int thc_top_off_lane_map(int plane)
{
  return (int)(plane ? THC_P1_LANE_MAP_OFFSET : THC_P0_LANE_MAP_OFFSET);
}

/* plane counters in register order: TX_FLITS, RX_FLITS, REPLAYS, NAKS,
   CORRECTED, SNP_RETRIES, STALE_RSP */
int thc_top_off_counter(int plane, int index)
{
  unsigned base = plane ? THC_P1_TX_FLITS_OFFSET : THC_P0_TX_FLITS_OFFSET;
  return (int)(base + 4u * (unsigned)index);
}

/* reset values and fields */
int thc_top_id_reset(void) { return (int)THC_ID_RESET; }
int thc_top_version_reset(void) { return (int)THC_VERSION_RESET; }
int thc_top_ack_timeout_reset(void) { return (int)THC_ACK_TIMEOUT_RESET; }
int thc_top_replay_limit_reset(void) { return (int)THC_REPLAY_LIMIT_RESET; }
int thc_top_undec_limit_reset(void) { return (int)THC_UNDEC_LIMIT_RESET; }
int thc_top_version_reduced_mask(void) { return (int)THC_VERSION_REDUCED_MASK; }
int thc_top_status_plane_up_mask(void) { return (int)THC_STATUS_PLANE_UP_MASK; }
int thc_top_status_peer_state_mask(void) { return (int)THC_STATUS_PEER_STATE_MASK; }
int thc_top_status_peer_state_shift(void) { return (int)THC_STATUS_PEER_STATE_SHIFT; }
int thc_top_status_cleanup_mask(void) { return (int)THC_STATUS_CLEANUP_MASK; }
int thc_top_int_err_mask(void) { return (int)THC_INT_STATUS_ERR_MASK; }
int thc_top_err_log_code_mask(void) { return (int)THC_ERR_LOG_CODE_MASK; }
int thc_top_err_log_code_shift(void) { return (int)THC_ERR_LOG_CODE_SHIFT; }
int thc_top_lane_map_tx_mask(void) { return (int)THC_P0_LANE_MAP_TX_MAP_MASK; }
int thc_top_lane_map_rx_mask(void) { return (int)THC_P0_LANE_MAP_RX_MAP_MASK; }

/* configuration, error context and failover fields */
int thc_top_off_snp_timeout(void) { return (int)THC_SNP_TIMEOUT_OFFSET; }
int thc_top_off_peer_lost_time(void) { return (int)THC_PEER_LOST_TIME_OFFSET; }
int thc_top_off_recovery_timeout(void) { return (int)THC_RECOVERY_TIMEOUT_OFFSET; }
int thc_top_off_err_ctx(void) { return (int)THC_ERR_CTX_OFFSET; }
int thc_top_status_stream_plane_mask(void) { return (int)THC_STATUS_STREAM_PLANE_MASK; }
int thc_top_status_stream_plane_shift(void) { return (int)THC_STATUS_STREAM_PLANE_SHIFT; }
int thc_top_status_epoch_mask(void) { return (int)THC_STATUS_EPOCH_MASK; }
int thc_top_status_epoch_shift(void) { return (int)THC_STATUS_EPOCH_SHIFT; }
int thc_top_status_recovering_mask(void) { return (int)THC_STATUS_RECOVERING_MASK; }
int thc_top_int_recovery_done_mask(void) { return (int)THC_INT_STATUS_RECOVERY_DONE_MASK; }
int thc_top_ctrl_retrain_shift(void) { return (int)THC_CTRL_RETRAIN_SHIFT; }
int thc_top_err_log_valid_mask(void) { return (int)THC_ERR_LOG_VALID_MASK; }

/* link limits and plane status, for the directed failover tests */
int thc_top_off_replay_limit(void) { return (int)THC_REPLAY_LIMIT_OFFSET; }
int thc_top_off_plane_status(int plane)
{
  return (int)(plane ? THC_P1_STATUS_OFFSET : THC_P0_STATUS_OFFSET);
}
int thc_top_plane_status_idle_mask(void) { return (int)THC_P0_STATUS_IDLE_MASK; }
int thc_top_off_undec_limit(void) { return (int)THC_UNDEC_LIMIT_OFFSET; }
int thc_top_plane_status_last_good_mask(void) { return (int)THC_P0_STATUS_LAST_GOOD_MASK; }
int thc_top_plane_status_last_good_shift(void) { return (int)THC_P0_STATUS_LAST_GOOD_SHIFT; }
int thc_top_off_ack_timeout(void) { return (int)THC_ACK_TIMEOUT_OFFSET; }

/* interrupt enable and the link-up events, for the reset cases */
int thc_top_off_int_enable(void) { return (int)THC_INT_ENABLE_OFFSET; }
int thc_top_int_plane_up_mask(void)
{
  return (int)(THC_INT_STATUS_PLANE0_UP_MASK | THC_INT_STATUS_PLANE1_UP_MASK);
}

/* lane enables, detector settings and lock failures, for the cover cases */
int thc_top_off_lane_en(int plane)
{
  return (int)(plane ? THC_LANE_EN1_OFFSET : THC_LANE_EN0_OFFSET);
}
int thc_top_off_det_window(void) { return (int)THC_DET_WINDOW_OFFSET; }
int thc_top_off_det_threshold(void) { return (int)THC_DET_THRESHOLD_OFFSET; }
int thc_top_off_check_len(void) { return (int)THC_CHECK_LEN_OFFSET; }
int thc_top_off_lock_fail(int plane)
{
  return (int)(plane ? THC_P1_LOCK_FAIL_OFFSET : THC_P0_LOCK_FAIL_OFFSET);
}
