/* Model-only run of a case: the reference model stands in for the block */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "akb_rc_env.h"
#include "../model/akb_rc_model.h"

/* one command as the block would run it */
static void command(int op, int stream, const uint32_t *cfg, int num_streams)
{
    int refused = 0;
    if (op < RC_OP_COMMIT || op > RC_OP_READ || stream >= num_streams) {
        rc_model_refuse(stream);
        refused = 1;
    } else if (op == RC_OP_COMMIT) {
        rc_model_commit(stream, cfg);
    } else if (op == RC_OP_INIT) {
        refused = rc_model_init(stream) == 0;
    } else if (op == RC_OP_ABANDON) {
        rc_model_abandon(stream);
    } else if (op == RC_OP_FLUSH_ALL) {
        rc_model_flush_all();
    } else {
        refused = rc_model_read(stream) == 0;
    }
    rc_env_cmd_done(op, stream, refused);
}

int main(int argc, char **argv)
{
    uint32_t data[4], cfg[12], beat[8], act;
    unsigned char act_last;
    int arg0 = 0, arg1 = 0, kind = RC_ACT_WAIT, waiting = 0, done = 0, num_streams, failures = 0;
    long requests = 0, answers = 0, reports = 0;
    int64_t cycle = 0, last_progress = 0;

    if (argc != 3) {
        fprintf(stderr, "usage: %s CASE SEED\n", argv[0]);
        return 2;
    }
    if (rc_env_open(argv[1], (unsigned)atoi(argv[2])) != 0) {
        fprintf(stderr, "%s: cannot open case %s\n", argv[0], argv[1]);
        return 1;
    }
    num_streams = rc_env_param("NUM_STREAMS");
    rc_model_reset(num_streams, rc_env_param("SLICES_IN_FLIGHT"));

    while (!done) {
        int progress = 0, last, measure;

        /* next action, one request at a time as the request port takes them */
        if (!waiting && requests == answers) {
            kind = rc_env_next_action(data, cfg, &arg0, &arg1);
            if (kind == RC_ACT_REQ) {
                rc_model_request(data);
                rc_env_req_taken();
                requests++;
            } else if (kind == RC_ACT_CMD) {
                command(arg0, arg1, cfg, num_streams);
            } else if (kind == RC_ACT_WAIT) {
                waiting = 1;
            } else {
                done = 1;
            }
            progress = 1;
        }
        if (waiting && rc_env_wait_done(arg0, arg1)) waiting = 0;

        /* outputs and the sources that follow them */
        while (rc_model_next_sqp(beat)) {
            rc_env_on_sqp(beat);
            answers++;
            progress = 1;
        }
        while (rc_env_next_act(&act, &act_last)) {
            rc_model_activity(&act, act_last);
            progress = 1;
        }
        while (rc_model_next_mbqp(beat, &last)) {
            rc_env_on_mbqp(beat, (unsigned char)last, cycle);
            progress = 1;
        }
        while (rc_env_next_stat(cycle, data, &measure)) {
            rc_model_stat(data);
            progress = 1;
        }
        while (rc_model_next_rpt(beat)) {
            rc_env_on_report(beat);
            reports++;
            progress = 1;
        }

        cycle++;
        if (progress) last_progress = cycle;
        if (cycle - last_progress > 100000) {
            fprintf(stderr, "no progress at step %lld: %s\n", (long long)cycle, rc_env_state());
            return 1;
        }
    }

    printf("%ld requests, %ld reports in %lld steps\n", requests, reports, (long long)cycle);
    for (int i = 0;; i++) {
        const char *line = rc_env_target(i);
        if (!*line) break;
        printf("%s\n", line);
        if (strstr(line, " fail")) failures++;
    }
    if (rc_model_failures() != 0) {
        fprintf(stderr, "model: %s\n", rc_model_error());
        failures++;
    }
    return failures != 0;
}
