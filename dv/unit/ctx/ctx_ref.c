/* Context model of the CABAC context memory testbench, ITU-T H.264 clauses 9.3.1.1 and 9.3.3.2.1 */
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define TABLE_CONTEXTS 460
#define CONTEXTS 1024

/* (m, n) by ctxIdx from the model's tables, in the columns I and cabac_init_idc 0 to 2 */
extern const int8_t akb_cabac_init_mn[TABLE_CONTEXTS][4][2];

/* rangeTabLPS and transIdxLPS, tables 9-44 and 9-45, from the model's tables */
extern const uint8_t akb_cabac_range_lps[64][4];
extern const uint8_t akb_cabac_trans_lps[64];

static uint8_t state[CONTEXTS];
static uint8_t mps[CONTEXTS];
static uint64_t rng = 1;

static int clip3(int low, int high, int x)
{
    return x < low ? low : x > high ? high : x;
}

void ctx_ref_seed(int seed)
{
    rng = 0x9E3779B97F4A7C15ull ^ (uint64_t)(uint32_t)seed;
    if (!rng)
        rng = 1;
}

/* xorshift64*, so that both simulators draw the same stimulus from one seed */
int ctx_ref_rand(int n)
{
    rng ^= rng >> 12;
    rng ^= rng << 25;
    rng ^= rng >> 27;
    if (n <= 0)
        return 0;
    return (int)(((rng * 0x2545F4914F6CDD1Dull) >> 33) % (uint64_t)n);
}

/* ctxIdx held by the context memory */
int ctx_ref_held(int ctx_idx)
{
    return (ctx_idx >= 3 && ctx_idx <= 69) || (ctx_idx >= 73 && ctx_idx <= 275) ||
           (ctx_idx >= 399 && ctx_idx <= 435);
}

/* clause 9.3.1.1; column 0 for I slices, 1 + cabac_init_idc otherwise */
void ctx_ref_load(int slice_qp, int column)
{
    int qp = clip3(0, 51, slice_qp);

    for (int i = 0; i < CONTEXTS; i++) {
        int pre;

        if (i >= TABLE_CONTEXTS) {
            state[i] = 0;
            mps[i] = 0;
            continue;
        }
        pre = clip3(1, 126, ((akb_cabac_init_mn[i][column][0] * qp) >> 4) +
                                akb_cabac_init_mn[i][column][1]);
        if (pre <= 63) {
            state[i] = (uint8_t)(63 - pre);
            mps[i] = 0;
        } else {
            state[i] = (uint8_t)(pre - 64);
            mps[i] = 1;
        }
    }
}

/* valMPS << 6 | pStateIdx of a context */
int ctx_ref_peek(int ctx_idx)
{
    ctx_idx &= CONTEXTS - 1;
    return mps[ctx_idx] << 6 | state[ctx_idx];
}

/* Codes one regular bin: returns the state it is coded with, as ctx_ref_peek,
   and moves the context on by clause 9.3.3.2.1 */
int ctx_ref_code(int ctx_idx, int value)
{
    int before;
    int s;

    ctx_idx &= CONTEXTS - 1;
    before = ctx_ref_peek(ctx_idx);
    s = state[ctx_idx];
    if ((value & 1) != mps[ctx_idx]) {
        if (s == 0)
            mps[ctx_idx] ^= 1;
        state[ctx_idx] = akb_cabac_trans_lps[s];
    } else if (s < 62) {
        state[ctx_idx] = (uint8_t)(s + 1);
    }
    return before;
}

int ctx_ref_range_lps(int p_state_idx, int q_range_idx)
{
    return akb_cabac_range_lps[p_state_idx & 63][q_range_idx & 3];
}

#ifdef __cplusplus
}
#endif
