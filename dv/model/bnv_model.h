/* Barbet-NVMe reference model, called over DPI-C from bnv_model_pkg */
#ifndef BNV_MODEL_H
#define BNV_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Setup and configuration mirror */
void bnv_model_reset(int num_func, int num_pool);
void bnv_model_apb_write(int addr, unsigned int data);
void bnv_model_fn_sideband(int func, int bme, int vf_en, int msix_en, int msix_mask, int mps,
                           int mrrs, int ats_en);
void bnv_model_fn_flr(int func);
int bnv_model_fn_flr_done(int func);
void bnv_model_allow_errors(int func, int enable);
int bnv_model_fw_event(int func, int code, unsigned int info);

/* Memory mirrors */
void bnv_model_host_mem_write(int func, unsigned long long addr, unsigned int data);
unsigned int bnv_model_host_mem_read(int func, unsigned long long addr);
void bnv_model_buf_write(unsigned int addr, const uint32_t *line, unsigned long long strb);
void bnv_model_ats_map(int func, unsigned long long upage, unsigned long long tpage, int read_ok,
                       int write_ok);
void bnv_model_ats_inval(int func, unsigned long long page, int range_log2);
int bnv_model_ats_inval_done(int func, unsigned long long page, int range_log2);

/* Host register accesses */
int bnv_model_mmio_write(int func, int offset, unsigned long long data, int byte_en);
int bnv_model_mmio_read(int func, int offset, int byte_en, unsigned long long data);

/* Back-end port */
int bnv_model_be_command(int tag, int func, int sqid, const uint32_t *sqe);
int bnv_model_be_xfer_done(int tag, int status);
int bnv_model_be_abort(int func, int abort_sq, int sqid, int seq);
int bnv_model_be_xfer(int tag, int to_ctrl, unsigned int offset, unsigned int length,
                      unsigned int total, unsigned int buf_addr);
int bnv_model_be_complete(int tag, int status, unsigned int dw0, unsigned int dw1);
int bnv_model_be_abort_ack(int seq);

/* TX stream and AXI */
int bnv_model_tx_mwr(int func, unsigned long long addr, int at, int ndw, const unsigned int *data);
int bnv_model_tx_mrd(int func, unsigned long long addr, int at, int nbytes, int tag);
int bnv_model_axi_write(unsigned int addr, const uint32_t *line, unsigned long long strb);
int bnv_model_axi_read(unsigned int addr, int beats);

/* End of test */
int bnv_model_final_check(void);
int bnv_model_error_count(void);
const char *bnv_model_last_error(void);
void bnv_model_set_verbose(int level);

#ifdef __cplusplus
}
#endif

#endif
