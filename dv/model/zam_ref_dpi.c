#include <stdint.h>

#include "svdpi.h"
#include "zam_ref.h"

#ifdef __cplusplus
extern "C" {
#endif

/* svBitVecVal words hold 32 bits each, least significant word first. */
static void unpack(const svBitVecVal *vec, int bytes, uint8_t *out) {
  for (int i = 0; i < bytes; i++) out[i] = (uint8_t)(vec[i / 4] >> (8 * (i % 4)));
}

void *zam_dpi_new(void) { return zam_ref_new(); }

void zam_dpi_free(void *model) { zam_ref_free((zam_ref *)model); }

void zam_dpi_reset(void *model) { zam_ref_reset((zam_ref *)model); }

void zam_dpi_set_merge_enable(void *model, int enable) {
  zam_ref_set_merge_enable((zam_ref *)model, enable);
}

void zam_dpi_req_accepted(void *model, long long cycle, int txn, int src, int opcode, int func,
                          int size, int fmt, long long addr, const svBitVecVal *data) {
  uint8_t bytes[32];
  unpack(data, 32, bytes);
  zam_ref_req_accepted((zam_ref *)model, cycle, (unsigned)txn, (unsigned)src, (unsigned)opcode,
                       (unsigned)func, (unsigned)size, (unsigned)fmt, (uint64_t)addr, bytes);
}

void zam_dpi_rsp_seen(void *model, long long cycle, int txn, int src, int status,
                      const svBitVecVal *data) {
  zam_u128 value;
  value.lo = (uint64_t)data[0] | (uint64_t)data[1] << 32;
  value.hi = (uint64_t)data[2] | (uint64_t)data[3] << 32;
  zam_ref_rsp_seen((zam_ref *)model, cycle, (unsigned)txn, (unsigned)src, (unsigned)status, value);
}

void zam_dpi_fill_sent(void *model, long long cycle, long long line, const svBitVecVal *data,
                       int poison) {
  uint8_t bytes[64];
  unpack(data, 64, bytes);
  zam_ref_fill_sent((zam_ref *)model, cycle, (uint64_t)line, bytes, (unsigned)poison);
}

void zam_dpi_wb_seen(void *model, long long cycle, long long line, const svBitVecVal *data,
                     int poison) {
  uint8_t bytes[64];
  unpack(data, 64, bytes);
  zam_ref_wb_seen((zam_ref *)model, cycle, (uint64_t)line, bytes, (unsigned)poison);
}

void zam_dpi_wb_acked(void *model, long long cycle, long long line) {
  zam_ref_wb_acked((zam_ref *)model, cycle, (uint64_t)line);
}

void zam_dpi_recall_sent(void *model, long long cycle, long long line) {
  zam_ref_recall_sent((zam_ref *)model, cycle, (uint64_t)line);
}

void zam_dpi_rcs_seen(void *model, long long cycle, long long line, int status) {
  zam_ref_rcs_seen((zam_ref *)model, cycle, (uint64_t)line, (unsigned)status);
}

void zam_dpi_evt_seen(void *model, long long cycle, int type, int src, int txn, long long line,
                      int reason, int barrier, int generation) {
  zam_ref_evt_seen((zam_ref *)model, cycle, (unsigned)type, (unsigned)src, (unsigned)txn,
                   (uint64_t)line, (unsigned)reason, (unsigned)barrier, (unsigned)generation);
}

void zam_dpi_external_write(void *model, long long line, const svBitVecVal *data, int poison) {
  uint8_t bytes[64];
  unpack(data, 64, bytes);
  zam_ref_external_write((zam_ref *)model, (uint64_t)line, bytes, (unsigned)poison);
}

void zam_dpi_ecc_injected(void *model, long long cycle, long long line, int word, int bit_index,
                          int double_error) {
  zam_ref_ecc_injected((zam_ref *)model, cycle, (uint64_t)line, (unsigned)word,
                       (unsigned)bit_index, (unsigned)double_error);
}

void zam_dpi_barrier_clear(void *model, long long cycle, int barrier, int offered) {
  zam_ref_barrier_clear((zam_ref *)model, cycle, (unsigned)barrier, offered);
}

void zam_dpi_errlog_clear(void *model, long long cycle) {
  zam_ref_errlog_clear((zam_ref *)model, cycle);
}

void zam_dpi_irq_clear(void *model, long long cycle, int bits) {
  zam_ref_irq_clear((zam_ref *)model, cycle, (unsigned)bits);
}

void zam_dpi_error_registers(void *model, int *info, int *info_mask, long long *line,
                             int *overflow, int *irq, int *log_exact, int *irq_exact) {
  zam_ref_error_regs r;
  zam_ref_error_registers((const zam_ref *)model, &r);
  *info = (int)r.info;
  *info_mask = (int)r.info_mask;
  *line = (long long)r.line;
  *overflow = (int)r.overflow;
  *irq = (int)r.irq;
  *log_exact = r.log_exact;
  *irq_exact = r.irq_exact;
}

void zam_dpi_final_check(void *model) { zam_ref_final_check((zam_ref *)model); }

int zam_dpi_errors(void *model) { return zam_ref_errors((const zam_ref *)model); }

int zam_dpi_warnings(void *model) { return zam_ref_warnings((const zam_ref *)model); }

/* An empty string ends the list, because a DPI string must not be NULL. */
const char *zam_dpi_next_message(void *model, int *severity) {
  const char *text = zam_ref_next_message((zam_ref *)model, severity);
  if (!text) {
    *severity = 0;
    return "";
  }
  return text;
}

#ifdef __cplusplus
}
#endif
