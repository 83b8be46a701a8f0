/* =============================================================================
 * tb_mesh_regs_dpi.c : register fields for the mesh bench
 * ========================================================================== */

#include "../../sw/thc_regs.h"

int thc_mesh_status_stream_plane_mask(void) { return (int)THC_STATUS_STREAM_PLANE_MASK; }
int thc_mesh_status_stream_plane_shift(void) { return (int)THC_STATUS_STREAM_PLANE_SHIFT; }
int thc_mesh_status_epoch_mask(void) { return (int)THC_STATUS_EPOCH_MASK; }
int thc_mesh_status_epoch_shift(void) { return (int)THC_STATUS_EPOCH_SHIFT; }
int thc_mesh_int_recovery_done_mask(void) { return (int)THC_INT_STATUS_RECOVERY_DONE_MASK; }
int thc_mesh_off_recovery_timeout(void) { return (int)THC_RECOVERY_TIMEOUT_OFFSET; }
int thc_mesh_recovery_timeout_mask(void) { return (int)THC_RECOVERY_TIMEOUT_CYCLES_MASK; }
