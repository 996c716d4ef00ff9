/* =============================================================================
 * opw_tb.h : Testbench memory and scoreboard functions called over DPI-C
 * ============================================================================= */

#ifndef OPW_TB_H
#define OPW_TB_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Setup and host access */
void    tb_init(int seed, int rd_latency, int wr_latency, int stall, int interleave_reads);
void    tb_trace(int on);
void    tb_set_latency(int rd_latency, int wr_latency, int stall);
int     tb_latency(int which);
int64_t tb_alloc(int pasid, int64_t bytes);
int64_t tb_pa(int pasid, int64_t va);
void    tb_latency_range(int pasid, int64_t va, int64_t bytes, int rd_latency, int wr_latency);
void    tb_latency_clear(void);
void    tb_error_range(int pasid, int64_t va, int64_t bytes);
void    tb_write_error_range(int pasid, int64_t va, int64_t bytes);
void    tb_error_clear(void);
void    tb_host_write(int pasid, int64_t va, int64_t data, int bytes);
void    tb_host_fill(int pasid, int64_t va, int64_t bytes, int value);
int64_t tb_host_read(int pasid, int64_t va, int bytes);
int64_t tb_load_file(int pasid, int64_t va, const char *path);

/* Queues, packets and the model */
void    tb_queue_config(int q, int64_t base, int size_log2, int pasid, int64_t rdidx_addr,
                        int rd_index);
void    tb_queue_enable(int q, int enable);
void    tb_write_packet(int q, int pasid, int64_t slot_va, int index, const uint32_t *packet,
                        int write_header);
void    tb_write_header(int q, int pasid, int64_t slot_va, int index, int header);
void    tb_doorbell(int q, int index);
void    tb_abort(int q);
void    tb_model_step(void);
int     tb_unlaunched(int q, int rd_index);
int     tb_disabled(int q, int rd_index);
int     tb_model_queue(int q, int what);
int     tb_model_pending(void);
void    tb_block_reset(void);
int     tb_fail_job(int q, int index, int status);
int64_t tb_model_log(int i, int what);

/* Scoreboard */
void    tb_watch(int slot, int pasid, int64_t va, int64_t bytes);
int64_t tb_watch_cycle(int slot, int write, int last);
int64_t tb_watch_beats(int slot, int write);
int     tb_errors(void);
int     tb_completions(void);
int64_t tb_beats(int write);
void    tb_exclude(int pasid, int64_t va, int64_t bytes);
int     tb_final(void);

/* AXI4 memory */
void    tb_axi_reset(void);
int     tb_ready(void);
void    tb_ar(int id, int64_t addr, int len, int size, int burst, int user, int64_t cycle);
int     tb_r_next(int64_t cycle, int *id, uint32_t *data, int *resp, int *last);
void    tb_aw(int id, int64_t addr, int len, int size, int burst, int user, int64_t cycle);
void    tb_w(const uint32_t *data, int64_t strb, int last, int64_t cycle);
void    tb_w_flush(int64_t cycle);
int     tb_b_next(int64_t cycle, int *id, int *resp);
void    tb_b_accept(void);
int     tb_outstanding(void);
int     tb_error_burst_count(void);
int64_t tb_error_burst_addr(int i);
int64_t tb_ar_count(int id);
int64_t tb_ar_span(int id, int which);
int     tb_reads_in_flight(int id);
int     tb_reads_peak(int id);
void    tb_strict_reads(int on);

/* Functional coverage events */
void    tb_cover_enable(int on);
int     tb_cover_next(uint32_t *words);

/* Filter constants */
void    tb_filter_constants(int pasid, int64_t dst, int64_t src, int stride, int count, int kind,
                            int width, int sorted);

#ifdef __cplusplus
}
#endif

#endif
