/* Model-only run of a system case: the encoder and engine models stand in for the RTL */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/stat.h>
#include <time.h>

#include "akb_model.h"
#include "akb_rc_model.h"
#include "akb_sys.h"

#define STALL_LIMIT 200000

/* one packet of the encoder model as m_axis beats */
static void send_packet(akb_model *encoder, int64_t cycle)
{
    const uint8_t *data = akb_model_nal_data(encoder);
    int length = akb_model_nal_len(encoder);
    int tag = akb_model_nal_tag(encoder);
    int aborted = akb_model_nal_aborted(encoder);

    for (int offset = 0; offset < length; offset += 8) {
        uint32_t words[2] = {0, 0};
        int bytes = length - offset < 8 ? length - offset : 8;
        int last = offset + 8 >= length;
        int user = tag | (offset == 0 ? 1 << 8 : 0) | (last && aborted ? 1 << 9 : 0);
        for (int i = 0; i < bytes; i++) words[i / 4] |= (uint32_t)data[offset + i] << (8 * (i % 4));
        sys_env_on_nal_beat(words, (1 << bytes) - 1, user, last, cycle);
    }
}

int main(int argc, char **argv)
{
    uint32_t cfg[12], req[4], beat[8], words[8], act;
    unsigned char last;
    int failures = 0, rc_last;
    int64_t cycle = 0, last_progress = 0;
    long requests = 0, answers = 0, input_beats = 0;
    akb_model *encoder;
    clock_t start = clock();

    if (argc != 4) {
        fprintf(stderr, "usage: %s CASE SEED OUT_DIR\n", argv[0]);
        return 2;
    }
    mkdir(argv[3], 0777);
    if (sys_env_open(argv[1], (unsigned)strtoul(argv[2], NULL, 0), argv[3]) != 0) return 1;

    rc_model_reset(256, 32);
    for (int i = 0;; i++) {
        int stream = sys_env_stream(i, cfg);
        if (stream < 0) break;
        rc_model_commit(stream, cfg);
    }
    encoder = akb_model_new(512, 1, 1, 1);

    while (sys_env_busy()) {
        int progress = 0;

        /* one request at a time, as the request unit takes them */
        if (requests == answers && sys_env_next_req(cycle, req)) {
            rc_model_request(req);
            sys_env_req_taken(cycle);
            requests++;
            progress = 1;
        }
        while (rc_model_next_sqp(words)) {
            sys_env_on_sqp(words, cycle);
            answers++;
            progress = 1;
        }
        if (sys_env_next_act(&act, &last)) {
            rc_model_activity(&act, last);
            progress = 1;
        }
        if (sys_env_mbqp_room(cycle) && rc_model_next_mbqp(words, &rc_last)) {
            sys_env_on_mbqp(words, (unsigned char)rc_last, cycle);
            progress = 1;
        }

        /* encoder: one record beat a cycle, packets and statistics as they come */
        if (sys_env_next_beat(cycle, beat, &last)) {
            akb_model_push_beat(encoder, beat, last);
            input_beats++;
            progress = 1;
        }
        while (akb_model_nal_ready(encoder)) {
            send_packet(encoder, cycle);
            akb_model_nal_pop(encoder);
            progress = 1;
        }
        if (akb_model_stat_ready(encoder)) {
            uint64_t record = akb_model_stat_peek(encoder);
            uint32_t rec[2] = {(uint32_t)record, (uint32_t)(record >> 32)};
            akb_model_stat_pop(encoder);
            rc_model_stat(rec);
            progress = 1;
        }
        while (rc_model_next_rpt(words)) {
            sys_env_on_report(words, cycle);
            progress = 1;
        }

        cycle++;
        if (progress) last_progress = cycle;
        if (cycle - last_progress > STALL_LIMIT || sys_env_failures() > 10) {
            fprintf(stderr, "stopped at cycle %lld: %s\n", (long long)cycle, sys_env_state());
            failures++;
            break;
        }
    }

    failures += sys_env_finish();
    for (int i = 0;; i++) {
        const char *line = sys_env_message(i);
        if (!*line) break;
        printf("%s\n", line);
    }
    for (int i = 0;; i++) {
        const char *line = sys_env_target(i);
        if (!*line) break;
        printf("%s\n", line);
    }
    printf("SYS END %lld cycles, %ld requests, %ld input beats, %s, %.1f s, %d failures\n", (long long)cycle, requests,
           input_beats, sys_env_state(), (double)(clock() - start) / CLOCKS_PER_SEC, failures);
    akb_model_free(encoder);
    return failures != 0;
}
