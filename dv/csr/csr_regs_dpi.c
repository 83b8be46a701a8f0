/* =============================================================================
 * csr_regs_dpi.c : register header table for the register bench
 * ========================================================================== */

#include "../../sw/thc_regs.h"

typedef struct {
  unsigned offset;
  unsigned reset;
  unsigned access;
  unsigned fields;
} thc_reg_row_t;

static const thc_reg_row_t rows[] = {THC_REG_TABLE};

int thc_reg_count(void) { return (int)THC_REG_COUNT; }
int thc_reg_offset(int i) { return (int)rows[i].offset; }
int thc_reg_reset(int i) { return (int)rows[i].reset; }
int thc_reg_access(int i) { return (int)rows[i].access; }
int thc_reg_fields(int i) { return (int)rows[i].fields; }
int thc_ctrl_plane_en_mask(void) { return (int)THC_CTRL_PLANE_EN_MASK; }
int thc_int_err_mask(void) { return (int)THC_INT_STATUS_ERR_MASK; }
int thc_off_int_status(void) { return (int)THC_INT_STATUS_OFFSET; }
int thc_off_int_enable(void) { return (int)THC_INT_ENABLE_OFFSET; }
int thc_off_err_log(void) { return (int)THC_ERR_LOG_OFFSET; }
int thc_off_err_ctx(void) { return (int)THC_ERR_CTX_OFFSET; }
int thc_off_ctrl(void) { return (int)THC_CTRL_OFFSET; }
int thc_off_counter(int plane, int index) {
  static const unsigned base[] = {THC_P0_TX_FLITS_OFFSET, THC_P1_TX_FLITS_OFFSET};
  return (int)(base[plane] + 4u * (unsigned)index);
}
