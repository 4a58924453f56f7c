/* Self-test of the Akebia-RC reference model against values worked by hand */
#include <stdio.h>
#include <string.h>

#include "akb_rc_model.h"

static int failures;

static void expect(const char *what, unsigned long long got, unsigned long long want)
{
    if (got != want) {
        printf("FAIL %s: expected %llu, got %llu\n", what, want, got);
        failures++;
    }
}

static unsigned long long get(const uint32_t *words, int low, int width)
{
    unsigned long long value = 0;
    for (int bit = 0; bit < width; bit++)
        value |= (unsigned long long)((words[(low + bit) >> 5] >> ((low + bit) & 31)) & 1) << bit;
    return value;
}

static void set(uint32_t *words, int low, int width, unsigned long long value)
{
    for (int bit = 0; bit < width; bit++) {
        uint32_t mask = 1u << ((low + bit) & 31);
        if ((value >> bit) & 1)
            words[(low + bit) >> 5] |= mask;
        else
            words[(low + bit) >> 5] &= ~mask;
    }
}

static void request_shaped(int stream, int type, int idr, int first, int last, unsigned first_mb,
                           unsigned slice_mbs, unsigned pic_mbs, unsigned width_mbs, unsigned extra_bits)
{
    uint32_t words[4] = {0, 0, 0, 0};
    set(words, 0, 8, (unsigned)stream);
    set(words, 8, 2, (unsigned)type);
    set(words, 10, 1, (unsigned)idr);
    set(words, 11, 1, (unsigned)first);
    set(words, 12, 1, (unsigned)last);
    set(words, 32, 18, pic_mbs);
    set(words, 50, 10, width_mbs);
    set(words, 64, 18, first_mb);
    set(words, 82, 18, slice_mbs);
    set(words, 100, 28, extra_bits);
    rc_model_request(words);
}

/* pictures of four macroblocks, two a row */
static void request(int stream, int type, int idr, int first, int last, unsigned first_mb, unsigned slice_mbs)
{
    request_shaped(stream, type, idr, first, last, first_mb, slice_mbs, 4, 2, 0);
}

static void activity(int count)
{
    for (int i = 0; i < count; i++) {
        uint32_t word = 100;
        rc_model_activity(&word, i == count - 1);
    }
}

static void mb_record(unsigned address, unsigned bits)
{
    uint32_t words[2] = {0, 0};
    set(words, 0, 2, 1);
    set(words, 10, 18, address);
    set(words, 28, 20, bits);
    rc_model_stat(words);
}

static void slice_record(unsigned bytes, unsigned mbs)
{
    uint32_t words[2] = {0, 0};
    set(words, 0, 2, 2);
    set(words, 12, 32, bytes);
    set(words, 44, 18, mbs);
    rc_model_stat(words);
}

static void rejected_record(void)
{
    uint32_t words[2] = {0, 0};
    set(words, 0, 2, 2);
    set(words, 11, 1, 1);
    rc_model_stat(words);
}

static void check_sqp(const char *what, int qp, unsigned position, unsigned gen, unsigned completions,
                      unsigned seq, unsigned target)
{
    uint32_t words[4] = {0, 0, 0, 0};
    set(words, 0, 7, (unsigned)qp);
    set(words, 12, 1, 1);
    set(words, 13, 1, 1);
    set(words, 18, 2, seq);
    set(words, 32, 32, position);
    set(words, 64, 16, gen);
    set(words, 80, 16, completions);
    set(words, 96, 32, target);
    if (rc_model_check_sqp(words)) {
        printf("FAIL %s: %s\n", what, rc_model_error());
        failures++;
    }
}

static void check_mbqp(const char *what, int qp, int bu_start, int bu_qp, unsigned position, int last)
{
    uint32_t words[2] = {0, 0};
    set(words, 0, 7, (unsigned)qp);
    set(words, 7, 1, (unsigned)bu_start);
    set(words, 9, 7, (unsigned)bu_qp);
    set(words, 24, 32, position);
    if (rc_model_check_mbqp(words, last)) {
        printf("FAIL %s: %s\n", what, rc_model_error());
        failures++;
    }
}

/* CBR, I-picture QPs 10 to 45, qp_const 20, qp_init 30, rate 100000,
   CPB 400000 starting at 200000, alpha 256, smooth 64, gain 256,
   max_dqp 2, bu_step 1, bu_tol 32 */
static void config(uint32_t *words, unsigned bu_size)
{
    memset(words, 0, 12 * sizeof *words);
    words[0] = 1u | 1u << 1 | 1u << 5 | 32u << 8 | bu_size << 16;
    words[1] = 100000;
    words[2] = 0;
    words[3] = 400000;
    words[4] = 200000;
    words[5] = 2u << 24;
    words[7] = 256u << 12 | 64u << 22;
    words[8] = 256u << 9;
    for (int t = 0; t < 3; t++)
        words[9 + t] = 10u | 45u << 8 | 20u << 16 | 30u << 24;
}

static void log_and_exp(void)
{
    expect("LOG2(1000)", (unsigned long long)rc_model_log2(1000), 2551);
    expect("LOG2(2^40-1)", (unsigned long long)rc_model_log2((1ull << 40) - 1), 10237);
    expect("LOG2(0)", (unsigned long long)rc_model_log2(0), 0);
    expect("EXP2(0)", rc_model_exp2(0), 1);
    expect("EXP2(2560)", rc_model_exp2(2560), 1024);
    expect("EXP2(8191)", rc_model_exp2(8191), 4248698880ull);
    expect("EXP2(8192)", rc_model_exp2(8192), 4294967295ull);
    expect("EXP2(-1)", rc_model_exp2(-1), 0);
}

static void rate_pictures(void)
{
    uint32_t cfg[12], sqp[4], mbqp[2], rpt[8];
    int last = 0;

    rc_model_reset(4, 8);
    config(cfg, 0);
    rc_model_commit(0, cfg);

    /* Picture 0, model decisions. Fresh state: F = 200000, dev = F - B/2 = 0,
       so T = EXP2(LOG2(100000)) = EXP2(4250) = 24726 << 16 >> 14 = 98904.
       L[I] is not seeded, so the base QP is qp_init = 30. */
    request(0, 0, 1, 1, 1, 0, 4);
    expect("picture 0 sqp", rc_model_next_sqp(sqp), 1);
    expect("picture 0 qp", get(sqp, 0, 7), 30);
    expect("picture 0 planned", get(sqp, 13, 1), 1);
    expect("picture 0 target", get(sqp, 96, 32), 98904);
    expect("picture 0 cfg_gen", get(sqp, 64, 16), 1);
    activity(4);
    for (int i = 0; i < 4; i++) {
        expect("picture 0 mbqp", rc_model_next_mbqp(mbqp, &last), 1);
        expect("picture 0 mb qp", get(mbqp, 0, 7), 30);
        expect("picture 0 bu_start", get(mbqp, 7, 1), i == 0);
        expect("picture 0 guard", get(mbqp, 56, 2), 0);
    }
    expect("picture 0 tlast", (unsigned long long)last, 1);

    /* Four macroblocks of 20000 bits and 11000 bytes: S = 88000,
       cpb = 200000 - 88000 + 100000 = 212000, NM[I] = 88000 - 80000 = 8000,
       meanq = 256 * (120 + 48) / 4 - 3072 = 7680,
       ql = (6656 * 683) >> 12 = 1109, L[I] = LOG2(80000) + 1109 = 4169 + 1109 = 5278. */
    for (unsigned mb = 0; mb < 4; mb++)
        mb_record(mb, 20000);
    slice_record(11000, 4);
    expect("picture 0 report", rc_model_next_rpt(rpt), 1);
    expect("picture 0 pic_bits", get(rpt, 64, 32), 88000);
    expect("picture 0 mb_bits", get(rpt, 96, 32), 80000);
    expect("picture 0 cpb", get(rpt, 192, 40), 212000);
    expect("picture 0 mean_qp", get(rpt, 232, 15), 7680);
    expect("picture 0 updated", get(rpt, 14, 1), 1);
    expect("picture 0 position", get(rpt, 32, 32), 5);

    /* Picture 1 with basic units of two macroblocks, checked as the block
       would report it. dev = 212000 - 200000 = 12000,
       rel = EXP2(LOG2(12000) - LOG2(400000) + 2048) = EXP2(3466 - 4762 + 2048) = 7,
       T = EXP2(4250 + 7) = 101072, Tmb = 101072 - NM 8000 = 93072,
       QPFOR(Tmb) = 4 + DIVR(6 * (5278 - 4222), 256) = 29, inside 30 +- 2,
       Umb = 212000 - 50000 - 8000 = 154000 gives QPFOR 24, so the base QP is 29. */
    config(cfg, 2);
    rc_model_commit(0, cfg);
    request(0, 0, 0, 1, 1, 0, 4);
    check_sqp("picture 1 sqp", 29, 5, 2, 1, 1, 101072);
    activity(4);
    check_mbqp("picture 1 beat 0", 29, 1, 29, 5, 0);
    check_mbqp("picture 1 beat 1", 29, 0, 29, 5, 0);

    /* Decision at m = 2 after two records of 60000 bits in all: rem = 4 - 2,
       ls = 4222 + 256 - 512 = 3966,
       proj = 60000 + EXP2(3966) = 60000 + 45842 = 105842, LOG2 = 4272,
       above 4222 + 32, so one step up to 30. */
    mb_record(0, 30000);
    mb_record(1, 30000);
    check_mbqp("picture 1 beat 2", 30, 1, 30, 7, 0);
    check_mbqp("picture 1 beat 3", 30, 0, 30, 7, 1);

    /* S = 120000, cpb = 212000 - 120000 + 100000 = 192000,
       meanq = 256 * (118 + 48) / 4 - 3072 = 7552 */
    mb_record(2, 25000);
    mb_record(3, 25000);
    slice_record(15000, 4);
    memset(rpt, 0, sizeof rpt);
    set(rpt, 14, 1, 1);
    set(rpt, 16, 16, 2);
    set(rpt, 32, 32, 10);
    set(rpt, 64, 32, 120000);
    set(rpt, 96, 32, 110000);
    set(rpt, 128, 32, 101072);
    set(rpt, 192, 40, 192000);
    set(rpt, 232, 15, 7552);
    if (rc_model_check_rpt(rpt)) {
        printf("FAIL picture 1 report: %s\n", rc_model_error());
        failures++;
    }

    /* Picture 2: NM[I] = 8000 + (2000 >> 2) = 8500, L[I] = 5278 + ((64 * 96) >> 8) = 5302
       from Lobs = LOG2(110000) + 1088 = 5374. dev = -8000 gives rel = -5,
       T = EXP2(4245) = 97840, Tmb = 89340, QPFOR = 4 + DIVR(6 * 1088, 256) = 30. */
    request(0, 0, 0, 1, 1, 0, 4);
    expect("picture 2 sqp", rc_model_next_sqp(sqp), 1);
    expect("picture 2 qp", get(sqp, 0, 7), 30);
    expect("picture 2 target", get(sqp, 96, 32), 97840);
    expect("picture 2 completions", get(sqp, 80, 16), 2);
    expect("picture 2 pic_seq", get(sqp, 18, 2), 2);
    expect("picture 2 position", get(sqp, 32, 32), 10);
}

static void errors(void)
{
    uint32_t sqp[4], stray[2] = {0, 0};

    /* a later slice with the picture closed, then a stream past NUM_STREAMS */
    request(0, 0, 0, 0, 1, 0, 4);
    expect("order sqp", rc_model_next_sqp(sqp), 1);
    expect("order qp", get(sqp, 0, 7), 20);
    expect("order err_code", get(sqp, 8, 4), 5);
    request(9, 0, 0, 1, 1, 0, 4);
    memset(sqp, 0, sizeof sqp);
    set(sqp, 0, 7, 27);
    set(sqp, 7, 1, 1);
    set(sqp, 8, 4, 1);
    set(sqp, 12, 1, 1);
    set(sqp, 24, 8, 9);
    expect("wrong QP flagged", rc_model_check_sqp(sqp) != 0, 1);
    rc_model_stat(stray);

    expect("ERR", rc_model_err_bits(), 0x91);
    expect("CNT_REQUESTS", rc_model_counter(0), 5);
    expect("CNT_PICTURES", rc_model_counter(1), 2);
    expect("CNT_RECORDS", rc_model_counter(2), 11);
}

/* one picture of four macroblocks, planned and coded */
static void coded_picture(const char *what, int type, int idr, int qp, unsigned target, unsigned mb_bits,
                          unsigned bytes, unsigned cpb)
{
    uint32_t sqp[4], mbqp[2], rpt[8];
    int last = 0;

    request(0, type, idr, 1, 1, 0, 4);
    if (!rc_model_next_sqp(sqp)) {
        printf("FAIL %s: no slice QP\n", what);
        failures++;
        return;
    }
    expect(what, get(sqp, 0, 7), (unsigned long long)qp);
    expect(what, get(sqp, 96, 32), target);
    activity(4);
    while (rc_model_next_mbqp(mbqp, &last))
        expect(what, get(mbqp, 0, 7), (unsigned long long)qp);

    for (unsigned mb = 0; mb < 4; mb++)
        mb_record(mb, mb_bits);
    slice_record(bytes, 4);
    if (!rc_model_next_rpt(rpt)) {
        printf("FAIL %s: no report\n", what);
        failures++;
        return;
    }
    expect(what, get(rpt, 14, 1), 1);
    expect(what, get(rpt, 192, 40), cpb);
}

/* Slice byte counts past 2^24, and a picture whose byte sum saturates */
static void large_bytes(void)
{
    uint32_t cfg[12], sqp[4], mbqp[2], rpt[8];
    int last = 0;

    rc_model_reset(4, 8);
    config(cfg, 0);
    rc_model_commit(0, cfg);

    /* Two slices of 0xC0000000 bytes. The sum saturates at 2^32 - 1, so
       S = 8 * 4294967295 = 34359738360, which underflows the CPB, and
       cpb = 200000 - S + 100000 = -34359438360, no stuffing. pic_bits
       saturates too. */
    request(0, 0, 1, 1, 0, 0, 2);
    expect("saturated sqp", rc_model_next_sqp(sqp), 1);
    request(0, 0, 1, 0, 1, 2, 2);
    expect("saturated later sqp", rc_model_next_sqp(sqp), 1);
    activity(2);
    activity(2);
    while (rc_model_next_mbqp(mbqp, &last))
        ;
    mb_record(0, 1000);
    mb_record(1, 1000);
    slice_record(0xC0000000u, 2);
    mb_record(2, 1000);
    mb_record(3, 1000);
    slice_record(0xC0000000u, 2);
    expect("saturated report", rc_model_next_rpt(rpt), 1);
    expect("saturated pic_bits", get(rpt, 64, 32), 0xFFFFFFFFull);
    expect("saturated mb_bits", get(rpt, 96, 32), 4000);
    expect("saturated underflow", get(rpt, 13, 1), 1);
    expect("saturated stuffing", get(rpt, 160, 32), 0);
    expect("saturated cpb", get(rpt, 192, 40), (1ull << 40) - 34359438360ull);

    /* One slice of 20,000,000 bytes, which a 24-bit field would wrap:
       S = 160000000, cpb = -34359438360 - 160000000 + 100000 = -34519338360 */
    request(0, 1, 0, 1, 1, 0, 4);
    expect("large sqp", rc_model_next_sqp(sqp), 1);
    activity(4);
    while (rc_model_next_mbqp(mbqp, &last))
        ;
    for (unsigned mb = 0; mb < 4; mb++)
        mb_record(mb, 1000);
    slice_record(20000000u, 4);
    expect("large report", rc_model_next_rpt(rpt), 1);
    expect("large pic_bits", get(rpt, 64, 32), 160000000);
    expect("large invalid", get(rpt, 11, 1), 0);
    expect("large cpb", get(rpt, 192, 40), (1ull << 40) - 34519338360ull);
    expect("large ERR", rc_model_err_bits(), 1u << 11);
}

static void follow_p(void)
{
    uint32_t cfg[12], sqp[4];

    rc_model_reset(4, 8);
    config(cfg, 0);
    rc_model_commit(0, cfg);

    /* I, as picture 0 of rate_pictures: L[I] = 5278, NM[I] = 8000 */
    coded_picture("follow I0", 0, 1, 30, 98904, 20000, 11000, 212000);

    /* First P at qp_init. S = 104000, cpb = 208000, NM[P] = 4000,
       L[P] = LOG2(100000) + 1109 = 5359. D[I] stays clear because L[I]
       was updated before there was a P model. */
    coded_picture("follow P1", 1, 0, 30, 101072, 25000, 13000, 208000);

    /* I from its own L[I]. dev = 8000, rel = 5, T = 99980, Tmb = 91980,
       QPFOR = 4 + DIVR(6 * (5278 - 4218), 256) = 29. Coded: meanq = 7424,
       ql = 1067, Lobs = 4201 + 1067 = 5268, L[I] = 5278 + (-640 >> 8) = 5275,
       then D[I] = 5275 - 5359 = -84. */
    coded_picture("follow I2", 0, 0, 29, 99980, 22000, 12000, 212000);

    /* P content gets busier. Tmb = 101072 - 4000 = 97072, QP 30.
       S = 164000, cpb = 148000, Lobs = 4425 + 1109 = 5534,
       L[P] = 5359 + (64 * 175 >> 8) = 5402. */
    coded_picture("follow P3", 1, 0, 30, 101072, 40000, 20500, 148000);

    /* I from BASE = 5402 - 84 = 5318. dev = -52000, rel = -33, T = 90696,
       Tmb = 82696, QPFOR = 4 + DIVR(6 * (5318 - 4178), 256) = 31, with
       qlo = QPFOR(90000) = 30. Its stale L[I] of 5275 would give 30.
       Coded: meanq = 7936, ql = 1152, Lobs = 4234 + 1152 = 5386,
       Lb = BASE = 5318, L[I] = 5318 + (64 * 68 >> 8) = 5335, D[I] = -67. */
    coded_picture("follow I4", 0, 0, 31, 90696, 24000, 13000, 144000);

    /* BASE = 5402 - 67 = 5335. dev = -56000, rel = -35, T = 89720,
       Tmb = 81720, QPFOR = 4 + DIVR(6 * (5335 - 4174), 256) = 31. Had the
       update started from L[I], L[I] would be 5302 and the QP 30. */
    request(0, 0, 0, 1, 1, 0, 4);
    expect("follow I5 sqp", rc_model_next_sqp(sqp), 1);
    expect("follow I5 qp", get(sqp, 0, 7), 31);
    expect("follow I5 target", get(sqp, 96, 32), 89720);
}

/* Activity beats m_from to m_to - 1 of a one-slice picture, each QP taken
   as soon as the model can decide it */
static void issue_range(const char *what, unsigned m_from, unsigned m_to, unsigned pic_mbs, uint32_t *first_beat)
{
    uint32_t mbqp[2];
    int last;
    for (unsigned m = m_from; m < m_to; m++) {
        uint32_t word = 100;
        rc_model_activity(&word, m == pic_mbs - 1);
        if (!rc_model_next_mbqp(mbqp, &last)) {
            printf("FAIL %s: no QP for m %u\n", what, m);
            failures++;
            return;
        }
        if (m == m_from) {
            first_beat[0] = mbqp[0];
            first_beat[1] = mbqp[1];
        }
    }
}

static void mb_records(unsigned from, unsigned count, unsigned bits)
{
    unsigned each = bits / count;
    for (unsigned i = 0; i < count; i++)
        mb_record(from + i, i == count - 1 ? bits - each * (count - 1) : each);
}

static void projection_plan(void)
{
    uint32_t cfg[12], sqp[4], rpt[8];

    rc_model_reset(4, 8);
    config(cfg, 0);
    rc_model_commit(0, cfg);

    /* Picture 0 as in rate_pictures: T = Tmb = 98904, LOG2(Tmb) = 4246 */
    request(0, 0, 1, 1, 1, 0, 4);
    expect("proj 0 sqp", rc_model_next_sqp(sqp), 1);
    activity(4);
    while (rc_model_next_mbqp(sqp, &(int){0}))
        ;

    /* Half its records are back at 60000 bits. Picture 1 is planned at
       position 2 with picture 0 in flight: rem = 2,
       share = EXP2(4246 + 256 - 512) = 48920, PROJ = 108920,
       F = 200000 - 108920 + 100000 = 191080, dev = -8920, rel = -5,
       T = EXP2(4245) = 97840. Counted at its T, F would be 201096 and
       T 98904. */
    mb_record(0, 30000);
    mb_record(1, 30000);
    request(0, 0, 0, 1, 1, 0, 4);
    expect("proj 1 sqp", rc_model_next_sqp(sqp), 1);
    expect("proj 1 position", get(sqp, 32, 32), 2);
    expect("proj 1 completions", get(sqp, 80, 16), 0);
    expect("proj 1 target", get(sqp, 96, 32), 97840);

    /* Picture 0 completes: S = 104000, cpb = 196000, NM[I] = 104000 - 100000 = 4000 */
    mb_record(2, 20000);
    mb_record(3, 20000);
    slice_record(13000, 4);
    expect("proj 0 report", rc_model_next_rpt(rpt), 1);
    expect("proj 0 cpb", get(rpt, 192, 40), 196000);

    /* Every record of picture 1 is back, its slice record is not. Picture 2
       sees rem = 0: PROJ = 100000 + NM[I] 4000 = 104000,
       F = 196000 - 104000 + 100000 = 192000, dev = -8000, rel = -5,
       T = 97840, where picture 1's T of 97840 would give F = 198160 and
       T = 98904. */
    activity(4);
    while (rc_model_next_mbqp(sqp, &(int){0}))
        ;
    mb_records(0, 4, 100000);
    request(0, 0, 0, 1, 1, 0, 4);
    expect("proj 2 sqp", rc_model_next_sqp(sqp), 1);
    expect("proj 2 position", get(sqp, 32, 32), 9);
    expect("proj 2 completions", get(sqp, 80, 16), 1);
    expect("proj 2 target", get(sqp, 96, 32), 97840);

    /* both plans saw records of a picture over its T, and both moved */
    {
        uint32_t partial, moved, over_moved;
        rc_model_projection_counts(0, &partial, &moved, &over_moved);
        expect("proj plans with records back", partial, 2);
        expect("proj plans moved", moved, 2);
        expect("proj plans moved by an overshoot", over_moved, 2);
    }
}

/* CBR I picture of 8160 macroblocks, 120 a row, basic units off. With
   rate 100000, CPB 1600000 at 1100000 and tmin 400000: dev = 300000,
   rel = 47, T = 112632, so Tmb = Tbu = tmin = 400000 and
   Umb = 1100000 - 200000 = 900000. The QP is qp_init 30 and, with no
   model, LP = LOG2(Tbu) = 4762. Content at three times the model, 147 bits
   a macroblock, comes back 600 macroblocks behind the QPs. */
static void guard_example(void)
{
    static const struct {
        unsigned row, mbs, bits;
        int qp, guard;
    } rows[] = {
        /* le = LOG2(17647) - LOG2(120) = 1838, lg0 = 1838 + LOG2(8040) = 5157,
           gproj = 17647 + EXP2(5157) = 1173551, room = 882353,
           LOG2(room) = 5054, q = max(30 + DIVC(618, 256), 31) = 33 */
        {6, 120, 17647, 33, 1},
        /* le 1838, lg0 5151, d = 128, gproj = 835134: under, and a guard
           start keeps the QP */
        {7, 240, 35294, 33, 0},
    };
    uint32_t cfg[12], sqp[4], beat[2];
    unsigned m = 0, returned = 0;

    rc_model_reset(4, 8);
    config(cfg, 0);
    cfg[3] = 1600000;
    cfg[4] = 1100000;
    cfg[5] = 400000u | 2u << 24;
    rc_model_commit(0, cfg);
    request_shaped(0, 0, 1, 1, 1, 0, 8160, 8160, 120, 0);
    expect("guard example sqp", rc_model_next_sqp(sqp), 1);
    expect("guard example qp", get(sqp, 0, 7), 30);
    expect("guard example target", get(sqp, 96, 32), 112632);

    /* Rows 1 to 5 see no record: gproj = EXP2(4762 - LOG2(8160) + LOG2(8160))
       = 395616, and each guard start keeps the QP. */
    for (size_t i = 0; i < sizeof rows / sizeof rows[0]; i++) {
        unsigned start = 120 * rows[i].row;
        char what[64];
        for (; m < start; m += 120) {
            issue_range("guard example", m, m + 120, 8160, beat);
            expect("guard example row before", get(beat, 9, 7), 30);
            expect("guard example row before guard", get(beat, 56, 1), 0);
        }
        if (rows[i].mbs > returned) {
            mb_records(returned, rows[i].mbs - returned, rows[i].bits - (returned ? rows[i - 1].bits : 0));
            returned = rows[i].mbs;
        }
        issue_range("guard example", start, start + 120, 8160, beat);
        m = start + 120;
        snprintf(what, sizeof what, "guard example row %u", rows[i].row);
        expect(what, get(beat, 7, 1), 1);
        expect(what, get(beat, 9, 7), (unsigned long long)rows[i].qp);
        expect(what, get(beat, 24, 32), returned);
        expect(what, get(beat, 56, 1), (unsigned long long)rows[i].guard);
        expect(what, get(beat, 57, 1), 0);
    }
    expect("guard example ERR", rc_model_err_bits(), 0);
}

/* A picture in flight with a slice retired as lost counts at its T */
static void projection_lost(void)
{
    uint32_t cfg[12], sqp[4];

    rc_model_reset(4, 8);
    config(cfg, 0);
    rc_model_commit(0, cfg);
    request(0, 0, 1, 1, 0, 0, 2);
    request(0, 0, 1, 0, 1, 2, 2);
    expect("lost proj 0 sqp", rc_model_next_sqp(sqp), 1);
    expect("lost proj 0 second sqp", rc_model_next_sqp(sqp), 1);
    activity(2);
    activity(2);
    while (rc_model_next_mbqp(sqp, &(int){0}))
        ;

    /* A record of the second slice retires the first as lost. Counted
       from its records, PROJ would be 60000 + EXP2(4246 + LOG2(3) - 512)
       and T 93692; at its T of 98904, F = 201096 and T = 98904. */
    mb_record(2, 60000);
    request(0, 0, 0, 1, 1, 0, 4);
    expect("lost proj 1 sqp", rc_model_next_sqp(sqp), 1);
    expect("lost proj 1 position", get(sqp, 32, 32), 1);
    expect("lost proj 1 target", get(sqp, 96, 32), 98904);
    expect("lost proj ERR", rc_model_err_bits(), 1u << 6);
}

/* Guard decisions that cannot meet the bound, on pictures of four
   macroblocks: Tmb = 98904, Umb = 150000, QP range 10 to 45 */
static void guard_unmet(void)
{
    uint32_t cfg[12], sqp[4], beat[2];
    int last;

    /* Basic units of two. Two records of 80000 bits:
       room = 150000 - 160000 <= 0, so q = 51, clipped to 45, unmet. */
    rc_model_reset(4, 8);
    config(cfg, 2);
    rc_model_commit(0, cfg);
    request(0, 0, 1, 1, 1, 0, 4);
    expect("room <= 0 sqp", rc_model_next_sqp(sqp), 1);
    activity(4);
    expect("room <= 0 beat 0", rc_model_next_mbqp(beat, &last), 1);
    expect("room <= 0 beat 1", rc_model_next_mbqp(beat, &last), 1);
    mb_record(0, 80000);
    mb_record(1, 80000);
    expect("room <= 0 beat 2", rc_model_next_mbqp(beat, &last), 1);
    expect("room <= 0 qp", get(beat, 9, 7), 45);
    expect("room <= 0 bu_start", get(beat, 7, 1), 1);
    expect("room <= 0 guard", get(beat, 56, 1), 1);
    expect("room <= 0 guard_unmet", get(beat, 57, 1), 1);
    expect("room <= 0 beat 3", rc_model_next_mbqp(beat, &last), 1);
    expect("room <= 0 beat 3 flags", get(beat, 56, 2), 3);
    expect("room <= 0 ERR", rc_model_err_bits(), 1u << 12);

    /* 149000 bits back in a row's worth of records: LP = LOG2(Tbu) = 4246,
       le = max(4246 - 512, LOG2(149000) - LOG2(2)) = 4140, lg0 = 4396,
       gproj = 296656, room = 1000, 6 * (4396 - LOG2(1000)) = 11070,
       q = 30 + DIVC(11070, 256) = 74 > hi, so 45 and unmet. */
    rc_model_reset(4, 8);
    config(cfg, 2);
    rc_model_commit(0, cfg);
    request(0, 0, 1, 1, 1, 0, 4);
    expect("q > hi sqp", rc_model_next_sqp(sqp), 1);
    activity(4);
    expect("q > hi beat 0", rc_model_next_mbqp(beat, &last), 1);
    expect("q > hi beat 1", rc_model_next_mbqp(beat, &last), 1);
    mb_record(0, 74500);
    mb_record(1, 74500);
    expect("q > hi beat 2", rc_model_next_mbqp(beat, &last), 1);
    expect("q > hi qp", get(beat, 9, 7), 45);
    expect("q > hi guard", get(beat, 56, 2), 3);
    expect("q > hi ERR", rc_model_err_bits(), 1u << 12);
}

/* A rejected descriptor of a one-slice picture X, and the next picture Y of
   the stream requested before X's record comes back */
static void rejected(void)
{
    uint32_t cfg[12], sqp[4], rpt[8];

    rc_model_reset(4, 8);
    config(cfg, 0);
    rc_model_commit(0, cfg);
    request_shaped(0, 0, 1, 1, 1, 0, 4, 4, 2, 5000);
    request_shaped(0, 1, 0, 1, 1, 0, 4, 4, 2, 0);
    expect("rejected X sqp", rc_model_next_sqp(sqp), 1);
    expect("rejected Y sqp", rc_model_next_sqp(sqp), 1);
    activity(4);
    activity(4);
    while (rc_model_next_mbqp(sqp, &(int){0}))
        ;

    /* X is charged its extra bits alone: S = 5000, cpb = 295000 */
    rejected_record();
    expect("rejected X report", rc_model_next_rpt(rpt), 1);
    expect("rejected X aborted", get(rpt, 10, 5), 1u << 2);
    expect("rejected X pic_bits", get(rpt, 64, 32), 5000);
    expect("rejected X mb_bits", get(rpt, 96, 32), 0);
    expect("rejected X target", get(rpt, 128, 32), 98904);
    expect("rejected X cpb", get(rpt, 192, 40), 295000);
    expect("rejected X position", get(rpt, 32, 32), 1);

    /* Y takes its own records: S = 84000, cpb = 311000, model updated */
    mb_records(0, 4, 80000);
    slice_record(10500, 4);
    expect("rejected Y report", rc_model_next_rpt(rpt), 1);
    expect("rejected Y flags", get(rpt, 10, 5), 1u << 4);
    expect("rejected Y pic_bits", get(rpt, 64, 32), 84000);
    expect("rejected Y mb_bits", get(rpt, 96, 32), 80000);
    expect("rejected Y cpb", get(rpt, 192, 40), 311000);
    expect("rejected Y position", get(rpt, 32, 32), 6);
    expect("rejected ERR", rc_model_err_bits(), 1u << 9);
    expect("rejected CNT_LOST", rc_model_counter(3), 0);
    expect("rejected CNT_PICTURES", rc_model_counter(1), 2);
}

/* Replay. A random run is decided by the model at the current position and
   logged; we then feed the same inputs again and check every logged output
   through the check path, holding outputs back at random so that the model
   has to keep them until the records they name arrive. */

enum { EVENT_REQUEST, EVENT_ACTIVITY, EVENT_STAT, EVENT_ABANDON, EVENT_SQP, EVENT_MBQP, EVENT_RPT };

typedef struct {
    int kind, last;
    uint32_t words[8];
} event;

#define EVENTS 400000
#define RUN_SLICES 4096

static event events[EVENTS];
static int event_count;
static uint32_t seed = 12345;

static unsigned random_below(unsigned range)
{
    seed = seed * 1664525u + 1013904223u;
    return (seed >> 8) % range;
}

static void log_event(int kind, const uint32_t *words, int count, int last)
{
    event *e = &events[event_count++];
    e->kind = kind;
    e->last = last;
    memset(e->words, 0, sizeof e->words);
    memcpy(e->words, words, (size_t)count * sizeof *words);
}

typedef struct {
    int stream, error, abandoned;
    unsigned first_mb, slice_mbs, beats, answered_beats;
    int answered, unretired;
} run_slice;

static run_slice run[RUN_SLICES];

static void random_config(uint32_t *words)
{
    static const unsigned sizes[] = {0, 1, 3, 8};
    memset(words, 0, 12 * sizeof *words);
    words[0] = 1u | random_below(3) << 1 | random_below(3) << 3 | random_below(4) << 5 |
               random_below(64) << 8 | sizes[random_below(4)] << 16;
    words[1] = 2000 + random_below(60000);
    words[2] = words[1] + random_below(20000);
    words[3] = words[1] * (2 + random_below(6));
    words[4] = words[3] / 2 + random_below(words[3] / 2);
    words[5] = random_below(200) | random_below(12) << 24;
    words[6] = (random_below(512) - 256u) & 0xFFF;
    words[6] |= ((random_below(512) - 400u) & 0xFFF) << 12;
    words[7] = ((random_below(512) - 400u) & 0xFFF) | random_below(1024) << 12 | random_below(257) << 22;
    words[8] = random_below(512) | random_below(512) << 9 | random_below(64) << 18 | random_below(16) << 24 |
               random_below(16) << 28;
    for (int t = 0; t < 3; t++)
        words[9 + t] = ((random_below(20) - 12u) & 127) | (30 + random_below(25)) << 8 |
                       random_below(52) << 16 | random_below(52) << 24;
}

static void record_run(int streams, int pictures)
{
    uint32_t words[12];
    int open[8] = {0}, next_mb[8] = {0}, pic_mbs[8] = {0}, pic_type[8] = {0};
    int slices = 0, answered = 0, act_slice = 0, record_slice = 0, started = 0;

    rc_model_reset(streams, 5);
    for (int s = 0; s < streams; s++) {
        random_config(words);
        rc_model_commit(s, words);
    }
    while (started < pictures || answered < slices || act_slice < slices) {
        /* a new request once every earlier one is answered */
        if (answered == slices && started < pictures && slices < RUN_SLICES && random_below(3) == 0) {
            int s = (int)random_below((unsigned)streams);
            run_slice *r = &run[slices];
            uint32_t req[4] = {0, 0, 0, 0};
            int first = !open[s];
            unsigned left;
            if (first) {
                pic_mbs[s] = 1 + (int)random_below(20);
                pic_type[s] = (int)random_below(3);
                next_mb[s] = 0;
                started++;
            }
            left = (unsigned)(pic_mbs[s] - next_mb[s]);
            memset(r, 0, sizeof *r);
            r->stream = s;
            r->first_mb = (unsigned)next_mb[s];
            r->slice_mbs = random_below(2) ? left : 1 + random_below(left);
            set(req, 0, 8, (unsigned)s);
            set(req, 8, 2, random_below(40) == 0 ? 3u : (unsigned)pic_type[s]);
            set(req, 10, 1, random_below(8) == 0);
            set(req, 11, 1, (unsigned)first);
            set(req, 12, 1, r->first_mb + r->slice_mbs == (unsigned)pic_mbs[s]);
            set(req, 13, 1, random_below(2));
            set(req, 14, 13, 1000 + random_below(2000));
            set(req, 32, 18, (unsigned)pic_mbs[s]);
            set(req, 50, 10, 1);
            set(req, 64, 18, r->first_mb);
            set(req, 82, 18, r->slice_mbs);
            set(req, 100, 28, random_below(3000));
            r->error = get(req, 8, 2) == 3;
            if (!r->error) {
                next_mb[s] += (int)r->slice_mbs;
                open[s] = next_mb[s] < pic_mbs[s];
            }
            rc_model_request(req);
            log_event(EVENT_REQUEST, req, 4, 0);
            slices++;
        }

        /* answers, beats and their QPs */
        if (answered < slices && rc_model_next_sqp(words)) {
            log_event(EVENT_SQP, words, 4, 0);
            run[answered++].answered = 1;
        }
        if (act_slice < answered) {
            run_slice *r = &run[act_slice];
            unsigned beats = r->slice_mbs + (random_below(10) == 0 ? 1 : 0);
            if (random_below(10) == 0 && r->slice_mbs > 1)
                beats = r->slice_mbs - 1;
            while (r->beats < beats) {
                uint32_t act = random_below(5000) | random_below(4) << 16 | random_below(60) << 18;
                uint32_t beat[2];
                int last = ++r->beats == beats, tlast;
                rc_model_activity(&act, last);
                log_event(EVENT_ACTIVITY, &act, 1, last);
                if (!rc_model_next_mbqp(beat, &tlast))
                    break;
                log_event(EVENT_MBQP, beat, 2, tlast);
                r->answered_beats++;
            }
            if (r->answered_beats == beats)
                act_slice++;
        }

        /* the oldest slice with all its QPs returns its records */
        if (record_slice < act_slice && random_below(2) == 0) {
            run_slice *r = &run[record_slice++];
            r->unretired = !r->abandoned;
            if (!r->abandoned && random_below(25) != 0) {
                for (unsigned mb = 0; mb < r->slice_mbs; mb++) {
                    uint32_t rec[2] = {0, 0};
                    set(rec, 0, 2, 1);
                    set(rec, 2, 8, (unsigned)r->stream);
                    set(rec, 10, 18, r->first_mb + mb);
                    set(rec, 28, 20, random_below(6000));
                    rc_model_stat(rec);
                    log_event(EVENT_STAT, rec, 2, 0);
                }
                {
                    uint32_t rec[2] = {0, 0};
                    r->unretired = random_below(50) == 0;
                    set(rec, 0, 2, r->unretired ? 0u : 2u);
                    set(rec, 2, 8, (unsigned)r->stream);
                    set(rec, 10, 1, random_below(30) == 0);
                    set(rec, 11, 1, random_below(40) == 0);
                    set(rec, 16, 24, r->slice_mbs * (100 + random_below(600)));
                    set(rec, 40, 18, random_below(30) == 0 ? r->slice_mbs + 1 : r->slice_mbs);
                    rc_model_stat(rec);
                    log_event(EVENT_STAT, rec, 2, 0);
                }
            }
        }

        /* A slice left without its slice record stays in flight until a
           later record passes it; with nothing later, we send it late so
           that a waiting request can go. */
        if (answered < slices && record_slice == answered && act_slice == answered) {
            uint32_t rec[2] = {0, 0};
            int oldest = 0;
            while (oldest < record_slice && !run[oldest].unretired)
                oldest++;
            if (oldest == record_slice) {
                printf("FAIL replay: the run is stuck at request %d\n", answered);
                failures++;
                return;
            }
            run[oldest].unretired = 0;
            set(rec, 0, 2, 2);
            set(rec, 2, 8, (unsigned)run[oldest].stream);
            set(rec, 40, 18, run[oldest].slice_mbs);
            rc_model_stat(rec);
            log_event(EVENT_STAT, rec, 2, 0);
        }

        /* now and then a stream is abandoned between requests */
        if (answered == slices && random_below(400) == 0) {
            uint32_t s = random_below((unsigned)streams);
            for (int i = record_slice; i < slices; i++)
                if (run[i].stream == (int)s)
                    run[i].abandoned = 1;
            open[s] = 0;
            rc_model_abandon((int)s);
            log_event(EVENT_ABANDON, &s, 1, 0);
        }

        while (rc_model_next_rpt(words))
            log_event(EVENT_RPT, words, 8, 0);
    }
    while (rc_model_next_rpt(words))
        log_event(EVENT_RPT, words, 8, 0);
}

static void replay_run(int streams, int hold)
{
    int held[3][EVENTS / 8];
    int held_head[3] = {0, 0, 0}, held_tail[3] = {0, 0, 0};
    uint32_t words[12];
    uint32_t err = rc_model_err_bits(), counters[7];
    unsigned record_seed = seed;

    for (int i = 0; i < 7; i++)
        counters[i] = rc_model_counter(i);
    seed = 12345;
    rc_model_reset(streams, 5);
    for (int s = 0; s < streams; s++) {
        random_config(words);
        rc_model_commit(s, words);
    }
    seed = record_seed;
    for (int i = 0; i <= event_count; i++) {
        /* release held outputs, each interface in order */
        for (int queue = 0; queue < 3; queue++) {
            while (held_head[queue] < held_tail[queue] && (i == event_count || random_below(4) != 0 || !hold)) {
                const event *e = &events[held[queue][held_head[queue]++]];
                int result = e->kind == EVENT_SQP    ? rc_model_check_sqp(e->words)
                             : e->kind == EVENT_MBQP ? rc_model_check_mbqp(e->words, e->last)
                                                     : rc_model_check_rpt(e->words);
                if (result) {
                    printf("FAIL replay: %s\n", rc_model_error());
                    failures++;
                }
                if (i < event_count && hold)
                    break;
            }
        }
        if (i == event_count)
            break;
        switch (events[i].kind) {
        case EVENT_REQUEST:
            rc_model_request(events[i].words);
            break;
        case EVENT_ACTIVITY:
            rc_model_activity(events[i].words, events[i].last);
            break;
        case EVENT_STAT:
            rc_model_stat(events[i].words);
            break;
        case EVENT_ABANDON:
            rc_model_abandon((int)events[i].words[0]);
            break;
        default: {
            int queue = events[i].kind - EVENT_SQP;
            held[queue][held_tail[queue]++] = i;
            break;
        }
        }
    }
    expect("replay finish", (unsigned long long)rc_model_finish(), 0);
    expect("replay pending", (unsigned long long)rc_model_pending(), 0);
    expect("replay failures", (unsigned long long)rc_model_failures(), 0);
    expect("replay ERR", rc_model_err_bits(), err);
    for (int i = 0; i < 7; i++)
        expect("replay counter", rc_model_counter(i), counters[i]);
}

static void replay(void)
{
    for (int round = 0; round < 6; round++) {
        int streams = 1 + round % 3;
        event_count = 0;
        seed = 12345;
        record_run(streams, 150);
        replay_run(streams, round >= 3);
    }
}

int main(void)
{
    log_and_exp();
    rate_pictures();
    errors();
    large_bytes();
    follow_p();
    projection_plan();
    projection_lost();
    guard_example();
    guard_unmet();
    rejected();
    replay();
    if (failures) {
        printf("%d failures\n", failures);
        return 1;
    }
    printf("PASS\n");
    return 0;
}
