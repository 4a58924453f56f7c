/* Stream configuration and rate figures of the Akebia-RC scenarios */
#ifndef AKB_RC_FIGURES_H
#define AKB_RC_FIGURES_H

#include <stdint.h>

enum { MODE_CQP = 0, MODE_CBR = 1, MODE_VBR = 2 };

/* fields of CFG0 to CFG11 */
typedef struct {
    int enable, mode, bit_depth, bu_step, bu_tol, bu_size;
    uint32_t rate_bits, peak_bits, cpb_size, cpb_init;
    int tmin, max_dqp;
    int ratio[3];
    int alpha, smooth, act_weight, gain, aq_strength, aq_limit, vbr_decay;
    int qp_min[3], qp_max[3], qp_const[3], qp_init[3];
} rc_cfg;

void rc_cfg_pack(const rc_cfg *c, uint32_t *w);
int rc_qp_offset(int bit_depth);
int rc_cfg_clip(const rc_cfg *c, int type, int qp);
int rc_log2(uint64_t x);

/* One picture as a scenario judges it. The bits are those the CPB takes,
   which each scenario measures its own way, and the rest comes from the
   engine's report. */
typedef struct {
    int64_t bits;
    uint32_t stuffing, target;
    int64_t cpb;
    int type, mean_qp;
} rc_picture_figure;

/* receives each RATE, WINDOW and TARGET line in order */
typedef void rc_line_sink(const char *line);

void rc_target_line(rc_line_sink *sink, const char *name, int stream, double value, double limit, int pass);
void rc_rate_figures(rc_line_sink *sink, const rc_cfg *c, int stream, int fps, const rc_picture_figure *pictures,
                     int count);

#endif
