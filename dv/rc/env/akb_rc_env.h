/* Scenario generator, content model and encoder model of the Akebia-RC testbench */
#ifndef AKB_RC_ENV_H
#define AKB_RC_ENV_H

#include <stdint.h>

/* actions handed to the request side */
enum { RC_ACT_DONE = 0, RC_ACT_REQ = 1, RC_ACT_CMD = 2, RC_ACT_WAIT = 3 };

/* what a wait waits for */
enum { RC_WAIT_STREAM = 0, RC_WAIT_ALL = 1, RC_WAIT_RECORDS = 2, RC_WAIT_PART = 3 };

/* command ops of the CMD register */
enum { RC_OP_COMMIT = 1, RC_OP_INIT = 2, RC_OP_ABANDON = 3, RC_OP_FLUSH_ALL = 4, RC_OP_READ = 5 };

/* Wide values are arrays of 32-bit words, least significant word first, as
   the DPI passes bit vectors. */
int rc_env_open(const char *case_path, unsigned seed);
int rc_env_param(const char *name);
void rc_env_reset(void);

int rc_env_next_action(uint32_t *data, uint32_t *cfg, int *arg0, int *arg1);
int rc_env_wait_done(int kind, int stream);
void rc_env_req_taken(void);
void rc_env_cmd_done(int op, int stream, int refused);

int rc_env_next_act(uint32_t *act, unsigned char *last);
void rc_env_on_sqp(const uint32_t *sqp);
void rc_env_on_mbqp(const uint32_t *mbqp, unsigned char last, int64_t cycle);
int rc_env_next_stat(int64_t cycle, uint32_t *rec, int *measure);
void rc_env_on_report(const uint32_t *rpt);

int rc_env_busy(void);
int rc_env_act_count_slices(int error, int late);
const char *rc_env_state(void);
const char *rc_env_target(int index);

#endif
