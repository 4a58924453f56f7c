/* Context model of the CABAC context memory testbench, ITU-T H.264 clauses 9.3.1.1 and 9.3.3.2.1 */
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define TABLE_CONTEXTS 460
#define CONTEXTS 1024

/* (m, n) by ctxIdx from the model's tables, in the columns I and cabac_init_idc 0 to 2 */
extern const int8_t akb_cabac_init_mn[TABLE_CONTEXTS][4][2];

/* rangeTabLPS, table 9-44 */
static const uint8_t range_tab_lps[64][4] = {
    {128, 176, 208, 240}, {128, 167, 197, 227}, {128, 158, 187, 216}, {123, 150, 178, 205},
    {116, 142, 169, 195}, {111, 135, 160, 185}, {105, 128, 152, 175}, {100, 122, 144, 166},
    {95, 116, 137, 158}, {90, 110, 130, 150}, {85, 104, 123, 142}, {81, 99, 117, 135},
    {77, 94, 111, 128}, {73, 89, 105, 122}, {69, 85, 100, 116}, {66, 80, 95, 110},
    {62, 76, 90, 104}, {59, 72, 86, 99}, {56, 69, 81, 94}, {53, 65, 77, 89},
    {51, 62, 73, 85}, {48, 59, 69, 80}, {46, 56, 66, 76}, {43, 53, 63, 72},
    {41, 50, 59, 69}, {39, 48, 56, 65}, {37, 45, 54, 62}, {35, 43, 51, 59},
    {33, 41, 48, 56}, {32, 39, 46, 53}, {30, 37, 43, 50}, {29, 35, 41, 48},
    {27, 33, 39, 45}, {26, 31, 37, 43}, {24, 30, 35, 41}, {23, 28, 33, 39},
    {22, 27, 32, 37}, {21, 26, 30, 35}, {20, 24, 29, 33}, {19, 23, 27, 31},
    {18, 22, 26, 30}, {17, 21, 25, 28}, {16, 20, 23, 27}, {15, 19, 22, 25},
    {14, 18, 21, 24}, {14, 17, 20, 23}, {13, 16, 19, 22}, {12, 15, 18, 21},
    {12, 14, 17, 20}, {11, 14, 16, 19}, {11, 13, 15, 18}, {10, 12, 15, 17},
    {10, 12, 14, 16}, {9, 11, 13, 15}, {9, 11, 12, 14}, {8, 10, 12, 14},
    {8, 9, 11, 13}, {7, 9, 11, 12}, {7, 9, 10, 12}, {7, 8, 10, 11},
    {6, 8, 9, 11}, {6, 7, 9, 10}, {6, 7, 8, 9}, {2, 2, 2, 2},
};

/* transIdxLPS, table 9-45 */
static const uint8_t trans_idx_lps[64] = {
    0,  0,  1,  2,  2,  4,  4,  5,  6,  7,  8,  9,  9,  11, 11, 12,
    13, 13, 15, 15, 16, 16, 18, 18, 19, 19, 21, 21, 22, 22, 23, 24,
    24, 25, 26, 26, 27, 27, 28, 29, 29, 30, 30, 30, 31, 32, 32, 33,
    33, 33, 34, 34, 35, 35, 35, 36, 36, 36, 37, 37, 37, 38, 38, 63,
};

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
        state[ctx_idx] = trans_idx_lps[s];
    } else if (s < 62) {
        state[ctx_idx] = (uint8_t)(s + 1);
    }
    return before;
}

int ctx_ref_range_lps(int p_state_idx, int q_range_idx)
{
    return range_tab_lps[p_state_idx & 63][q_range_idx & 3];
}

#ifdef __cplusplus
}
#endif
