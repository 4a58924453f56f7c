/* Akebia-RC bit-exact reference model */
#ifndef AKB_RC_MODEL_H
#define AKB_RC_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Block reset, configuration and commands. A refused command sets
   CMD_REFUSED; rc_model_init and rc_model_read return 0 when refused. */
void rc_model_reset(int num_streams, int slices_in_flight);
void rc_model_commit(int stream, const uint32_t *cfg);
int rc_model_init(int stream);
void rc_model_abandon(int stream);
void rc_model_flush_all(void);
int rc_model_read(int stream);
void rc_model_refuse(int stream);

/* Transfers taken on the inputs, in the order they moved */
void rc_model_request(const uint32_t *req);
void rc_model_activity(const uint32_t *act, int last);
void rc_model_stat(const uint32_t *rec);

/* Checks of the outputs, each against the oldest beat not yet answered.
   A check that needs records or beats the model has not seen yet is kept
   and compared as soon as they arrive, so a nonzero result can name an
   earlier beat; rc_model_error gives the text. */
int rc_model_check_sqp(const uint32_t *sqp);
int rc_model_check_mbqp(const uint32_t *mbqp, int last);
int rc_model_check_rpt(const uint32_t *rpt);
const char *rc_model_error(void);

/* End of a run: decides what is still open at the current position and
   compares it. Returns the number of failures found by it. */
int rc_model_finish(void);
/* Output beats kept but not yet compared */
int rc_model_pending(void);
/* Failures since reset */
int rc_model_failures(void);

/* A request still waiting for its plan at ABANDON or FLUSH_ALL can be
   dispatched before or after the marks, and the model follows both until
   the beats tell them apart. rc_model_undecided_stream gives the stream of
   such a request after the last command when its picture can have stayed
   open, else -1. rc_model_orders counts the commands by the order that held
   (either: both matched every beat). */
int rc_model_undecided_stream(void);
void rc_model_orders(uint32_t *before, uint32_t *after, uint32_t *either);

/* Registers: expected ERR bits and counters (index = (address - 0x80) / 4).
   rc_model_edge gives the cycle of the transfers that follow, and
   rc_model_check_err_first returns 1 when an ERR_FIRST value is one the
   block may hold. */
uint32_t rc_model_err_bits(void);
void rc_model_clear_err(uint32_t bits);
void rc_model_edge(uint64_t cycle);
int rc_model_check_err_first(uint32_t value);
uint32_t rc_model_counter(int index);
void rc_model_write_counter(int index, uint32_t value);

/* Decisions at the current position, for runs without the RTL */
int rc_model_next_sqp(uint32_t *sqp);
int rc_model_next_mbqp(uint32_t *mbqp, int *last);
int rc_model_next_rpt(uint32_t *rpt);

/* Plans of the stream made with a picture in flight that had records back,
   those whose target or QP the returned bits moved, and those of them whose
   picture in flight was over its target */
void rc_model_projection_counts(int stream, uint32_t *partial, uint32_t *moved, uint32_t *over_moved);

/* Fixed-point functions of the rate model */
int32_t rc_model_log2(uint64_t value);
uint32_t rc_model_exp2(int64_t value);

#ifdef __cplusplus
}
#endif

#endif
