/* Content model and quantizer of the system scenario */
#ifndef AKB_SYS_CONTENT_H
#define AKB_SYS_CONTENT_H

#include <stdint.h>

#include "akb_gen_priv.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  double complexity;    /* standard deviation of the first coefficient of a 4x4
                           block of a P macroblock at 8 bits, median over the
                           macroblocks */
  double intra_factor;  /* scale of intra against inter macroblocks */
  double b_factor;      /* scale of B against P pictures */
  double mb_spread;     /* log2 standard deviation of the macroblock scales */
  double drift;         /* log2 standard deviation of the scale's walk per picture */
  double cut_rate;      /* scene cuts per picture */
  double cut_min;       /* scale factor of a cut, drawn in cut_min..cut_max */
  double cut_max;
} sys_content_cfg;

typedef struct sys_content sys_content;

sys_content *sys_content_new(const sys_content_cfg *cfg, uint64_t seed, int width_mbs, int height_mbs,
                             int bit_depth);
void sys_content_free(sys_content *c);

/* Draws the next picture in coding order: its scene state and the scale of
   every macroblock. pic_type is 0 I, 1 P, 2 B. */
void sys_content_picture(sys_content *c, int pic_type);

/* Activity of a macroblock of the current picture, for act_axis [15:0]: the
   square of its scale at 8 bits, before the intra and B factors, held within
   1..65535 */
uint32_t sys_content_activity(const sys_content *c, int mb_addr);

/* Quantizes the macroblock at mb_addr of the current picture with qp: fills
   the levels, cbp, transform flag and mb_type (for I_16x16) of mb, whose
   type, prediction and motion were decided by the record generator, and
   sets mb->qp_delta from *qp_pred by the Recommendation's rules. *qp_pred
   becomes the macroblock's QP_Y. Returns 1 when mb_qp_delta is coded. qp is
   clipped to -QpBdOffsetY..51. Skipped and I_PCM macroblocks are left as they
   are and keep *qp_pred. The coefficients depend only on the picture and the
   address, so the order of calls does not matter. */
int sys_content_quantize(sys_content *c, const akb_slice *s, akb_mb *mb, int mb_addr, int qp, int *qp_pred);

#ifdef __cplusplus
}
#endif

#endif
