/* System scenario of Akebia-RC driving Akebia-EC: slice scheduler,
   pre-analysis, quantizer pipeline and host, as seen by the testbench */
#ifndef AKB_SYS_H
#define AKB_SYS_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Wide values are arrays of 32-bit words, least significant word first, as
   the DPI passes bit vectors. Cycles count clock edges since time zero. */

/* Opens a case and the folder for stream files. Returns 0, or -1 with a
   message on stderr. */
int sys_env_open(const char *case_path, unsigned seed, const char *out_dir);

/* An integer key of the case, or dflt when the case does not set it (the
   testbench's own settings, backpressure_pct for example) */
int sys_env_param(const char *name, int dflt);

/* Stream set-up, index 0 up: returns the stream number (the encoder's tag
   and the engine's stream) and the twelve configuration words CFG0 to
   CFG11 to COMMIT, or -1 past the last stream. */
int sys_env_stream(int index, uint32_t *cfg);

/* Slice scheduler on req_axis: the next request beat (4 words) if one may be
   sent at this cycle; it is offered until sys_env_req_taken. */
int sys_env_next_req(int64_t cycle, uint32_t *req);
void sys_env_req_taken(int64_t cycle);

/* Pre-analysis on act_axis: takes the next activity beat off the queue */
int sys_env_next_act(uint32_t *act, unsigned char *last);

/* Engine outputs: slice QP (4 words), macroblock QP (2 words) and picture
   report (8 words), at the cycle where they move */
void sys_env_on_sqp(const uint32_t *sqp, int64_t cycle);
int sys_env_mbqp_room(int64_t cycle);
void sys_env_on_mbqp(const uint32_t *mbqp, unsigned char last, int64_t cycle);
void sys_env_on_report(const uint32_t *rpt, int64_t cycle);

/* Encoder input on s_axis: takes the next record beat (8 words) that is
   ready at this cycle, or returns 0 */
int sys_env_next_beat(int64_t cycle, uint32_t *beat, unsigned char *last);

/* Encoder output on m_axis: every beat that moved (data is 2 words) */
void sys_env_on_nal_beat(const uint32_t *data, int keep, int user, int last, int64_t cycle);

/* Progress: nonzero while anything is left to send, make or receive */
int sys_env_busy(void);
const char *sys_env_state(void);

/* End of run: closes the stream files, runs the end checks and prepares the
   figures. Returns the number of failed checks; sys_env_message gives each
   failure and note line by index ("" past the last), and sys_env_target the
   RATE, WINDOW and TARGET lines. */
int sys_env_finish(void);
const char *sys_env_message(int index);
const char *sys_env_target(int index);

/* Failures found during the run (packet sizes against the parameter sets'
   extra bits, for example), with the latest text */
int sys_env_failures(void);
const char *sys_env_error(void);

#ifdef __cplusplus
}
#endif

#endif
